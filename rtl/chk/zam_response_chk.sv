// Entry, walk and queue rules of the response unit.
module zam_response_chk
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       meta_valid,
    input zam_entry_t meta_entry,
    input logic       result_valid,
    input zam_entry_t result_head,
    input logic       completion_push_ready,
    input logic       out_push_ready,
    input logic       second_valid_q,
    input logic       second_direct_q,
    input logic       split_rsp_valid,

    input logic                               walk_valid_q,
    input logic            [ZAM_MEMBER_W-1:0] walk_index_q,
    input zam_entry_t                         group_head,
    input logic            [ZAM_MEMBER_W-1:0] group_count_minus_one,
    input logic                               walk_issue,
    input logic                               walk_last,
    input zam_entry_t                         walk_member,
    input logic                               issue,
    input logic                               illegal_valid,
    input logic                               illegal_ready,
    input zam_entry_t                         illegal_entry,
    input logic                               barrier_valid,
    input logic                               barrier_ready,
    input zam_direct_rsp_t                    barrier_rsp,

    input logic                       rsp_valid_o,
    input logic                       rsp_ready_i,
    input logic       [ZAM_TXN_W-1:0] rsp_txn_id_o,
    input logic       [ZAM_SRC_W-1:0] rsp_src_id_o,
    input logic       [          3:0] rsp_status_o,
    input logic       [ZAM_RET_W-1:0] rsp_data_o,
    input logic                       free_valid,
    input zam_entry_t                 free_entry,

    input logic       release_valid,
    input logic       release_ready,
    input zam_event_t release_event,
    input logic       wake_valid,
    input logic       wake_ready,
    input zam_event_t wake_event,
    input logic       evt_valid_o,
    input logic       evt_ready_i,
    input zam_event_t evt,
    input logic       perf_wakes,
    input logic       perf_releases
);

  logic       [ZAM_ENTRIES-1:0] busy_q;  // metadata written, not yet released
  logic       [ZAM_ENTRIES-1:0] answered_q;  // response issued, not yet released
  logic       [ZAM_ENTRIES-1:0] stored_q;  // result store row in use by its head
  zam_entry_t                   issue_entry;

  assign issue_entry = walk_issue ? walk_member
      : (illegal_valid && illegal_ready) ? illegal_entry : barrier_rsp.entry;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      answered_q <= '0;
      stored_q   <= '0;
    end else begin
      if (meta_valid) begin
        busy_q[meta_entry] <= 1'b1;
      end
      if (free_valid) begin
        busy_q[free_entry]     <= 1'b0;
        answered_q[free_entry] <= 1'b0;
      end
      if (issue) begin
        answered_q[issue_entry] <= 1'b1;
      end
      if (result_valid) begin
        stored_q[result_head] <= 1'b1;
      end
      if (walk_issue && walk_last) begin
        stored_q[group_head] <= 1'b0;
      end
    end
  end

  // ENTRIES
  a_meta_on_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meta_valid |-> !busy_q[meta_entry]);

  a_issue_busy_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> busy_q[issue_entry]);

  a_one_response_per_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> !answered_q[issue_entry]);

  a_release_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid |-> answered_q[free_entry]);

  // RESULT STORE
  // A head row is written once and stays until its head is answered last.
  a_row_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid |-> !stored_q[result_head]);

  a_result_head_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid |-> busy_q[result_head]);

  a_walk_reads_stored_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_valid_q |-> stored_q[group_head]);

  a_walk_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_valid_q |-> walk_index_q <= group_count_minus_one);

  a_head_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_issue && walk_member == group_head |-> walk_last);

  // QUEUES
  a_completion_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid |-> completion_push_ready);

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_valid_q |-> out_push_ready);

  a_split_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      split_rsp_valid == (second_valid_q && !second_direct_q));

  // RESPONSE PORT
  a_rsp_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rsp_valid_o && !evt_valid_o);

  a_error_data_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !(rsp_status_o inside {ZAM_ST_OK, ZAM_ST_NOT_ARMED}) |-> rsp_data_o == '0);

  zam_handshake_chk #(
      .WIDTH(ZAM_TXN_W + ZAM_SRC_W + 4 + ZAM_RET_W)
  ) u_rsp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rsp_valid_o),
      .ready_i(rsp_ready_i),
      .data_i ({rsp_txn_id_o, rsp_src_id_o, rsp_status_o, rsp_data_o})
  );

  zam_handshake_chk #(
      .WIDTH($bits(zam_direct_rsp_t))
  ) u_barrier (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(barrier_valid),
      .ready_i(barrier_ready),
      .data_i (barrier_rsp)
  );

  // EVENTS
  a_release_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid |-> !wake_ready);

  a_event_fields_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_valid_o |-> (evt.kind == ZAM_EVT_RELEASE)
      ? (evt.src_id == '0 && evt.txn_id == '0 && evt.line_addr == '0 && evt.reason == '0)
      : (evt.barrier == '0 && evt.generation == 1'b0));

  // The watch table frees entries and the barrier engine retires releases on
  // these pulses, so they must follow the port handshake exactly.
  a_wake_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) perf_wakes == $past(
      evt_valid_o && evt_ready_i && evt.kind == ZAM_EVT_WAKE
  ));

  a_release_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) perf_releases == $past(
      evt_valid_o && evt_ready_i && evt.kind == ZAM_EVT_RELEASE
  ));

  // The port register takes a source event only when it is empty or taken,
  // so no event leaves its source before it is offered on the port. A
  // barrier clear can withdraw a release offer, so only known values are
  // checked on that channel here.
  a_load_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_ready == (!evt_valid_o || evt_ready_i));

  a_release_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid && release_ready |=> evt_valid_o && evt.kind == ZAM_EVT_RELEASE
          && evt.barrier == $past(
      release_event.barrier
  ) && evt.generation == $past(
      release_event.generation
  ));

  a_wake_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_valid && wake_ready |=> evt_valid_o && evt.kind == ZAM_EVT_WAKE
          && evt.src_id == $past(
      wake_event.src_id
  ) && evt.txn_id == $past(
      wake_event.txn_id
  ) && evt.line_addr == $past(
      wake_event.line_addr
  ) && evt.reason == $past(
      wake_event.reason
  ));

  a_release_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(release_valid));

  a_release_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid |-> !$isunknown(
      {release_ready, release_event}
  ));

  zam_handshake_chk #(
      .WIDTH($bits(zam_event_t))
  ) u_wake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(wake_valid),
      .ready_i(wake_ready),
      .data_i (wake_event)
  );

  zam_handshake_chk #(
      .WIDTH($bits(zam_event_t))
  ) u_evt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(evt_valid_o),
      .ready_i(evt_ready_i),
      .data_i (evt)
  );

