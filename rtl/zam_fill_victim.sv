// Victim way choice for a missing line, from a snapshot of its set taken one cycle ahead.
module zam_fill_victim
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SET OF THE NEXT REQUEST
    input logic                 look_valid_i,
    input logic [ZAM_SET_W-1:0] look_set_i,

    // REQUEST FROM THE APPEND STAGE
    input  logic           req_valid_i,
    input  zam_line_addr_t req_line_addr_i,
    output logic           grant_o,
    output zam_slot_t      slot_o,
    output logic           victim_valid_o,
    output zam_line_addr_t victim_line_addr_o,
    output logic           commit_o,

    // SLOT STATE
    input logic            [  ZAM_SLOTS-1:0]                 slot_busy_i,
    input logic            [  ZAM_SLOTS-1:0]                 slot_watched_i,
    input zam_slot_state_e [  ZAM_SLOTS-1:0]                 state_i,
    input zam_tag_t        [  ZAM_SLOTS-1:0]                 tag_i,
    input logic            [   ZAM_SETS-1:0][ZAM_PLRU_W-1:0] plru_i,
    input logic                                              table_room_i,
    input logic            [ZAM_RECALLS-1:0]                 recall_valid_i,
    input zam_line_addr_t  [ZAM_RECALLS-1:0]                 recall_line_addr_i
);

  // SNAPSHOT OF THE NEXT SET
  logic                             snap_valid_q;
  logic           [  ZAM_SET_W-1:0] snap_set_q;
  logic           [   ZAM_WAYS-1:0] snap_invalid_q;
  logic           [   ZAM_WAYS-1:0] snap_watched_q;
  zam_tag_t       [   ZAM_WAYS-1:0] snap_tag_q;
  logic           [ ZAM_PLRU_W-1:0] snap_plru_q;

  // LAST GRANT
  logic                             commit_q;
  zam_slot_t                        commit_slot_q;

  // RECALLS ACCEPTED BEFORE THIS CYCLE
  logic           [ZAM_RECALLS-1:0] recall_valid_q;
  zam_line_addr_t [ZAM_RECALLS-1:0] recall_line_addr_q;

  // WAYS OF THE REQUESTED SET
  logic           [  ZAM_SET_W-1:0] set;
  logic                             use_snapshot;
  logic           [   ZAM_WAYS-1:0] live_invalid;
  logic           [   ZAM_WAYS-1:0] live_state_busy;
  logic           [   ZAM_WAYS-1:0] live_watched;
  zam_tag_t       [   ZAM_WAYS-1:0] live_tag;
  logic           [   ZAM_WAYS-1:0] way_invalid;
  logic           [   ZAM_WAYS-1:0] way_busy;
  logic           [   ZAM_WAYS-1:0] way_watched;
  zam_tag_t       [   ZAM_WAYS-1:0] way_tag;
  logic           [ ZAM_PLRU_W-1:0] plru;
  logic           [   ZAM_WAYS-1:0] way_granted;
  logic           [   ZAM_WAYS-1:0] way_recalled;
  logic           [   ZAM_WAYS-1:0] free_invalid;
  logic           [   ZAM_WAYS-1:0] free_unwatched;
  logic           [   ZAM_WAYS-1:0] free_any;
  logic           [   ZAM_WAYS-1:0] candidates;
  logic           [  ZAM_WAY_W-1:0] way;
  logic                             way_found;

  // SNAPSHOT
  // The state, tags and pLRU bits of the set named by the tracker are
  // registered here. Changes made in the snapshot cycle are caught by the
  // masks below, so the snapshot never offers a way that has just been taken.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snap_valid_q <= 1'b0;
      commit_q <= 1'b0;
      recall_valid_q <= '0;
    end else begin
      snap_valid_q <= look_valid_i;
      commit_q <= commit_o;
      recall_valid_q <= recall_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    snap_set_q <= look_set_i;
    snap_plru_q <= plru_i[look_set_i];
    commit_slot_q <= slot_o;
    recall_line_addr_q <= recall_line_addr_i;
    for (int index = 0; index < ZAM_WAYS; index++) begin
      zam_slot_t       slot;
      zam_slot_state_e state;

      slot  = {look_set_i, ZAM_WAY_W'(index)};
      state = state_i[slot];
      snap_invalid_q[index] <= state == ZAM_SLOT_INVALID;
      snap_watched_q[index] <= slot_watched_i[slot];
      snap_tag_q[index] <= tag_i[slot];
    end
  end

  // LIVE WAYS
  // Without a snapshot for this set the ways are read in the request cycle.
  // The busy states are always read live, so a way that becomes valid in the
  // snapshot cycle is offered at once.
  assign set = zam_set_of(req_line_addr_i);
  assign use_snapshot = snap_valid_q && (snap_set_q == set);

  for (genvar index = 0; index < ZAM_WAYS; index++) begin : g_live
    zam_slot_t       slot;
    zam_slot_state_e state;

    assign slot = {set, ZAM_WAY_W'(index)};
    assign state = state_i[slot];
    assign live_invalid[index] = state == ZAM_SLOT_INVALID;
    assign live_state_busy[index] = (state != ZAM_SLOT_INVALID) && (state != ZAM_SLOT_VALID);
    assign live_watched[index] = slot_watched_i[slot];
    assign live_tag[index] = tag_i[slot];
  end

  assign way_invalid = use_snapshot ? snap_invalid_q : live_invalid;
  assign way_watched = use_snapshot ? snap_watched_q : live_watched;
  assign way_tag = use_snapshot ? snap_tag_q : live_tag;
  assign plru = use_snapshot ? snap_plru_q : plru_i[set];

  // MASKS FOR CHANGES AFTER THE SNAPSHOT
  // A grant in the previous cycle is not yet in the snapshot state. The
  // tracker's busy bits are read live, which covers a chain appended in the
  // snapshot cycle. A way whose line has an accepted recall is left to the
  // recall, which must drain it itself so its watchers see reason RECALL.
  // Recalls are taken one cycle late to keep the request port out of the
  // grant path. A recall accepted in the cycle that evicts its line finds
  // the line being written back, and an entry freed in the previous cycle
  // still masks its way for one more cycle.
  for (genvar index = 0; index < ZAM_WAYS; index++) begin : g_mask
    logic [ZAM_RECALLS-1:0] recall_match;

    assign way_granted[index] = use_snapshot && commit_q
        && (commit_slot_q == {set, ZAM_WAY_W'(index)});

    for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_recall
      assign recall_match[entry] = recall_valid_q[entry]
          && (recall_line_addr_q[entry] == {way_tag[index], set});
    end

    assign way_recalled[index] = !way_invalid[index] && (|recall_match);
    assign way_busy[index] = slot_busy_i[{set, ZAM_WAY_W'(index)}] || live_state_busy[index]
        || way_granted[index] || way_recalled[index];
  end

  // PREFERENCE CLASSES
  assign free_any = ~way_busy;
  assign free_invalid = free_any & way_invalid;
  assign free_unwatched = free_any & ~way_invalid & ~way_watched;

  always_comb begin
    if (|free_invalid) begin
      candidates = free_invalid;
    end else if (|free_unwatched) begin
      candidates = free_unwatched;
    end else begin
      candidates = free_any;
    end
  end

  // MASKED PLRU WALK
  // Node 0 is the root, nodes 1 and 2 split the lower and upper four ways,
  // nodes 3 to 6 the pairs. A set bit points the victim at the upper half.
  // The walk follows the bits and turns away from a half without candidates.
  // With no candidate at all there is no grant, so that case is left open.
  always_comb begin
    logic [3:0] quad;
    logic [1:0] pair;
    logic       upper;

    upper  = plru[0] ? (|candidates[7:4]) : ~|candidates[3:0];
    way[2] = upper;
    quad   = upper ? candidates[7:4] : candidates[3:0];

    upper  = plru[1+way[2]] ? (|quad[3:2]) : ~|quad[1:0];
    way[1] = upper;
    pair   = upper ? quad[3:2] : quad[1:0];

    upper  = plru[3+{way[2], way[1]}] ? pair[1] : ~pair[0];
    way[0] = upper;
  end

  assign way_found = |candidates;

  // GRANT
  // A table entry is needed only when the chosen way holds a line.
  assign slot_o = {set, way};
  assign victim_valid_o = ~way_invalid[way];
  assign victim_line_addr_o = {way_tag[way], set};
  assign grant_o = rst_ni & way_found & (~victim_valid_o | table_room_i);
  assign commit_o = req_valid_i & grant_o;

endmodule
