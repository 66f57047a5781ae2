// Open-group table, busy and split timing rules of the combiner.
module zam_combiner_chk
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MERGE SIDE
    input logic                          append_valid_i,
    input zam_entry_t                    append_entry_i,
    input zam_slot_t                     append_slot_i,
    input logic                          append_first_i,
    input logic                          merge_i,
    input zam_entry_t                    merge_group_i,
    input logic       [ZAM_MEMBER_W-1:0] merge_index_i,
    input logic                          close_valid_i,
    input zam_slot_t                     close_slot_i,
    input logic                          close_last_i,
    input logic                          close_append_i,
    input zam_entry_t                    close_group_i,
    input logic       [ ZAM_ENTRIES-1:0] group_busy_i,
    input logic                          read_valid_i,
    input zam_entry_t                    read_group_i,

    // OPEN-GROUP TABLE
    input logic       [ZAM_OPEN_GROUPS-1:0]                   open_i,
    input zam_slot_t  [ZAM_OPEN_GROUPS-1:0]                   open_slot_i,
    input zam_entry_t [ZAM_OPEN_GROUPS-1:0]                   open_group_i,
    input logic       [ZAM_OPEN_GROUPS-1:0][ZAM_MEMBER_W-1:0] open_last_i,

    // SPLIT SIDE
    input logic       split_req_i,
    input logic       split_rsp_i,
    input zam_value_t split_value_i
);

  localparam logic [ZAM_MEMBER_W-1:0] LAST_INDEX = ZAM_MEMBER_W'(ZAM_MAX_MEMBERS - 1);

  logic       [ZAM_OPEN_GROUPS-1:0] slot_open;
  logic       [ZAM_OPEN_GROUPS-1:0] merge_target;
  logic       [  ZAM_SPLIT_LAT-1:0] split_q;  // requests still inside the split pipeline
  zam_entry_t                       appended_group_q;
  logic                             appended_q;

  for (genvar index = 0; index < ZAM_OPEN_GROUPS; index++) begin : g_entry
    assign slot_open[index] = open_i[index] && (open_slot_i[index] == append_slot_i);
    assign merge_target[index] = slot_open[index] && (open_group_i[index] == merge_group_i) &&
        (open_last_i[index] + ZAM_MEMBER_W'(1) == merge_index_i);

    // The close by slot must pick exactly the open group that issues.
    a_close_by_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        close_valid_i && open_i[index] && (open_slot_i[index] == close_slot_i) |->
        close_last_i == (open_group_i[index] == close_group_i));

    a_close_open_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        close_valid_i && open_i[index] && (open_group_i[index] == close_group_i) |->
        (open_slot_i[index] == close_slot_i) && close_last_i);

    a_open_not_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_i[index] |-> open_last_i[index] != LAST_INDEX);

    for (genvar other = index + 1; other < ZAM_OPEN_GROUPS; other++) begin : g_other
      a_one_group_per_slot :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          open_i[index] && open_i[other] |-> open_slot_i[index] != open_slot_i[other]);

      a_groups_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          open_i[index] && open_i[other] |-> open_group_i[index] != open_group_i[other]);
    end
  end

  // MERGE DECISION
  a_merge_on_append :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_i |-> append_valid_i);

  a_merge_into_open_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_i |-> $onehot(merge_target));

  a_merge_not_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_i |-> !append_first_i);

  a_first_without_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      append_valid_i && append_first_i |-> slot_open == '0);

  // An issue that closes the group of the appending slot is always flagged.
  // The flag may also be raised without that issue.
  logic [ZAM_OPEN_GROUPS-1:0] closing;

  for (genvar index = 0; index < ZAM_OPEN_GROUPS; index++) begin : g_closing
    assign closing[index] = close_valid_i && close_last_i && (open_slot_i[index] == close_slot_i);
  end

  a_close_append :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      append_valid_i && ((slot_open & closing) != '0) |-> close_append_i);

  a_merge_not_closing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_i && close_valid_i |-> merge_group_i != close_group_i);

  // BUSY GROUPS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      appended_q <= 1'b0;
    end else begin
      appended_q <= append_valid_i;
    end
    appended_group_q <= merge_i ? merge_group_i : append_entry_i;
  end

  a_busy_after_append :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      appended_q |-> group_busy_i[appended_group_q]);

  a_read_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_i |-> !group_busy_i[read_group_i]);

  a_busy_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(group_busy_i));

  // SPLIT TIMING
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      split_q <= '0;
    end else begin
      split_q <= {split_q[ZAM_SPLIT_LAT-2:0], split_req_i};
    end
  end

  a_split_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) split_rsp_i == split_q[ZAM_SPLIT_LAT-1]);

  a_split_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) split_rsp_i |-> !$isunknown(
      split_value_i
  ));

  // QUIET IN RESET
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !merge_i && !split_rsp_i);

endmodule

bind zam_combiner zam_combiner_chk u_zam_combiner_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .append_valid_i(merge.append_valid),
    .append_entry_i(merge.append_req.entry),
    .append_slot_i (merge.append_slot),
    .append_first_i(merge.append_first),
    .merge_i       (merge.merge),
    .merge_group_i (merge.merge_group),
    .merge_index_i (merge.merge_index),
    .close_valid_i (merge.close_valid),
    .close_slot_i  (merge.close_slot),
    .close_last_i  (merge.close_last),
    .close_append_i(merge.close_append),
    .close_group_i (merge.close_group),
    .group_busy_i  (merge.group_busy),
    .read_valid_i  (merge.read_valid),
    .read_group_i  (merge.read_group),
    .open_i        (u_merge.open_q),
    .open_slot_i   (u_merge.open_slot_q),
    .open_group_i  (u_merge.open_group_q),
    .open_last_i   (u_merge.open_last_q),
    .split_req_i   (split.req_valid),
    .split_rsp_i   (split.rsp_valid),
    .split_value_i (split.rsp_value)
);