endmodule

bind zam_response zam_response_chk u_zam_response_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .meta_valid           (entry_meta.valid),
    .meta_entry           (entry_meta.meta.entry),
    .result_valid         (pass_result.valid),
    .result_head          (pass_result.result.head),
    .completion_push_ready(completion_push_ready),
    .out_push_ready       (out_push_ready),
    .second_valid_q       (second_valid_q),
    .second_direct_q      (second_direct_q),
    .split_rsp_valid      (split.rsp_valid),
    .walk_valid_q         (walk_valid_q),
    .walk_index_q         (walk_index_q),
    .group_head           (group.head),
    .group_count_minus_one(group.members.count_minus_one),
    .walk_issue           (walk_issue),
    .walk_last            (walk_last),
    .walk_member          (walk_member),
    .issue                (issue),
    .illegal_valid        (illegal.valid),
    .illegal_ready        (illegal.ready),
    .illegal_entry        (illegal.rsp.entry),
    .barrier_valid        (barrier.valid),
    .barrier_ready        (barrier.ready),
    .barrier_rsp          (barrier.rsp),
    .rsp_valid_o          (rsp_valid_o),
    .rsp_ready_i          (rsp_ready_i),
    .rsp_txn_id_o         (rsp_txn_id_o),
    .rsp_src_id_o         (rsp_src_id_o),
    .rsp_status_o         (rsp_status_o),
    .rsp_data_o           (rsp_data_o),
    .free_valid           (free.valid),
    .free_entry           (free.entry),
    .release_valid        (release_evt.valid),
    .release_ready        (release_evt.ready),
    .release_event        (release_evt.evt),
    .wake_valid           (wake_evt.valid),
    .wake_ready           (wake_evt.ready),
    .wake_event           (wake_evt.evt),
    .evt_valid_o          (evt_valid_o),
    .evt_ready_i          (evt_ready_i),
    .evt                  (evt),
    .perf_wakes           (perf_o.wakes),
    .perf_releases        (perf_o.releases)
);
