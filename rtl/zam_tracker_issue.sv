// Issue arbiter over the slots whose head group is ready, with per-slot pass state.
module zam_tracker_issue
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CHAINS
    input logic       [ZAM_SLOTS-1:0] chain_valid_i,
    input logic       [ZAM_SLOTS-1:0] chain_single_i,  // head group is the tail
    input zam_entry_t [ZAM_SLOTS-1:0] chain_head_i,
    input logic                       head_fp_i,
    input logic                       head_next_last_i,  // group after the issued head is the tail

    // LINK FROM THE APPEND STAGE
    input logic                      link_valid_i,
    input zam_slot_t                 link_slot_i,
    input logic      [ZAM_SLOTS-1:0] append_slot_i,  // decoded slot of the op in A3

    // SLOT CONDITIONS
    input logic      [     ZAM_SLOTS-1:0] slot_valid_i,  // directory state is valid
    input logic      [     ZAM_SLOTS-1:0] recall_block_i,
    input logic                           bubble_i,
    input logic                           hold_i,
    input logic      [ZAM_FILL_LANES-1:0] held_valid_i,
    input zam_slot_t [ZAM_FILL_LANES-1:0] held_slot_i,
    input logic                           retire_valid_i,
    input zam_slot_t                      retire_slot_i,

    // SELECTION
    output logic                       issue_valid_o,
    output zam_slot_t                  issue_slot_o,
    output logic       [ZAM_SLOTS-1:0] issue_grant_o,
    output zam_entry_t                 issue_group_o,  // head group of the winner
    output logic                       issue_last_o,  // the winner's head group is its tail
    output logic                       append_ready_o,  // slot of the op in A3 asks with its tail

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

  typedef struct packed {
    zam_slot_t  slot;
    zam_entry_t group;
    logic       last;
  } winner_t;

  // Requests below a node, by rank. An owed request above the pointer ranks
  // highest, then any owed request, then a request above the pointer, then
  // any request.
  typedef struct packed {
    logic owed_masked;
    logic owed;
    logic masked;
    logic any;
  } rank_t;

  typedef struct packed {
    rank_t   rank;
    winner_t winner;
  } pick_t;

  // A node takes its upper half only when that ranks strictly higher, so
  // without any request the tree picks input 0, as the encoded grant index did.
  function automatic logic takes_upper(rank_t lower, rank_t upper);
    return (upper.owed_masked && !lower.owed_masked) || (upper.owed && !lower.owed) ||
        (upper.masked && !lower.owed && !lower.masked) || (upper.any && !lower.any);
  endfunction

  // Lowest input of the highest rank through a tree of 2:1 selects, in heap
  // order with the root at node 1. The member trees have GROUP_SLOTS inputs
  // and the group tree has GROUPS.
  typedef struct packed {
    pick_t [2*GROUP_SLOTS-1:1] node;
    logic  [  GROUP_SLOTS-1:1] take;  // node takes its upper half
  } member_tree_t;

  typedef struct packed {
    pick_t [2*GROUPS-1:1] node;
    logic  [  GROUPS-1:1] take;
  } group_tree_t;

  function automatic member_tree_t member_tree_of(pick_t [GROUP_SLOTS-1:0] leaves);
    member_tree_t tree;
    tree.node[2*GROUP_SLOTS-1:GROUP_SLOTS] = leaves;
    for (int index = GROUP_SLOTS - 1; index > 0; index--) begin
      tree.take[index] = takes_upper(tree.node[2*index].rank, tree.node[2*index+1].rank);
      tree.node[index].winner = tree.take[index] ? tree.node[2*index+1].winner :
          tree.node[2*index].winner;
      tree.node[index].rank = tree.node[2*index].rank | tree.node[2*index+1].rank;
    end
    return tree;
  endfunction

  function automatic group_tree_t group_tree_of(pick_t [GROUPS-1:0] leaves);
    group_tree_t tree;
    tree.node[2*GROUPS-1:GROUPS] = leaves;
    for (int index = GROUPS - 1; index > 0; index--) begin
      tree.take[index] = takes_upper(tree.node[2*index].rank, tree.node[2*index+1].rank);
      tree.node[index].winner = tree.take[index] ? tree.node[2*index+1].winner :
          tree.node[2*index].winner;
      tree.node[index].rank = tree.node[2*index].rank | tree.node[2*index+1].rank;
    end
    return tree;
  endfunction

  // One-hot position of the winner, from the root down.
  function automatic logic [GROUP_SLOTS-1:0] member_lead_of(logic [GROUP_SLOTS-1:1] take);
    logic [2*GROUP_SLOTS-1:1] reach;
    reach[1] = 1'b1;
    for (int index = 1; index < GROUP_SLOTS; index++) begin
      reach[2*index]   = reach[index] && !take[index];
      reach[2*index+1] = reach[index] && take[index];
    end
    return reach[2*GROUP_SLOTS-1:GROUP_SLOTS];
  endfunction

  function automatic logic [GROUPS-1:0] group_lead_of(logic [GROUPS-1:1] take);
    logic [2*GROUPS-1:1] reach;
    reach[1] = 1'b1;
    for (int index = 1; index < GROUPS; index++) begin
      reach[2*index]   = reach[index] && !take[index];
      reach[2*index+1] = reach[index] && take[index];
    end
    return reach[2*GROUPS-1:GROUPS];
  endfunction

  logic [ZAM_SLOTS-1:0][INFLIGHT_W-1:0] inflight_q;
  logic [ZAM_SLOTS-1:0][     GAP_W-1:0] gap_q;
  logic [ZAM_SLOTS-1:0]                 owed_q;
  logic [ZAM_SLOTS-1:0]                 ready_q;  // chain valid, head group not busy, gap over
  logic                                 link_last_valid_q;
  zam_slot_t                            link_last_slot_q;

  logic [GROUPS-1:0][GROUP_SLOTS-1:0] member_mask_q;  // members above the last winner
  logic [GROUPS-1:0]                  group_mask_q;  // groups above the last winner

  // REQUESTS
  // Only tracker flops meet here, so arbitration starts at the top of the cycle.
  logic [ZAM_SLOTS-1:0]                 ready;
  logic [ZAM_SLOTS-1:0]                 ready_owed;
  logic                                 allow;

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_ready
    assign ready[slot] = ready_q[slot] && slot_valid_i[slot] &&
        !(recall_block_i[slot] && !owed_q[slot]);
  end

  assign ready_owed = ready & owed_q;

  // TWO-LEVEL ROUND ROBIN
  // Groups of 16 slots take turns, and so do the slots of a group. The winner
  // carries its slot, head group and close flags through one select tree, so
  // the request vector never meets an encoded index and a head lookup.
  // A slot that owes its first pass wins, so a recall cannot starve it.
  pick_t       [GROUPS-1:0]                  group_leaf;
  logic        [GROUPS-1:0][GROUP_SLOTS-1:0] member_lead;
  group_tree_t                               group_tree;
  logic        [GROUPS-1:0]                  group_lead;
  pick_t                                     root;
  winner_t                                   winner;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    pick_t        [GROUP_SLOTS-1:0] member_leaf;
    member_tree_t                   member_tree;

    for (genvar member = 0; member < GROUP_SLOTS; member++) begin : g_member
      localparam int unsigned SLOT = group * GROUP_SLOTS + member;
      assign member_leaf[member].rank.owed_masked = ready_owed[SLOT] && member_mask_q[group][member];
      assign member_leaf[member].rank.owed = ready_owed[SLOT];
      assign member_leaf[member].rank.masked = ready[SLOT] && member_mask_q[group][member];
      assign member_leaf[member].rank.any = ready[SLOT];
      assign member_leaf[member].winner.slot = ZAM_SLOT_W'(SLOT);
      assign member_leaf[member].winner.group = chain_head_i[SLOT];
      assign member_leaf[member].winner.last = chain_single_i[SLOT];
    end

    assign member_tree = member_tree_of(member_leaf);
    assign member_lead[group] = member_lead_of(member_tree.take);
    assign group_leaf[group].rank.owed_masked = member_tree.node[1].rank.owed && group_mask_q[group];
    assign group_leaf[group].rank.owed = member_tree.node[1].rank.owed;
    assign group_leaf[group].rank.masked = member_tree.node[1].rank.any && group_mask_q[group];
    assign group_leaf[group].rank.any = member_tree.node[1].rank.any;
    assign group_leaf[group].winner = member_tree.node[1].winner;
  end

  assign group_tree = group_tree_of(group_leaf);
  assign group_lead = group_lead_of(group_tree.take);
  assign root = group_tree.node[1];
  assign winner = root.winner;

  // Reset, bubble and refill read gate the issue after the pick, because the
  // reset port arrives late in the cycle.
  assign allow = rst_ni && !bubble_i && !hold_i;
  assign issue_valid_o = allow && root.rank.any;
  assign issue_slot_o = winner.slot;
  assign issue_group_o = winner.group;
  assign issue_last_o = root.rank.any && winner.last;

  // The merge takes this in place of the winner, so it does not wait for the
  // arbiter. It is a superset of an issue that closes the tail group of the
  // op in A3. It costs a merge when another slot wins or the issue is gated
  // after the pick, and the op then opens a new group.
  assign append_ready_o = |(ready & chain_single_i & append_slot_i);

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_grant
    assign issue_grant_o[slot] = root.rank.any && group_lead[slot/GROUP_SLOTS] &&
        member_lead[slot/GROUP_SLOTS][slot%GROUP_SLOTS];
  end

  // POINTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      member_mask_q <= '0;
      group_mask_q  <= '0;
    end else if (issue_valid_o) begin
      for (int member = 0; member < GROUP_SLOTS; member++) begin
        member_mask_q[winner.slot[MEMBER_W+:GROUP_W]][member] <=
            MEMBER_W'(member) > winner.slot[MEMBER_W-1:0];
      end
      for (int group = 0; group < GROUPS; group++) begin
        group_mask_q[group] <= GROUP_W'(group) > winner.slot[MEMBER_W+:GROUP_W];
      end
    end
  end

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
