// Issue arbiter over the slots whose head group is ready, with per-slot pass state.
module zam_tracker_issue
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CHAINS AND GROUPS
    input logic       [  ZAM_SLOTS-1:0] chain_valid_i,
    input zam_entry_t [  ZAM_SLOTS-1:0] chain_head_i,
    input logic       [ZAM_ENTRIES-1:0] group_busy_i,
    input logic                         head_fp_i,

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
    output logic      issue_valid_o,
    output zam_slot_t issue_slot_o,

    // PER-SLOT STATUS
    output logic [ZAM_SLOTS-1:0] slot_busy_o,
    output logic [ZAM_SLOTS-1:0] inflight_zero_o,
    output logic [ZAM_SLOTS-1:0] first_pass_owed_o
);

  // Seven passes at most are in flight per slot between issue and retire.
  localparam int unsigned INFLIGHT_W = 4;
  localparam int unsigned GAP_W = $clog2(ZAM_FP_ISSUE_GAP);
  localparam logic [GAP_W-1:0] GAP_START = GAP_W'(ZAM_FP_ISSUE_GAP - 1);

  logic [ZAM_SLOTS-1:0][INFLIGHT_W-1:0] inflight_q;
  logic [ZAM_SLOTS-1:0][     GAP_W-1:0] gap_q;
  logic [ZAM_SLOTS-1:0]                 owed_q;

  // READY SLOTS
  logic [ZAM_SLOTS-1:0]                 ready;
  logic [ZAM_SLOTS-1:0]                 ready_owed;
  logic [ZAM_SLOTS-1:0]                 request;
  logic                                 allow;
  logic [ZAM_SLOTS-1:0]                 grant;

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_ready
    assign ready[slot] = chain_valid_i[slot] && (slot_state_i[slot] == ZAM_SLOT_VALID) &&
        !group_busy_i[chain_head_i[slot]] && (gap_q[slot] == '0) &&
        !(recall_block_i[slot] && !owed_q[slot]);
  end

  // A slot that owes its first pass wins, so a recall cannot starve it.
  assign ready_owed = ready & owed_q;
  assign allow = rst_ni && !bubble_i && !hold_i;
  assign request = !allow ? '0 : ((|ready_owed) ? ready_owed : ready);

  zam_rr_arb #(
      .N(ZAM_SLOTS)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (request),
      .advance_i    (issue_valid_o),
      .grant_o      (grant),
      .grant_index_o(issue_slot_o)
  );

  assign issue_valid_o = |request;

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
        issue_here  = issue_valid_o && grant[slot];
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
