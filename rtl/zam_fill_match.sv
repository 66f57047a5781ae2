// Line compare of every pending-write-back entry against one address.
(* keep_hierarchy *) module zam_fill_match
  import zam_pkg::*;
(
    input  zam_line_addr_t [ZAM_WB_ENTRIES-1:0] line_addr_i,
    input  logic           [ZAM_WB_ENTRIES-1:0] valid_i,
    input  logic                                release_valid_i,
    input  logic           [  ZAM_WB_TAG_W-1:0] release_tag_i,  // entry that leaves this cycle
    input  zam_line_addr_t                      query_i,
    output logic           [ZAM_WB_ENTRIES-1:0] released_o,
    output logic           [ZAM_WB_ENTRIES-1:0] match_o,
    output logic           [               1:0] half_hit_o,  // any match in each half
    output logic                                hit_o
);

  localparam int unsigned HALF = ZAM_WB_ENTRIES / 2;

  // RELEASED ENTRY
  assign released_o = release_valid_i ? ZAM_WB_ENTRIES'(1) << release_tag_i : '0;

  // COMPARES
  for (genvar index = 0; index < ZAM_WB_ENTRIES; index++) begin : g_entry
    assign match_o[index] = valid_i[index] & ~released_o[index] &
                            (line_addr_i[index] == query_i);
  end

  // ANY MATCH
  assign half_hit_o[0] = |match_o[HALF-1:0];
  assign half_hit_o[1] = |match_o[ZAM_WB_ENTRIES-1:HALF];
  assign hit_o = |half_hit_o;

endmodule
