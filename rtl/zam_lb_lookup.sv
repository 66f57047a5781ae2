// Set and tag compare of every directory slot, with the hit and the first hit way.
(* keep_hierarchy *) module zam_lb_lookup
  import zam_pkg::*;
(
    input  zam_tag_t       [ZAM_SLOTS-1:0] tag_i,
    input  logic           [ZAM_SLOTS-1:0] live_i,
    input  zam_line_addr_t                 line_addr_i,
    output logic                           hit_o,
    output logic           [ZAM_WAY_W-1:0] way_o
);

  localparam int unsigned HALF_WAYS = ZAM_WAYS / 2;

  logic     [ ZAM_SETS-1:0]                set_hot;
  zam_tag_t                                tag;
  logic     [ZAM_SLOTS-1:0]                match;
  logic     [ ZAM_WAYS-1:0]                way_hit;
  logic     [          1:0]                half_hit;
  logic     [          1:0][ZAM_WAY_W-2:0] half_way;

  assign tag = zam_tag_of(line_addr_i);

  // SET DECODE
  for (genvar set = 0; set < ZAM_SETS; set++) begin : g_set
    assign set_hot[set] = zam_set_of(line_addr_i) == ZAM_SET_W'(set);
  end

  // COMPARES
  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_slot
    assign match[slot] = live_i[slot] & set_hot[slot/ZAM_WAYS] & (tag_i[slot] == tag);
  end

  // ANY MATCH
  assign hit_o = |match;

  // FIRST WAY
  always_comb begin
    way_hit = '0;
    for (int set = 0; set < ZAM_SETS; set++) begin
      way_hit |= match[set*ZAM_WAYS+:ZAM_WAYS];
    end
  end

  // The upper half of the ways is taken only when the lower one misses.
  for (genvar half = 0; half < 2; half++) begin : g_half
    zam_find_first #(
        .N(HALF_WAYS)
    ) u_half_way (
        .in_i   (way_hit[half*HALF_WAYS+:HALF_WAYS]),
        .index_o(half_way[half]),
        .found_o(half_hit[half])
    );
  end

  assign way_o = half_hit[0] ? {1'b0, half_way[0]} : {half_hit[1], half_way[1]};

endmodule
