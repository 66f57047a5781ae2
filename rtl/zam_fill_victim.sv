// Victim way choice for a missing line.
module zam_fill_victim
  import zam_pkg::*;
(
    input logic rst_ni,

    // REQUEST FROM THE APPEND STAGE
    input  logic           req_valid_i,
    input  zam_line_addr_t req_line_addr_i,
    output logic           grant_o,
    output zam_slot_t      slot_o,
    output logic           victim_valid_o,
    output zam_line_addr_t victim_line_addr_o,
    output logic           commit_o,

    // SLOT STATE
    input logic            [ZAM_SLOTS-1:0]                 slot_busy_i,
    input logic            [ZAM_SLOTS-1:0]                 slot_watched_i,
    input zam_slot_state_e [ZAM_SLOTS-1:0]                 state_i,
    input zam_tag_t        [ZAM_SLOTS-1:0]                 tag_i,
    input logic            [ ZAM_SETS-1:0][ZAM_PLRU_W-1:0] plru_i,
    input logic                                            table_room_i
);
  logic [ ZAM_SET_W-1:0] set;
  logic [ZAM_PLRU_W-1:0] plru;
  logic [  ZAM_WAYS-1:0] way_busy;
  logic [  ZAM_WAYS-1:0] way_invalid;
  logic [  ZAM_WAYS-1:0] way_watched;
  logic [  ZAM_WAYS-1:0] free_invalid;
  logic [  ZAM_WAYS-1:0] free_unwatched;
  logic [  ZAM_WAYS-1:0] free_any;
  logic [  ZAM_WAYS-1:0] candidates;
  logic [ ZAM_WAY_W-1:0] way;
  logic                  way_found;

  // WAYS OF THE SET
  // A way with a fill or a readout is never invalid or valid in the
  // directory, so the states cover the engine's own slots.
  assign set  = zam_set_of(req_line_addr_i);
  assign plru = plru_i[set];

  for (genvar index = 0; index < ZAM_WAYS; index++) begin : g_way
    zam_slot_t       slot;
    zam_slot_state_e state;

    assign slot = {set, ZAM_WAY_W'(index)};
    assign state = state_i[slot];
    assign way_invalid[index] = state == ZAM_SLOT_INVALID;
    assign way_busy[index] = slot_busy_i[slot]
        | ((state != ZAM_SLOT_INVALID) & (state != ZAM_SLOT_VALID));
    assign way_watched[index] = slot_watched_i[slot];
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
  assign victim_line_addr_o = {tag_i[slot_o], set};
  assign grant_o = rst_ni & way_found & (~victim_valid_o | table_room_i);
  assign commit_o = req_valid_i & grant_o;


endmodule
