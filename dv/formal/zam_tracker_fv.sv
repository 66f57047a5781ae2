// Proof harness for the issue order of the group chains in the tracker.
module zam_tracker_fv
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APPEND STAGE
    input logic                          push_valid,
    input zam_slot_t                     link_slot,
    input zam_entry_t                    push_entry,
    input logic                          push_fp,
    input logic                          join_valid,
    input zam_entry_t                    join_group,
    input zam_entry_t                    join_entry,
    input logic       [ZAM_MEMBER_W-1:0] join_index,

    // SLOT CONDITIONS
    input zam_slot_state_e [     ZAM_SLOTS-1:0] slot_state,
    input logic            [     ZAM_SLOTS-1:0] recall_block,
    input logic                                 bubble,
    input logic                                 refill_read,
    input zam_slot_t                            refill_slot,
    input logic            [ZAM_FILL_LANES-1:0] held_valid,
    input zam_slot_t       [ZAM_FILL_LANES-1:0] held_slot,
    input logic                                 retire_valid,
    input zam_slot_t                            retire_slot
);

  // DEVICE UNDER PROOF
  // The chains and the issue arbiter are wired as in zam_tracker. A join
  // counts as a link into the slot, like a push.
  logic                         issue_valid;
  zam_slot_t                    issue_slot;
  logic         [ZAM_SLOTS-1:0] issue_grant;
  zam_slot_t                    look_slot;
  zam_entry_t                   look_group;
  zam_members_t                 look_members;
  logic                         look_fp;
  logic                         look_next_last;
  logic         [ZAM_SLOTS-1:0] chain_valid;
  zam_entry_t   [ZAM_SLOTS-1:0] chain_head;
  logic         [ZAM_SLOTS-1:0] chain_single;
  logic         [ZAM_SLOTS-1:0] slot_busy;
  logic         [ZAM_SLOTS-1:0] inflight_zero;
  logic         [ZAM_SLOTS-1:0] first_pass_owed;

  assign look_slot = refill_read ? refill_slot : issue_slot;

  zam_tracker_chain u_chain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_valid_i    (push_valid),
      .push_slot_i     (link_slot),
      .push_entry_i    (push_entry),
      .push_fp_i       (push_fp),
      .join_valid_i    (join_valid),
      .join_group_i    (join_group),
      .join_entry_i    (join_entry),
      .join_index_i    (join_index),
      .look_slot_i     (look_slot),
      .pop_valid_i     (issue_valid),
      .look_group_o    (look_group),
      .look_members_o  (look_members),
      .look_fp_o       (look_fp),
      .look_next_last_o(look_next_last),
      .chain_valid_o   (chain_valid),
      .chain_head_o    (chain_head),
      .chain_single_o  (chain_single)
  );

  zam_tracker_issue u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .chain_valid_i    (chain_valid),
      .chain_single_i   (chain_single),
      .head_fp_i        (look_fp),
      .head_next_last_i (look_next_last),
      .link_valid_i     (push_valid || join_valid),
      .link_slot_i      (link_slot),
      .slot_state_i     (slot_state),
      .recall_block_i   (recall_block),
      .bubble_i         (bubble),
      .hold_i           (refill_read),
      .held_valid_i     (held_valid),
      .held_slot_i      (held_slot),
      .retire_valid_i   (retire_valid),
      .retire_slot_i    (retire_slot),
      .issue_valid_o    (issue_valid),
      .issue_slot_o     (issue_slot),
      .issue_grant_o    (issue_grant),
      .slot_busy_o      (slot_busy),
      .inflight_zero_o  (inflight_zero),
      .first_pass_owed_o(first_pass_owed)
  );

  // GROUP RECORD
  // Every group head entry has an owner slot and a rank, the number of groups
  // linked ahead of it in that slot. A push takes the next rank of its slot,
  // and an issue of the slot moves every other group of the slot up by one.
  // The last flag marks the youngest group of a slot.
  localparam int unsigned COUNT_W = ZAM_ENTRY_W + 1;

  logic      [ZAM_ENTRIES-1:0]              used_q;
  logic      [ZAM_ENTRIES-1:0]              last_q;
  zam_slot_t [ZAM_ENTRIES-1:0]              owner_q;
  logic      [ZAM_ENTRIES-1:0][COUNT_W-1:0] rank_q;
  logic      [  ZAM_SLOTS-1:0][COUNT_W-1:0] count_q;  // groups linked and not issued
  logic      [    COUNT_W-1:0]              push_rank;

  assign push_rank = count_q[link_slot] - COUNT_W'(issue_valid && (issue_slot == link_slot));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      used_q  <= '0;
      count_q <= '0;
    end else begin
      for (int entry = 0; entry < ZAM_ENTRIES; entry++) begin
        if (push_valid && (push_entry == ZAM_ENTRY_W'(entry))) begin
          used_q[entry]  <= 1'b1;
          last_q[entry]  <= 1'b1;
          owner_q[entry] <= link_slot;
          rank_q[entry]  <= push_rank;
        end else begin
          if (push_valid && (owner_q[entry] == link_slot)) begin
            last_q[entry] <= 1'b0;
          end
          if (issue_valid && (look_group == ZAM_ENTRY_W'(entry))) begin
            used_q[entry] <= 1'b0;
          end else if (issue_valid && (owner_q[entry] == issue_slot)) begin
            rank_q[entry] <= rank_q[entry] - COUNT_W'(1);
          end
        end
      end
      for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
        count_q[slot] <= count_q[slot]
            + COUNT_W'(push_valid && (link_slot == ZAM_SLOT_W'(slot)))
            - COUNT_W'(issue_valid && (issue_slot == ZAM_SLOT_W'(slot)));
      end
    end
  end

  // ENVIRONMENT
  // A push takes an entry that heads no group. Ingress hands out free entries
  // only, and an entry is freed after its response, which follows the issue.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q || !rst_ni);
    assume (!(push_valid && join_valid));
    assume (!push_valid || !used_q[push_entry]);
  end

  // PROPERTIES
  // An issue takes the head group of a slot that is owed and has rank zero,
  // so groups leave in link order and once. A slot has a chain exactly while
  // it owes groups, so no group is lost.
  logic [ZAM_SLOTS-1:0] owes;
  logic [ZAM_SLOTS-1:0] owes_one;

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_owes
    assign owes[slot] = count_q[slot] != '0;
    assign owes_one[slot] = count_q[slot] == COUNT_W'(1);
  end

  always_comb begin
    if (rst_ni) begin
      a_issue_head :
      assert (!issue_valid || (used_q[look_group] && owner_q[look_group] == issue_slot
          && rank_q[look_group] == '0));
      a_chain_owed : assert (chain_valid == owes);
      a_chain_single : assert (chain_single == owes_one);
    end
  end

  // INDUCTION HELPERS
  // The head, the tail and every next pointer of a chain agree with the
  // record, no two groups of a slot share a rank or the last flag, and the
  // group counts add up to the entries in use. Only a slot with a chain can
  // be ready to issue.
  logic [  ZAM_SLOTS-1:0] slot_good;
  logic [ZAM_ENTRIES-1:0] entry_good;
  logic [ZAM_ENTRIES-1:0] entry_apart;
  logic [           31:0] used_total;
  logic [           31:0] count_total;

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_slot_good
    zam_entry_t head;
    zam_entry_t tail;
    assign head = u_chain.head_q[slot];
    assign tail = u_chain.tail_q[slot];
    assign slot_good[slot] = !u_chain.valid_q[slot]
        || (used_q[head] && owner_q[head] == ZAM_SLOT_W'(slot) && rank_q[head] == '0
        && used_q[tail] && last_q[tail] && owner_q[tail] == ZAM_SLOT_W'(slot)
        && rank_q[tail] == count_q[slot] - COUNT_W'(1));
  end

  for (genvar entry = 0; entry < ZAM_ENTRIES; entry++) begin : g_entry_good
    zam_entry_t next;
    logic [ZAM_ENTRIES-1:0] same;
    assign next = u_chain.next_q[entry];
    assign entry_good[entry] = !used_q[entry] || last_q[entry]
        || (used_q[next] && owner_q[next] == owner_q[entry]
        && rank_q[next] == rank_q[entry] + COUNT_W'(1));

    for (genvar other = 0; other < ZAM_ENTRIES; other++) begin : g_other
      if (other > entry) begin : g_pair
        assign same[other] = used_q[other] && owner_q[other] == owner_q[entry]
            && (rank_q[other] == rank_q[entry] || (last_q[other] && last_q[entry]));
      end else begin : g_none
        assign same[other] = 1'b0;
      end
    end
    assign entry_apart[entry] = !used_q[entry] || (same == '0);
  end

  always_comb begin
    used_total  = '0;
    count_total = '0;
    for (int entry = 0; entry < ZAM_ENTRIES; entry++) begin
      used_total = used_total + 32'(used_q[entry]);
    end
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      count_total = count_total + 32'(count_q[slot]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      h_slot_good : assert (slot_good == '1);
      h_entry_good : assert (entry_good == '1);
      h_entry_apart : assert (entry_apart == '1);
      h_totals : assert (used_total == count_total);
      h_ready_chain : assert ((u_issue.ready_q & ~u_chain.valid_q) == '0);
    end
  end

endmodule
