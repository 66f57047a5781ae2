// Line directory with tags, slot states, beat poison, tree pLRU and victim readout tracking.
module zam_lb_directory
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LOOKUP
    input  zam_line_addr_t lookup_addr_next_i,  // head address of the next cycle
    output logic           lookup_hit_o,
    output zam_slot_t      lookup_slot_o,

    // ALLOCATION AND TOUCH
    input logic           alloc_valid_i,
    input zam_slot_t      alloc_slot_i,
    input zam_line_addr_t alloc_line_addr_i,
    input logic           touch_valid_i,
    input zam_slot_t      touch_slot_i,

    // RESIDENCY
    input logic                                          filling_valid_i,
    input zam_slot_t                                     filling_slot_i,
    input logic      [ZAM_FILL_LANES-1:0]                held_valid_i,
    input zam_slot_t [ZAM_FILL_LANES-1:0]                held_slot_i,
    input logic      [ZAM_FILL_LANES-1:0][ZAM_BEATS-1:0] held_poison_i,
    input logic                                          ready_valid_i,
    input zam_slot_t                                     ready_slot_i,
    input logic                                          readout_done_valid_i,
    input zam_slot_t                                     readout_done_slot_i,
    input logic                                          drain_valid_i,
    input zam_slot_t                                     drain_slot_i,
    input logic                                          release_valid_i,
    input zam_slot_t                                     release_slot_i,
    input logic                                          release_refill_i,

    // DOUBLE-BIT ERROR FOUND BY A PASS
    input logic                      ecc_poison_valid_i,
    input zam_slot_t                 ecc_poison_slot_i,
    input logic      [ZAM_BEATS-1:0] ecc_poison_beats_i,

    // STATE
    output zam_slot_state_e [ZAM_SLOTS-1:0]                 state_o,
    output zam_tag_t        [ZAM_SLOTS-1:0]                 tag_o,
    output logic            [ZAM_SLOTS-1:0][ ZAM_BEATS-1:0] poison_o,
    output logic            [ ZAM_SETS-1:0][ZAM_PLRU_W-1:0] plru_o,
    output logic            [ZAM_SLOTS-1:0]                 readout_wait_o,

    // A LINE LEFT ON ALLOCATION
    output logic      evict_valid_o,
    output zam_slot_t evict_slot_o
);

  zam_slot_state_e [ZAM_SLOTS-1:0]                 state_q;
  zam_slot_state_e [ZAM_SLOTS-1:0]                 state_d;
  zam_tag_t        [ZAM_SLOTS-1:0]                 tag_q;
  logic            [ZAM_SLOTS-1:0][ ZAM_BEATS-1:0] poison_q;
  logic            [ZAM_SLOTS-1:0][ ZAM_BEATS-1:0] poison_d;
  logic            [ZAM_SLOTS-1:0]                 readout_wait_q;
  logic            [ZAM_SLOTS-1:0]                 readout_wait_d;
  logic            [ ZAM_SETS-1:0][ZAM_PLRU_W-1:0] plru_q;
  logic            [ ZAM_SETS-1:0][ZAM_PLRU_W-1:0] plru_d;

  // Node 0 is the root, nodes 1 and 2 split ways 0-3 and 4-7, nodes 3 to 6
  // split the pairs. A set bit sends the victim search to the upper half.
  function automatic logic [ZAM_PLRU_W-1:0] plru_touch(input logic [ZAM_PLRU_W-1:0] tree,
                                                       input logic [ZAM_WAY_W-1:0] way);
    logic [ZAM_PLRU_W-1:0] next;
    next = tree;
    next[0] = ~way[2];
    next[1+way[2]] = ~way[1];
    next[3+way[2:1]] = ~way[0];
    return next;
  endfunction

  // LOOKUP
  zam_line_addr_t                 lookup_line_addr_q;
  logic           [ZAM_SLOTS-1:0] slot_live;
  logic           [ZAM_SLOTS-1:0] slot_used;
  logic           [ZAM_WAY_W-1:0] hit_way;

  // The lookup starts at this copy of the head address of the ingress chain
  // queue, not at the port. It needs no reset, because the first push after
  // reset loads it in the cycle before the head becomes valid. The copy and
  // the head register in ingress are both kept, or Yosys merges them.
  (* keep *)
  always_ff @(posedge clk_i) begin
    lookup_line_addr_q <= lookup_addr_next_i;
  end

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_slot
    assign slot_live[slot] = state_q[slot] inside {ZAM_SLOT_NEED_FILL, ZAM_SLOT_FILLING,
                                                   ZAM_SLOT_VALID, ZAM_SLOT_DRAINING};
    assign slot_used[slot] = state_q[slot] != ZAM_SLOT_INVALID;
  end

  // The compares, the hit and the way pick are kept apart from the slot
  // updates, so that abc maps them for the delay from the address.
  zam_lb_lookup u_lookup (
      .tag_i      (tag_q),
      .live_i     (slot_live),
      .line_addr_i(lookup_line_addr_q),
      .hit_o      (lookup_hit_o),
      .way_o      (hit_way)
  );

  assign lookup_slot_o = {zam_set_of(lookup_line_addr_q), hit_way};

  // EVICTION
  // The occupied bit has its own set and way decodes, apart from the write
  // decoders that alloc_slot_i also drives, to keep this port path short.
  logic [ZAM_SETS-1:0] evict_set;
  logic [ZAM_WAYS-1:0] evict_way;
  logic [ZAM_SETS-1:0] evict_set_used;

  for (genvar way = 0; way < ZAM_WAYS; way++) begin : g_evict_way
    assign evict_way[way] = alloc_slot_i[ZAM_WAY_W-1:0] == ZAM_WAY_W'(way);
  end

  for (genvar set = 0; set < ZAM_SETS; set++) begin : g_evict_set
    assign evict_set[set] = alloc_slot_i[ZAM_SLOT_W-1:ZAM_WAY_W] == ZAM_SET_W'(set);
    assign evict_set_used[set] = evict_set[set] && |(evict_way & slot_used[set*ZAM_WAYS+:ZAM_WAYS]);
  end

  assign evict_valid_o = alloc_valid_i && |evict_set_used;
  assign evict_slot_o  = alloc_slot_i;

  // HELD POISON
  // A held report is registered before its slot is decoded, because the slot
  // comes from the fill tag through the MSHR file late in the cycle. Its
  // poison bits arrive one cycle after it and are written as they arrive,
  // in the cycle after the last beat. The slot is never reported ready
  // before the cycle after that.
  logic      [ZAM_FILL_LANES-1:0] held_valid_q;
  zam_slot_t [ZAM_FILL_LANES-1:0] held_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
    end else begin
      held_valid_q <= held_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_slot_q <= held_slot_i;
  end

  // SLOT STATE
  // At most one residency event reaches a slot in a cycle; the order below
  // only settles overlaps that the engines never produce.
  always_comb begin
    state_d = state_q;
    poison_d = poison_q;
    readout_wait_d = readout_wait_q;

    if (alloc_valid_i) begin
      state_d[alloc_slot_i]  = ZAM_SLOT_NEED_FILL;
      poison_d[alloc_slot_i] = '0;
    end

    // Each slot takes its own occupied bit, which avoids a 128-way read of
    // the states that would share the eviction select.
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      if (alloc_valid_i && alloc_slot_i == ZAM_SLOT_W'(slot)) begin
        readout_wait_d[slot] = slot_used[slot];
      end
    end

    if (readout_done_valid_i) begin
      readout_wait_d[readout_done_slot_i] = 1'b0;
    end

    if (filling_valid_i) begin
      state_d[filling_slot_i] = ZAM_SLOT_FILLING;
    end

    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      if (held_valid_q[lane]) begin
        poison_d[held_slot_q[lane]] = held_poison_i[lane];
      end
    end

    if (ready_valid_i) begin
      state_d[ready_slot_i] = ZAM_SLOT_VALID;
    end

    if (drain_valid_i) begin
      state_d[drain_slot_i] = ZAM_SLOT_DRAINING;
    end

    if (release_valid_i) begin
      state_d[release_slot_i] = release_refill_i ? ZAM_SLOT_NEED_FILL : ZAM_SLOT_INVALID;
      poison_d[release_slot_i] = '0;
      readout_wait_d[release_slot_i] = 1'b0;
    end

    // Each slot ORs in its own beats. A read of the updated bits through a
    // 128-way select would be the deepest register input path, and synthesis,
    // which starts every port at time zero, lets the lookup grow to that depth.
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      if (ecc_poison_valid_i && ecc_poison_slot_i == ZAM_SLOT_W'(slot)) begin
        poison_d[slot] |= ecc_poison_beats_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= {ZAM_SLOTS{ZAM_SLOT_INVALID}};
      poison_q <= '0;
      readout_wait_q <= '0;
    end else begin
      state_q <= state_d;
      poison_q <= poison_d;
      readout_wait_q <= readout_wait_d;
    end
  end

  // TAGS
  // Tags are qualified by the slot state and need no reset.
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      tag_q[alloc_slot_i] <= zam_tag_of(alloc_line_addr_i);
    end
  end

  // PLRU
  // An allocation and an issue can touch one set in the same cycle; the issue
  // is applied last. Each set applies its own touches, for the same reason as
  // the ECC beats.
  always_comb begin
    for (int set = 0; set < ZAM_SETS; set++) begin
      plru_d[set] = plru_q[set];
      if (alloc_valid_i && alloc_slot_i[ZAM_SLOT_W-1:ZAM_WAY_W] == ZAM_SET_W'(set)) begin
        plru_d[set] = plru_touch(plru_d[set], alloc_slot_i[ZAM_WAY_W-1:0]);
      end
      if (touch_valid_i && touch_slot_i[ZAM_SLOT_W-1:ZAM_WAY_W] == ZAM_SET_W'(set)) begin
        plru_d[set] = plru_touch(plru_d[set], touch_slot_i[ZAM_WAY_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      plru_q <= '0;
    end else begin
      plru_q <= plru_d;
    end
  end

  // OUTPUTS
  assign state_o = state_q;
  assign tag_o = tag_q;
  assign poison_o = poison_q;
  assign plru_o = plru_q;
  assign readout_wait_o = readout_wait_q;

endmodule
