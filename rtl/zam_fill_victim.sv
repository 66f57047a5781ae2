// Victim way choice for a missing line, from snapshots of both candidate sets.
module zam_fill_victim
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CANDIDATE SETS FOR THE NEXT CYCLE
    input logic                      look_hold_valid_i,
    input logic      [ZAM_SET_W-1:0] look_hold_set_i,
    input logic                      look_next_valid_i,
    input logic      [ZAM_SET_W-1:0] look_next_set_i,
    input logic                      advance_i,
    input logic                      append_valid_i,
    input zam_slot_t                 append_slot_i,
    input logic                      free_valid_i,
    input zam_slot_t                 free_slot_i,
    input logic                      ready_valid_i,
    input zam_slot_t                 ready_slot_i,

    // REQUEST FROM THE APPEND STAGE
    input  logic                           req_valid_i,
    input  zam_line_addr_t                 req_line_addr_i,
    output logic                           grant_o,
    output zam_slot_t                      slot_o,
    output logic                           victim_valid_o,
    output zam_line_addr_t                 victim_line_addr_o,
    output logic           [ZAM_BEATS-1:0] victim_poison_o,
    output logic                           commit_o,

    // SLOT STATE
    input logic            [  ZAM_SLOTS-1:0]                 slot_busy_i,
    input logic            [  ZAM_SLOTS-1:0]                 slot_watched_i,
    input zam_slot_state_e [  ZAM_SLOTS-1:0]                 state_i,
    input zam_tag_t        [  ZAM_SLOTS-1:0]                 tag_i,
    input logic            [  ZAM_SLOTS-1:0][ ZAM_BEATS-1:0] poison_i,
    input logic            [   ZAM_SETS-1:0][ZAM_PLRU_W-1:0] plru_i,
    input logic                                              table_room_i,
    input logic            [ZAM_RECALLS-1:0]                 recall_valid_i,
    input zam_line_addr_t  [ZAM_RECALLS-1:0]                 recall_line_addr_i
);

  localparam int unsigned HOLD = 0;
  localparam int unsigned NEXT = 1;
  localparam int unsigned CANDIDATES = 2;

  typedef struct packed {
    logic [ZAM_SET_W-1:0]               set;
    logic [ZAM_WAYS-1:0]                invalid;
    logic [ZAM_WAYS-1:0]                blocked;  // busy, appended, recalled or granted
    logic [ZAM_WAYS-1:0]                watched;
    zam_tag_t [ZAM_WAYS-1:0]            tag;
    logic [ZAM_WAYS-1:0][ZAM_BEATS-1:0] poison;
    logic [ZAM_PLRU_W-1:0]              plru;
  } snapshot_t;

  typedef struct packed {
    zam_slot_t            slot;
    logic                 victim_valid;
    zam_line_addr_t       victim_line_addr;
    logic [ZAM_BEATS-1:0] victim_poison;
  } choice_t;

  // Node 0 is the root, nodes 1 and 2 split the lower and upper four ways,
  // nodes 3 to 6 the pairs. A set bit points the victim at the upper half.
  // The walk follows the bits and turns away from a half without candidates.
  // With no candidate at all there is no grant, so that case is left open.
  // Every node decides its turn from the candidates below it, and the pick
  // then only selects among the decided turns, to keep the walk two levels
  // of select deep after the decisions.
  function automatic logic [ZAM_WAY_W-1:0] plru_walk(input logic [ZAM_PLRU_W-1:0] tree,
                                                     input logic [ZAM_WAYS-1:0] offered);
    logic [ZAM_PLRU_W-1:0] upper;
    logic [ZAM_WAY_W-1:0] pick;

    upper[0] = tree[0] ? (|offered[7:4]) : ~|offered[3:0];
    upper[1] = tree[1] ? (|offered[3:2]) : ~|offered[1:0];
    upper[2] = tree[2] ? (|offered[7:6]) : ~|offered[5:4];
    for (int pair = 0; pair < ZAM_WAYS / 2; pair++) begin
      upper[3+pair] = tree[3+pair] ? offered[2*pair+1] : ~offered[2*pair];
    end

    pick[2] = upper[0];
    pick[1] = upper[1+pick[2]];
    pick[0] = upper[3+{pick[2], pick[1]}];
    return pick;
  endfunction

  // SNAPSHOTS
  logic      [CANDIDATES-1:0]                snap_valid_q;
  snapshot_t [CANDIDATES-1:0]                snap_q;
  snapshot_t [CANDIDATES-1:0]                snap_d;
  logic      [CANDIDATES-1:0][ZAM_SET_W-1:0] look_set;
  logic                                      advance_q;

  // CHOICE PER SNAPSHOT
  logic      [ ZAM_SET_W-1:0]                req_set;
  logic      [CANDIDATES-1:0][ ZAM_WAYS-1:0] free_invalid;
  logic      [CANDIDATES-1:0][ ZAM_WAYS-1:0] free_unwatched;
  logic      [CANDIDATES-1:0][ ZAM_WAYS-1:0] free_any;
  logic      [CANDIDATES-1:0]                has_invalid;
  logic      [CANDIDATES-1:0]                has_unwatched;
  logic      [CANDIDATES-1:0][ZAM_WAY_W-1:0] way_invalid;
  logic      [CANDIDATES-1:0][ZAM_WAY_W-1:0] way_unwatched;
  logic      [CANDIDATES-1:0][ZAM_WAY_W-1:0] way_any;
  logic      [CANDIDATES-1:0][ZAM_WAY_W-1:0] way;
  logic      [CANDIDATES-1:0]                snapshot_match;
  logic      [CANDIDATES-1:0]                way_found;
  choice_t   [CANDIDATES-1:0]                choice;
  logic      [CANDIDATES-1:0]                choice_grant;

  // SELECTED CHOICE
  choice_t                                   chosen;

  // SNAPSHOT CYCLE
  // Both sets that the next request can be in are registered. The events of
  // this cycle are folded into the registered bits: a hit in A2 links, a new
  // recall entry, a slot whose last pass retires, a fill that completes and
  // the way granted by this cycle's choice. The grant is folded here rather
  // than compared in the choice cycle to keep it off the grant path.
  assign look_set[HOLD] = look_hold_set_i;
  assign look_set[NEXT] = look_next_set_i;

  always_comb begin
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      snap_d[candidate].set  = look_set[candidate];
      snap_d[candidate].plru = plru_i[look_set[candidate]];
      for (int index = 0; index < ZAM_WAYS; index++) begin
        zam_slot_t       slot;
        zam_slot_state_e state;
        logic            state_busy;
        logic            appended;
        logic            recalled;
        logic            freed;
        logic            filled;
        logic            granted;

        slot = {look_set[candidate], ZAM_WAY_W'(index)};
        state = state_i[slot];
        filled = ready_valid_i && (ready_slot_i == slot);
        state_busy = (state != ZAM_SLOT_INVALID) && (state != ZAM_SLOT_VALID) && !filled;
        appended = append_valid_i && (append_slot_i == slot);
        freed = free_valid_i && (free_slot_i == slot);
        granted = commit_o && (slot_o == slot);
        // A recalled way is left to its recall, which drains it so that its
        // watchers are woken with reason RECALL.
        recalled = 1'b0;
        for (int entry = 0; entry < ZAM_RECALLS; entry++) begin
          recalled = recalled || (recall_valid_i[entry]
              && (recall_line_addr_i[entry] == {tag_i[slot], look_set[candidate]}));
        end

        snap_d[candidate].invalid[index] = (state == ZAM_SLOT_INVALID) && !filled;
        snap_d[candidate].blocked[index] = (slot_busy_i[slot] && !freed) || state_busy || appended
            || ((state != ZAM_SLOT_INVALID) && recalled) || granted;
        snap_d[candidate].watched[index] = slot_watched_i[slot];
        snap_d[candidate].tag[index] = tag_i[slot];
        // Poison is taken here and not at the grant. A way's poison changes
        // only while it is busy or filling, so for every way that the choice
        // can offer these bits are final.
        snap_d[candidate].poison[index] = poison_i[slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snap_valid_q <= '0;
      advance_q <= 1'b0;
    end else begin
      snap_valid_q <= {look_next_valid_i, look_hold_valid_i};
      advance_q <= advance_i;
    end
  end

  always_ff @(posedge clk_i) begin
    snap_q <= snap_d;
  end

  // CHOICE CYCLE
  // Both snapshots run the whole choice, and the registered advance picks
  // the finished result of the op now in A2 at the end.
  assign req_set = zam_set_of(req_line_addr_i);

  for (genvar candidate = 0; candidate < CANDIDATES; candidate++) begin : g_candidate
    // PREFERENCE CLASSES
    assign free_any[candidate] = ~snap_q[candidate].blocked;
    assign free_invalid[candidate] = free_any[candidate] & snap_q[candidate].invalid;
    assign free_unwatched[candidate] = free_any[candidate] & ~snap_q[candidate].invalid
        & ~snap_q[candidate].watched;

    assign has_invalid[candidate] = |free_invalid[candidate];
    assign has_unwatched[candidate] = |free_unwatched[candidate];
    assign way_found[candidate] = |free_any[candidate];

    // MASKED PLRU WALK
    // Each class is walked on its own and the class flags pick the way
    // afterwards, so the flags and the walk settle side by side.
    assign way_invalid[candidate] = plru_walk(snap_q[candidate].plru, free_invalid[candidate]);
    assign way_unwatched[candidate] = plru_walk(snap_q[candidate].plru, free_unwatched[candidate]);
    assign way_any[candidate] = plru_walk(snap_q[candidate].plru, free_any[candidate]);

    always_comb begin
      if (has_invalid[candidate]) begin
        way[candidate] = way_invalid[candidate];
      end else if (has_unwatched[candidate]) begin
        way[candidate] = way_unwatched[candidate];
      end else begin
        way[candidate] = way_any[candidate];
      end
    end

    // RESULT
    // A request without a snapshot of its own set is held for a cycle
    // instead of reading the ways live. The tracker names every set a cycle
    // ahead, so this is a guard against a wrong set and does not fire in
    // operation. A table entry is needed only when the way holds a line.
    //
    // A picked way is invalid exactly when the class of invalid ways has a
    // candidate, so the valid bit and the grant come from the class flags
    // and not through the walk. The valid bit is used only with a grant.
    assign snapshot_match[candidate] = snap_valid_q[candidate]
        && (snap_q[candidate].set == req_set);
    assign choice[candidate].slot = {snap_q[candidate].set, way[candidate]};
    assign choice[candidate].victim_valid = !has_invalid[candidate];
    assign choice[candidate].victim_line_addr = {
      snap_q[candidate].tag[way[candidate]], snap_q[candidate].set
    };
    assign choice[candidate].victim_poison = snap_q[candidate].poison[way[candidate]];
    assign choice_grant[candidate] = snapshot_match[candidate] && way_found[candidate]
        && (has_invalid[candidate] || table_room_i);
  end

  // GRANT
  // The op in A2 came from A1 when A2 advanced, and was held otherwise.
  assign chosen = advance_q ? choice[NEXT] : choice[HOLD];

  assign slot_o = chosen.slot;
  assign victim_valid_o = chosen.victim_valid;
  assign victim_line_addr_o = chosen.victim_line_addr;
  assign victim_poison_o = chosen.victim_poison;
  assign grant_o = rst_ni & (advance_q ? choice_grant[NEXT] : choice_grant[HOLD]);
  assign commit_o = req_valid_i & grant_o;

endmodule
