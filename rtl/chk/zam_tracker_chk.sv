// Append, issue and slot-state rules of the request tracker.
module zam_tracker_chk
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APPEND
    input logic                       chain_valid_i,
    input logic                       chain_ready_i,
    input zam_entry_t                 chain_entry_i,
    input zam_line_addr_t             chain_line_addr_i,
    input logic                       stage_valid_i,
    input zam_line_addr_t             stage_line_addr_i,
    input logic                       stage_hit_i,
    input zam_slot_t                  stage_slot_i,
    input logic                       look_hold_valid_i,
    input logic       [ZAM_SET_W-1:0] look_hold_set_i,
    input logic                       look_next_valid_i,
    input logic       [ZAM_SET_W-1:0] look_next_set_i,
    input logic                       look_advance_i,
    input logic                       hit_mark_i,
    input zam_slot_t                  hit_mark_slot_i,
    input logic                       free_mark_i,
    input zam_slot_t                  free_mark_slot_i,
    input logic                       step_i,
    input logic                       link_valid_i,
    input zam_line_addr_t             link_line_addr_i,
    input logic                       link_hit_i,
    input zam_slot_t                  link_slot_i,
    input logic                       victim_req_i,
    input logic                       victim_grant_i,
    input logic                       alloc_valid_i,
    input zam_slot_t                  alloc_slot_i,
    input logic       [ZAM_SLOTS-1:0] slot_busy_i,
    input logic                       append_valid_i,
    input logic                       merge_i,
    input zam_entry_t                 merge_group_i,

    // ISSUE
    input logic                              issue_valid_i,
    input zam_slot_t                         issue_slot_i,
    input zam_entry_t                        issue_group_i,
    input zam_slot_t                         look_slot_i,
    input logic            [  ZAM_SLOTS-1:0] issue_grant_i,
    input logic                              issue_fp_i,
    input logic            [  ZAM_SLOTS-1:0] chain_nonempty_i,
    input zam_entry_t      [  ZAM_SLOTS-1:0] chain_head_i,
    input logic            [  ZAM_SLOTS-1:0] ready_flop_i,
    input logic            [  ZAM_SLOTS-1:0] slot_ready_i,
    input logic                              close_valid_i,
    input zam_entry_t                        close_group_i,
    input logic            [ZAM_ENTRIES-1:0] group_busy_i,
    input zam_slot_state_e [  ZAM_SLOTS-1:0] slot_state_i,
    input logic            [  ZAM_SLOTS-1:0] slot_valid_i,
    input logic                              bubble_i,
    input logic                              pass_valid_i,
    input zam_pass_t                         pass_i,
    input logic                              retire_valid_i,
    input zam_slot_t                         retire_slot_i,

    // RESIDENCY AND RECALL
    input logic           [ZAM_FILL_LANES-1:0] held_valid_i,
    input zam_slot_t      [ZAM_FILL_LANES-1:0] held_slot_i,
    input logic                                drain_valid_i,
    input zam_slot_t                           drain_slot_i,
    input logic                                release_valid_i,
    input zam_slot_t                           release_slot_i,
    input logic                                release_refill_i,
    input logic           [     ZAM_SLOTS-1:0] recall_block_i,
    input logic           [     ZAM_SLOTS-1:0] inflight_zero_i,
    input logic           [     ZAM_SLOTS-1:0] first_pass_owed_i,
    input logic                                refill_read_i,
    input logic                                refill_valid_i,
    input logic                                refill_ready_i,
    input zam_slot_t                           refill_slot_i,
    input zam_line_addr_t                      refill_line_addr_i,

    // ENTRY RELEASE
    input logic       free_valid_i,
    input zam_entry_t free_entry_i
);

  localparam int unsigned INFLIGHT_LIMIT = 8;

  // SHADOW STATE
  // Entries are live from append to free and passed once their group issues.
  logic [ZAM_ENTRIES-1:0]      live_q;
  logic [ZAM_ENTRIES-1:0]      passed_q;
  logic [  ZAM_SLOTS-1:0][3:0] inflight_q;
  logic [  ZAM_SLOTS-1:0][1:0] since_fp_q;  // saturating cycles since an FP issue
  logic [ZAM_ENTRIES-1:0]      pass_members;
  logic                        accept;

  assign accept = chain_valid_i && chain_ready_i;

  always_comb begin
    pass_members = '0;
    if (pass_valid_i) begin
      pass_members[pass_i.head] = 1'b1;
      for (int index = 0; index < ZAM_MAX_MEMBERS - 1; index++) begin
        if (index < int'(pass_i.members.count_minus_one)) begin
          pass_members[pass_i.members.others[index]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q     <= '0;
      passed_q   <= '0;
      inflight_q <= '0;
      since_fp_q <= '1;
    end else begin
      for (int entry = 0; entry < ZAM_ENTRIES; entry++) begin
        if (accept && (chain_entry_i == ZAM_ENTRY_W'(entry))) begin
          live_q[entry]   <= 1'b1;
          passed_q[entry] <= 1'b0;
        end else if (free_valid_i && (free_entry_i == ZAM_ENTRY_W'(entry))) begin
          live_q[entry] <= 1'b0;
        end else if (pass_members[entry]) begin
          passed_q[entry] <= 1'b1;
        end
      end
      for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
        logic issue_here;
        issue_here = issue_valid_i && (issue_slot_i == ZAM_SLOT_W'(slot));
        inflight_q[slot] <= inflight_q[slot] + 4'(issue_here) -
            4'(retire_valid_i && (retire_slot_i == ZAM_SLOT_W'(slot)));
        if (issue_here && issue_fp_i) begin
          since_fp_q[slot] <= '0;
        end else if (since_fp_q[slot] != '1) begin
          since_fp_q[slot] <= since_fp_q[slot] + 2'd1;
        end
      end
    end
  end

  // APPEND
  logic                 last_link_q;
  zam_line_addr_t       last_line_q;
  zam_slot_t            last_slot_q;
  logic                 clash;
  logic [ZAM_SLOTS-1:0] linked_q;  // link into the slot one cycle back
  logic [ZAM_SLOTS-1:0] linked_before_q;  // two cycles back

  assign clash = stage_valid_i && stage_hit_i && release_valid_i && !release_refill_i &&
      (release_slot_i == stage_slot_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_link_q <= 1'b0;
      linked_q <= '0;
      linked_before_q <= '0;
    end else begin
      last_link_q <= link_valid_i;
      linked_before_q <= linked_q;
      for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
        linked_q[slot] <= link_valid_i && (link_slot_i == ZAM_SLOT_W'(slot));
      end
    end
    last_line_q <= link_line_addr_i;
    last_slot_q <= link_slot_i;
  end

  a_step_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_i |-> stage_valid_i && (stage_hit_i || victim_grant_i));

  // A3 links exactly the op that left A2, on its hit slot or its new way.
  a_link_after_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_valid_i == $past(step_i)
      && (!link_valid_i || ((link_line_addr_i == $past(stage_line_addr_i))
                            && (link_hit_i == $past(stage_hit_i))
                            && (link_slot_i == $past(stage_hit_i ? stage_slot_i : alloc_slot_i)))));

  a_link_hit_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_valid_i |-> slot_state_i[link_slot_i] != ZAM_SLOT_INVALID);

  // The op in A3 counts as a chain, so its slot is only released with a refill.
  a_link_not_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_valid_i && release_valid_i && (release_slot_i == link_slot_i) |-> release_refill_i);

  a_victim_on_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_req_i == (stage_valid_i && !stage_hit_i));

  a_alloc_on_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i == (victim_req_i && victim_grant_i));

  a_alloc_idle_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !slot_busy_i[alloc_slot_i]);

  a_hold_without_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_req_i && !victim_grant_i |-> !step_i && !chain_ready_i);

  a_hold_on_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clash |-> !step_i);

  a_clash_then_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clash |=> stage_valid_i && !stage_hit_i);

  // A2 takes one op per cycle, so a step to A3 frees it for the next op.
  a_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stage_valid_i || step_i |-> chain_ready_i);

  a_stage_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |=> stage_valid_i && (stage_line_addr_i == $past(chain_line_addr_i)));

  // CANDIDATE SETS
  a_look_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      look_hold_valid_i == stage_valid_i
      && (!stage_valid_i || look_hold_set_i == zam_set_of(stage_line_addr_i)));

  a_look_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      look_next_valid_i == chain_valid_i
      && (!chain_valid_i || look_next_set_i == zam_set_of(chain_line_addr_i)));

  a_look_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      look_advance_i == (!stage_valid_i || step_i));

  a_hit_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit_mark_i == (stage_valid_i && stage_hit_i)
      && (!hit_mark_i || hit_mark_slot_i == stage_slot_i));

  // The op asking for a victim was named one cycle earlier as the held op or
  // as the op entering A2, so the fill engine always has its snapshot.
  logic                 named_valid_q;
  logic [ZAM_SET_W-1:0] named_set_q;

  always_ff @(posedge clk_i) begin
    named_valid_q <= rst_ni && (look_advance_i ? look_next_valid_i : look_hold_valid_i);
    named_set_q   <= look_advance_i ? look_next_set_i : look_hold_set_i;
  end

  a_request_has_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_req_i |-> named_valid_q && (named_set_q == zam_set_of(stage_line_addr_i)));

  // A slot marked free is idle in the next cycle unless an op in A2 hits it
  // in the marking cycle. That op is in A3 in the next cycle.
  logic      free_mark_q;
  zam_slot_t free_mark_slot_q;
  logic      free_linked_q;

  always_ff @(posedge clk_i) begin
    free_mark_q      <= rst_ni && free_mark_i;
    free_mark_slot_q <= free_mark_slot_i;
    free_linked_q    <= hit_mark_i && (hit_mark_slot_i == free_mark_slot_i);
  end

  a_free_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_mark_q && !free_linked_q |-> !slot_busy_i[free_mark_slot_q]);

  // PASS LATENCY
  // The free mark compares the retiring slot with a trail of younger passes,
  // which is exact only while every pass retires ZAM_STAGE_WRITE cycles after P0.
  logic      [ZAM_STAGE_WRITE-1:0] sent_valid_q;
  zam_slot_t [ZAM_STAGE_WRITE-1:0] sent_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sent_valid_q <= '0;
    end else begin
      sent_valid_q <= {sent_valid_q[ZAM_STAGE_WRITE-2:0], pass_valid_i};
    end
    sent_slot_q <= {sent_slot_q[ZAM_STAGE_WRITE-2:0], pass_i.slot};
  end

  a_retire_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_valid_i == sent_valid_q[ZAM_STAGE_WRITE-1]
      && (!retire_valid_i || retire_slot_i == sent_slot_q[ZAM_STAGE_WRITE-1]));

  a_free_mark_last_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_mark_i == (retire_valid_i && (inflight_q[retire_slot_i] == 4'd1)
                      && !chain_nonempty_i[retire_slot_i] && !first_pass_owed_i[retire_slot_i]
                      && !(link_valid_i && (link_slot_i == retire_slot_i)))
      && (!free_mark_i || free_mark_slot_i == retire_slot_i));

  a_free_mark_no_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_mark_i |-> !(issue_valid_i && issue_slot_i == free_mark_slot_i));

  a_one_line_one_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_valid_i && last_link_q && (link_line_addr_i == last_line_q) |->
      link_slot_i == last_slot_q);

  a_append_on_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni) append_valid_i == link_valid_i);

  a_append_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !live_q[chain_entry_i]);

  // Illegal requests and barrier arrivals free entries the tracker never saw.
  a_free_after_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i && live_q[free_entry_i] |-> passed_q[free_entry_i]);

  // ISSUE
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(issue_grant_i));

  a_grant_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_grant_i & ~slot_ready_i) == '0);

  a_grant_given :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|slot_ready_i) |-> (|issue_grant_i));

  a_grant_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|issue_grant_i) |-> issue_grant_i[issue_slot_i]);

  // BOUNDED WAIT
  // A slot that requests without a break is served within 15 issues of its
  // group of 16, and a group within 7 issues of other groups. Owed slots
  // alone request while any ready slot is owed.
  localparam int unsigned ARB_GROUP_SLOTS = 16;
  localparam int unsigned ARB_GROUPS = ZAM_SLOTS / ARB_GROUP_SLOTS;
  localparam int unsigned ARB_MEMBER_W = $clog2(ARB_GROUP_SLOTS);

  logic [ ZAM_SLOTS-1:0]                 arb_request;
  logic [ARB_GROUPS-1:0]                 arb_group_request;
  logic [ ZAM_SLOTS-1:0][ARB_MEMBER_W:0] member_waited_q;  // issues to others of its group
  logic [ARB_GROUPS-1:0][ARB_MEMBER_W:0] group_waited_q;  // issues to other groups
  logic [ARB_GROUPS-1:0]                 issue_group;

  assign arb_request = ((slot_ready_i & first_pass_owed_i) != '0) ?
      (slot_ready_i & first_pass_owed_i) : slot_ready_i;

  for (genvar group = 0; group < ARB_GROUPS; group++) begin : g_arb_group
    assign arb_group_request[group] = |arb_request[group*ARB_GROUP_SLOTS+:ARB_GROUP_SLOTS];
    assign issue_group[group] = issue_valid_i &&
        ((issue_slot_i >> ARB_MEMBER_W) == ZAM_SLOT_W'(group));
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      if (!rst_ni || !arb_request[slot] ||
          (issue_valid_i && (issue_slot_i == ZAM_SLOT_W'(slot)))) begin
        member_waited_q[slot] <= '0;
      end else if (issue_group[slot>>ARB_MEMBER_W]) begin
        member_waited_q[slot] <= member_waited_q[slot] + 1'b1;
      end
    end
    for (int group = 0; group < ARB_GROUPS; group++) begin
      if (!rst_ni || !arb_group_request[group] || issue_group[group]) begin
        group_waited_q[group] <= '0;
      end else if (issue_valid_i) begin
        group_waited_q[group] <= group_waited_q[group] + 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_member_wait
    a_member_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        member_waited_q[slot] < (ARB_MEMBER_W + 1)'(ARB_GROUP_SLOTS));
  end

  for (genvar group = 0; group < ARB_GROUPS; group++) begin : g_group_wait
    a_group_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        group_waited_q[group] < (ARB_MEMBER_W + 1)'(ARB_GROUPS));
  end

  a_issue_from_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> slot_ready_i[issue_slot_i]);

  a_issue_valid_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i |-> (slot_state_i[issue_slot_i] == ZAM_SLOT_VALID) && chain_nonempty_i[issue_slot_i]);

  // The arbiter reads the tracker's own copy of the line-valid state, which
  // must equal the directory in every cycle.
  logic [ZAM_SLOTS-1:0] state_valid;

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_state_valid
    assign state_valid[slot] = slot_state_i[slot] == ZAM_SLOT_VALID;
  end

  a_slot_valid_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_valid_i == state_valid);

  // The head group from the select tree is the chain head of the looked-up
  // slot in every cycle, also without an issue, because the group ports are
  // unqualified.
  a_issue_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_group_i == chain_head_i[look_slot_i]);

  a_issue_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> !group_busy_i[issue_group_i]);

  a_issue_no_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> !bubble_i);

  a_bubble_hole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bubble_i |=> !pass_valid_i);

  a_issue_recall_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i |-> !recall_block_i[issue_slot_i] || first_pass_owed_i[issue_slot_i]);

  a_issue_fp_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i |-> int'(since_fp_q[issue_slot_i]) >= ZAM_FP_ISSUE_GAP - 1);

  a_issue_owed_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i && ((slot_ready_i & first_pass_owed_i) != '0) |->
      first_pass_owed_i[issue_slot_i]);

  a_issue_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slot_ready_i != '0) && !bubble_i && !refill_read_i |-> issue_valid_i);

  a_close_on_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_valid_i == issue_valid_i);

  a_close_issued_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i |-> close_group_i == issue_group_i);

  a_no_merge_into_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_i && close_valid_i |-> merge_group_i != close_group_i);

  a_pass_after_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |=> pass_valid_i);

  a_pass_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid_i |-> !$isunknown(pass_i));

  a_pass_members_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_i |-> (pass_members & ~(live_q & ~passed_q)) == '0);

  // SLOT STATE
  a_retire_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_valid_i |-> !inflight_zero_i[retire_slot_i]);

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_slot
    a_inflight_tracks :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        inflight_zero_i[slot] == (inflight_q[slot] == '0));

    a_inflight_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(inflight_q[slot]) < INFLIGHT_LIMIT);

    // The ready flop never claims a busy head, and it is exact when no op
    // linked into the slot in the two cycles before.
    a_ready_safe :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ready_flop_i[slot] |-> chain_nonempty_i[slot] && !group_busy_i[chain_head_i[slot]] &&
        (int'(since_fp_q[slot]) >= ZAM_FP_ISSUE_GAP - 1));

    a_ready_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !linked_q[slot] && !linked_before_q[slot] |-> ready_flop_i[slot] ==
        (chain_nonempty_i[slot] && !group_busy_i[chain_head_i[slot]] &&
         (int'(since_fp_q[slot]) >= ZAM_FP_ISSUE_GAP - 1)));

    a_busy_definition :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_busy_i[slot] == (chain_nonempty_i[slot] || !inflight_zero_i[slot] ||
                              first_pass_owed_i[slot] ||
                              (link_valid_i && (link_slot_i == ZAM_SLOT_W'(slot)))));
  end

  for (genvar lane = 0; lane < ZAM_FILL_LANES; lane++) begin : g_held
    a_held_with_chain :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_valid_i[lane] |-> chain_nonempty_i[held_slot_i[lane]]);

    a_held_sets_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_valid_i[lane] |=> first_pass_owed_i[$past(
        held_slot_i[lane]
    )]);
  end

  a_held_slots_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &held_valid_i |-> held_slot_i[0] != held_slot_i[1]);

  a_drain_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_valid_i |-> inflight_zero_i[drain_slot_i] && !first_pass_owed_i[drain_slot_i]);

  a_release_refill_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i |-> release_refill_i == (chain_nonempty_i[release_slot_i] ||
                                               (link_valid_i && (link_slot_i == release_slot_i))));

  // REFILL REQUEST
  zam_handshake_chk #(
      .WIDTH(ZAM_SLOT_W + ZAM_LINE_ADDR_W)
  ) u_refill_handshake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(refill_valid_i),
      .ready_i(refill_ready_i),
      .data_i ({refill_slot_i, refill_line_addr_i})
  );

  // QUIET IN RESET
  a_reset_quiet :
  assert property (@(posedge clk_i)
      !rst_ni |-> !chain_ready_i && !victim_req_i && !alloc_valid_i && !append_valid_i &&
      !step_i && !link_valid_i && !look_hold_valid_i && !look_next_valid_i && !hit_mark_i &&
      !issue_valid_i && !pass_valid_i && !refill_valid_i);

