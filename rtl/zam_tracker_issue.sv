// Issue arbiter over the slots whose head group is ready, with per-slot pass state.
module zam_tracker_issue
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CHAINS
    input logic [ZAM_SLOTS-1:0] chain_valid_i,
    input logic [ZAM_SLOTS-1:0] chain_single_i,  // head group is the tail
    input logic                 head_fp_i,
    input logic                 head_next_last_i,  // group after the issued head is the tail

    // LINK FROM THE APPEND STAGE
    input logic      link_valid_i,
    input zam_slot_t link_slot_i,

    // SLOT CONDITIONS
    input zam_slot_state_e [     ZAM_SLOTS-1:0] slot_state_i,
    input logic            [     ZAM_SLOTS-1:0] recall_block_i,
    input logic                                 bubble_i,
    input logic                                 hold_i,
    input logic            [ZAM_FILL_LANES-1:0] held_valid_i,
    input zam_slot_t       [ZAM_FILL_LANES-1:0] held_slot_i,
    input logic                                 retire_valid_i,
    input zam_slot_t                            retire_slot_i,

    // SELECTION
    output logic                 issue_valid_o,
    output zam_slot_t            issue_slot_o,
    output logic [ZAM_SLOTS-1:0] issue_grant_o,

    // PER-SLOT STATUS
    output logic [ZAM_SLOTS-1:0] slot_busy_o,
    output logic [ZAM_SLOTS-1:0] inflight_zero_o,
    output logic [ZAM_SLOTS-1:0] first_pass_owed_o
);

  // Seven passes at most are in flight per slot between issue and retire.
  localparam int unsigned INFLIGHT_W = 4;
  localparam int unsigned GAP_W = $clog2(ZAM_FP_ISSUE_GAP);
  localparam logic [GAP_W-1:0] GAP_START = GAP_W'(ZAM_FP_ISSUE_GAP - 1);

  // ARBITER SHAPE
  localparam int unsigned GROUP_SLOTS = 16;
  localparam int unsigned GROUPS = ZAM_SLOTS / GROUP_SLOTS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned MEMBER_W = $clog2(GROUP_SLOTS);

  logic [ZAM_SLOTS-1:0][INFLIGHT_W-1:0] inflight_q;
  logic [ZAM_SLOTS-1:0][     GAP_W-1:0] gap_q;
  logic [ZAM_SLOTS-1:0]                 owed_q;
  logic [ZAM_SLOTS-1:0]                 ready_q;  // chain valid, head group not busy, gap over
  logic                                 link_last_valid_q;
  zam_slot_t                            link_last_slot_q;

  // REQUESTS
  // Only flop outputs meet here, so arbitration starts at the top of the cycle.
  logic [ZAM_SLOTS-1:0]                 ready;
  logic [ZAM_SLOTS-1:0]                 ready_owed;
  logic [ZAM_SLOTS-1:0]                 request;
  logic                                 allow;

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_ready
    assign ready[slot] = ready_q[slot] && (slot_state_i[slot] == ZAM_SLOT_VALID) &&
        !(recall_block_i[slot] && !owed_q[slot]);
  end

  // A slot that owes its first pass wins, so a recall cannot starve it.
  assign ready_owed = ready & owed_q;
  assign request = (|ready_owed) ? ready_owed : ready;

  // TWO-LEVEL ROUND ROBIN
  logic [GROUPS-1:0][GROUP_SLOTS-1:0] member_grant;
  logic [GROUPS-1:0][   MEMBER_W-1:0] member_index;
  logic [GROUPS-1:0]                  group_request;
  logic [GROUPS-1:0]                  group_grant;
  logic [ GROUP_W-1:0]                group_index;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    assign group_request[group] = |request[group*GROUP_SLOTS+:GROUP_SLOTS];

    zam_rr_arb #(
        .N(GROUP_SLOTS)
    ) u_member_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (request[group*GROUP_SLOTS+:GROUP_SLOTS]),
        .advance_i    (issue_valid_o && group_grant[group]),
        .grant_o      (member_grant[group]),
        .grant_index_o(member_index[group])
    );

    assign issue_grant_o[group*GROUP_SLOTS+:GROUP_SLOTS] =
        group_grant[group] ? member_grant[group] : '0;
  end

  zam_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (group_request),
      .advance_i    (issue_valid_o),
      .grant_o      (group_grant),
      .grant_index_o(group_index)
  );

  // Reset, bubble and refill read gate the issue after the pick, because the
  // reset port arrives late in the cycle.
  assign allow = rst_ni && !bubble_i && !hold_i;
  assign issue_valid_o = allow && (|group_request);
  assign issue_slot_o  = {group_index, member_index[group_index]};

  // LAST LINK
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_last_valid_q <= 1'b0;
    end else begin
      link_last_valid_q <= link_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    link_last_slot_q <= link_slot_i;
  end

  // READY FLOPS
  // A group is busy in the two cycles after an op links into it. Links go to
  // the tail, and a link that opens a new group is counted as a link into the
  // old tail, because join or open is settled in the issue cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
        logic issue_here;
        logic linked;
        issue_here = issue_valid_o && issue_grant_o[slot];
        linked = (link_valid_i && (link_slot_i == ZAM_SLOT_W'(slot))) ||
            (link_last_valid_q && (link_last_slot_q == ZAM_SLOT_W'(slot)));

        if (issue_here) begin
          ready_q[slot] <= !chain_single_i[slot] && !(linked && head_next_last_i) && !head_fp_i;
        end else begin
          ready_q[slot] <= chain_valid_i[slot] && !(chain_single_i[slot] && linked) &&
              (gap_q[slot] <= GAP_W'(1));
        end
      end
    end
  end

  // PER-SLOT PASS STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      gap_q <= '0;
      owed_q <= '0;
    end else begin
      for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
        logic issue_here;
        logic retire_here;
        logic held_here;
        issue_here  = issue_valid_o && issue_grant_o[slot];
        retire_here = retire_valid_i && (retire_slot_i == ZAM_SLOT_W'(slot));
        held_here   = 1'b0;
        for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
          held_here = held_here || (held_valid_i[lane] && (held_slot_i[lane] == ZAM_SLOT_W'(slot)));
        end

        inflight_q[slot] <= inflight_q[slot] + INFLIGHT_W'(issue_here) - INFLIGHT_W'(retire_here);

        if (issue_here && head_fp_i) begin
          gap_q[slot] <= GAP_START;
        end else if (gap_q[slot] != '0) begin
          gap_q[slot] <= gap_q[slot] - GAP_W'(1);
        end

        if (held_here) begin
          owed_q[slot] <= 1'b1;
        end else if (issue_here) begin
          owed_q[slot] <= 1'b0;
        end
      end
    end
  end

  // STATUS
  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_status
    assign inflight_zero_o[slot] = inflight_q[slot] == '0;
    assign slot_busy_o[slot] = chain_valid_i[slot] || !inflight_zero_o[slot] || owed_q[slot];
  end

  assign first_pass_owed_o = owed_q;

endmodule