endmodule

bind zam_tracker zam_tracker_chk u_zam_tracker_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .chain_valid_i     (chain.valid),
    .chain_ready_i     (chain.ready),
    .chain_entry_i     (chain.req.entry),
    .chain_line_addr_i (chain.req.line_addr),
    .stage_valid_i     (second_valid_q),
    .stage_line_addr_i (second_req_q.line_addr),
    .stage_hit_i       (second_hit_q),
    .stage_slot_i      (second_slot_q),
    .look_hold_valid_i (victim.look_hold_valid),
    .look_hold_set_i   (victim.look_hold_set),
    .look_next_valid_i (victim.look_next_valid),
    .look_next_set_i   (victim.look_next_set),
    .look_advance_i    (victim.advance),
    .hit_mark_i        (victim.append_valid),
    .hit_mark_slot_i   (victim.append_slot),
    .free_mark_i       (victim.free_valid),
    .free_mark_slot_i  (victim.free_slot),
    .step_i            (step),
    .link_valid_i      (link),
    .link_line_addr_i  (link_req_q.line_addr),
    .link_hit_i        (link_hit_q),
    .link_slot_i       (link_slot),
    .victim_req_i      (victim.req_valid),
    .victim_grant_i    (victim.grant),
    .alloc_valid_i     (dir.alloc_valid),
    .alloc_slot_i      (dir.alloc_slot),
    .slot_busy_i       (victim.slot_busy),
    .append_valid_i    (merge.append_valid),
    .merge_i           (merge.merge),
    .merge_group_i     (merge.merge_group),
    .issue_valid_i     (issue_valid),
    .issue_slot_i      (issue_slot),
    .issue_group_i     (look_group),
    .look_slot_i       (look_slot),
    .issue_grant_i     (issue_grant),
    .issue_fp_i        (look_fp),
    .chain_nonempty_i  (chain_valid),
    .chain_head_i      (chain_head),
    .ready_flop_i      (u_issue.ready_q),
    .slot_ready_i      (u_issue.ready),
    .close_valid_i     (merge.close_valid),
    .close_group_i     (merge.close_group),
    .group_busy_i      (merge.group_busy),
    .slot_state_i      (dir.state),
    .slot_valid_i      (slot_valid_q),
    .bubble_i          (pass.bubble),
    .pass_valid_i      (pass.valid),
    .pass_i            (pass.pass),
    .retire_valid_i    (pass.retire_valid),
    .retire_slot_i     (pass.retire_slot),
    .held_valid_i      (residency.held_valid),
    .held_slot_i       (residency.held_slot),
    .drain_valid_i     (residency.drain_valid),
    .drain_slot_i      (residency.drain_slot),
    .release_valid_i   (residency.release_valid),
    .release_slot_i    (residency.release_slot),
    .release_refill_i  (residency.release_refill),
    .recall_block_i    (recall_block_q),
    .inflight_zero_i   (inflight_zero_o),
    .first_pass_owed_i (first_pass_owed_o),
    .refill_read_i     (refill_read),
    .refill_valid_i    (refill_req_valid_o),
    .refill_ready_i    (refill_req_ready_i),
    .refill_slot_i     (refill_req_slot_o),
    .refill_line_addr_i(refill_req_line_addr_o),
    .free_valid_i      (free.valid),
    .free_entry_i      (free.entry)
);
