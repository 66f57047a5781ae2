// Pending-write-back table: line addresses from victim choice or recall to acknowledge.
module zam_fill_table
  import zam_pkg::*;
#(
    parameter int unsigned RESERVE = ZAM_RECALLS  // entries kept for recall write-backs
) (
    input logic clk_i,
    input logic rst_ni,

    // VICTIM CHOICE
    input  logic                              victim_valid_i,
    input  zam_line_addr_t                    victim_line_addr_i,
    input  zam_slot_t                         victim_slot_i,
    input  logic           [   ZAM_BEATS-1:0] victim_poison_i,
    output logic                              room_o,
    output logic           [ZAM_WB_TAG_W-1:0] victim_tag_o,

    // NEW LINES, CHECKED AGAINST THE TABLE
    input  logic           commit_valid_i,
    input  zam_line_addr_t commit_line_addr_i,
    input  zam_slot_t      commit_slot_i,
    output logic           commit_blocked_o,
    input  logic           refill_valid_i,
    input  zam_line_addr_t refill_line_addr_i,
    input  zam_slot_t      refill_slot_i,
    output logic           refill_blocked_o,
    output logic           unblock_valid_o,
    output zam_slot_t      unblock_slot_o,

    // RECALL WRITE-BACK
    input  logic                              recall_valid_i,
    input  zam_line_addr_t                    recall_line_addr_i,
    output logic                              recall_room_o,
    output logic           [ZAM_WB_TAG_W-1:0] recall_tag_o,

    // VICTIM READOUT QUEUE
    output logic                              readout_valid_o,
    input  logic                              readout_ready_i,
    output logic           [ZAM_WB_TAG_W-1:0] readout_tag_o,
    output zam_slot_t                         readout_slot_o,
    output logic           [   ZAM_BEATS-1:0] readout_poison_o,
    output zam_line_addr_t                    readout_addr_o,

    // ACKNOWLEDGE AND LOOKUP
    input  logic                                ack_valid_i,
    input  logic           [  ZAM_WB_TAG_W-1:0] ack_tag_i,
    input  zam_line_addr_t                      lookup_line_addr_i,
    output logic                                lookup_hit_o,
    output logic                                ack_valid_o,
    output logic           [  ZAM_WB_TAG_W-1:0] ack_tag_o,
    output zam_line_addr_t                      ack_line_addr_o,
    output logic           [ZAM_WB_ENTRIES-1:0] entry_valid_o,
    output zam_line_addr_t [ZAM_WB_ENTRIES-1:0] entry_line_addr_o
);

  localparam int unsigned COUNT_W = $clog2(ZAM_WB_ENTRIES + 1);
  localparam int unsigned READOUT_W = ZAM_WB_TAG_W + ZAM_SLOT_W + ZAM_BEATS;

  logic           [ZAM_WB_ENTRIES-1:0] valid_q;
  zam_line_addr_t [ZAM_WB_ENTRIES-1:0] line_addr_q;
  logic           [ZAM_WB_ENTRIES-1:0] block_valid_q;  // a new line waits for this entry
  zam_slot_t      [ZAM_WB_ENTRIES-1:0] block_slot_q;
  logic           [       COUNT_W-1:0] count_q;
  logic           [       COUNT_W-1:0] count_next;
  logic                                room_q;
  logic                                recall_room_q;
  logic                                ack_valid_q;
  logic           [  ZAM_WB_TAG_W-1:0] ack_tag_q;
  zam_line_addr_t                      ack_line_addr_q;

  logic           [ZAM_WB_ENTRIES-1:0] free;
  logic           [ZAM_WB_ENTRIES-1:0] free_reversed;
  logic           [ZAM_WB_ENTRIES-1:0] ack_entry;
  logic           [ZAM_WB_ENTRIES-1:0] acked;
  logic                                ack_block_valid;
  zam_slot_t                           ack_block_slot;
  zam_line_addr_t                      ack_line_addr;
  logic           [ZAM_WB_ENTRIES-1:0] commit_match;
  logic           [ZAM_WB_ENTRIES-1:0] refill_match;
  logic                                commit_hit;
  logic                                refill_hit;
  logic           [               1:0] lookup_match;  // any match in each half
  logic           [  ZAM_WB_TAG_W-1:0] last_free;
  logic           [  ZAM_WB_TAG_W-1:0] commit_index;
  logic           [  ZAM_WB_TAG_W-1:0] refill_index;
  logic                                victim_tag_found;
  logic                                recall_tag_found;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the bound checker looks at the queue's ready.
  logic                                readout_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [     READOUT_W-1:0] readout_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The queue can hold every entry, so its count is not needed.
  logic           [               5:0] readout_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // FREE ENTRIES
  // Victims take the lowest free entry and recalls the highest, so both can
  // allocate in one cycle while more than the reserve is free.
  assign free = ~valid_q;

  for (genvar index = 0; index < ZAM_WB_ENTRIES; index++) begin : g_reverse
    assign free_reversed[index] = free[ZAM_WB_ENTRIES-1-index];
  end

  zam_find_first #(
      .N(ZAM_WB_ENTRIES)
  ) u_victim_free (
      .in_i   (free),
      .index_o(victim_tag_o),
      .found_o(victim_tag_found)
  );

  zam_find_first #(
      .N(ZAM_WB_ENTRIES)
  ) u_recall_free (
      .in_i   (free_reversed),
      .index_o(last_free),
      .found_o(recall_tag_found)
  );

  assign recall_tag_o = ZAM_WB_TAG_W'(ZAM_WB_ENTRIES - 1) - last_free;

  // OCCUPANCY
  always_comb begin
    count_next = count_q;
    count_next = count_next + COUNT_W'(victim_valid_i);
    count_next = count_next + COUNT_W'(recall_valid_i);
    count_next = count_next - COUNT_W'(ack_valid_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
      room_q <= 1'b1;
      recall_room_q <= 1'b1;
    end else begin
      count_q <= count_next;
      room_q <= int'(count_next) + int'(RESERVE) < int'(ZAM_WB_ENTRIES);
      recall_room_q <= int'(count_next) < int'(ZAM_WB_ENTRIES);
    end
  end

  // Room flags come up set out of reset and are gated with it, so the first
  // cycle after reset can allocate.
  assign room_o = rst_ni & room_q & victim_tag_found;
  assign recall_room_o = rst_ni & recall_room_q & recall_tag_found;

  // MATCHES
  // Each compare and its reduction is a kept submodule, so abc maps it alone
  // and keeps the flags shallow. Mapped together with the index encoders and
  // the write enables, the flags came out as long chains on the paths from
  // the ports. An entry acknowledged in this cycle no longer holds a new line
  // back.
  /* verilator lint_off PINCONNECTEMPTY */
  // The commit compare alone supplies the acknowledge decode, and the lookup
  // needs no entry vector.
  zam_fill_match u_commit_match (
      .line_addr_i    (line_addr_q),
      .valid_i        (valid_q),
      .release_valid_i(ack_valid_i),
      .release_tag_i  (ack_tag_i),
      .query_i        (commit_line_addr_i),
      .released_o     (acked),
      .match_o        (commit_match),
      .half_hit_o     (),
      .hit_o          (commit_hit)
  );

  zam_fill_match u_refill_match (
      .line_addr_i    (line_addr_q),
      .valid_i        (valid_q),
      .release_valid_i(ack_valid_i),
      .release_tag_i  (ack_tag_i),
      .query_i        (refill_line_addr_i),
      .released_o     (),
      .match_o        (refill_match),
      .half_hit_o     (),
      .hit_o          (refill_hit)
  );

  zam_fill_match u_lookup_match (
      .line_addr_i    (line_addr_q),
      .valid_i        (valid_q),
      .release_valid_i(1'b0),
      .release_tag_i  ('0),
      .query_i        (lookup_line_addr_i),
      .released_o     (),
      .match_o        (),
      .half_hit_o     (lookup_match),
      .hit_o          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    commit_index = '0;
    refill_index = '0;
    for (int index = 0; index < ZAM_WB_ENTRIES; index++) begin
      if (commit_match[index]) begin
        commit_index = ZAM_WB_TAG_W'(index);
      end
      if (refill_match[index]) begin
        refill_index = ZAM_WB_TAG_W'(index);
      end
    end
  end

  assign commit_blocked_o = commit_hit;
  assign refill_blocked_o = refill_hit;
  assign lookup_hit_o = |lookup_match;

  // ENTRIES
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
      block_valid_q <= '0;
    end else begin
      if (ack_valid_i) begin
        valid_q[ack_tag_i] <= 1'b0;
        block_valid_q[ack_tag_i] <= 1'b0;
      end
      if (victim_valid_i) begin
        valid_q[victim_tag_o] <= 1'b1;
      end
      if (recall_valid_i) begin
        valid_q[recall_tag_o] <= 1'b1;
      end
      if (commit_valid_i && commit_blocked_o) begin
        block_valid_q[commit_index] <= 1'b1;
      end
      if (refill_valid_i && refill_blocked_o) begin
        block_valid_q[refill_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (victim_valid_i) begin
      line_addr_q[victim_tag_o] <= victim_line_addr_i;
    end
    if (recall_valid_i) begin
      line_addr_q[recall_tag_o] <= recall_line_addr_i;
    end
    if (commit_valid_i && commit_blocked_o) begin
      block_slot_q[commit_index] <= commit_slot_i;
    end
    if (refill_valid_i && refill_blocked_o) begin
      block_slot_q[refill_index] <= refill_slot_i;
    end
  end

  // ACKNOWLEDGED ENTRY
  // The entry is read through one-hot selects and AND-OR trees rather than
  // muxes on the tag, so the tag bits drive little beyond the decoders. The
  // line address read takes the decode of the commit compare, which keeps its
  // wide load off the unblock outputs.
  assign ack_entry = ZAM_WB_ENTRIES'(1) << ack_tag_i;

  always_comb begin
    ack_block_valid = 1'b0;
    ack_block_slot = '0;
    ack_line_addr = '0;
    for (int index = 0; index < ZAM_WB_ENTRIES; index++) begin
      ack_block_valid |= ack_entry[index] & block_valid_q[index];
      ack_block_slot |= {ZAM_SLOT_W{ack_entry[index]}} & block_slot_q[index];
      ack_line_addr |= {ZAM_LINE_ADDR_W{acked[index]}} & line_addr_q[index];
    end
  end

  assign unblock_valid_o = ack_valid_i & ack_block_valid;
  assign unblock_slot_o  = ack_block_slot;

  // ACKNOWLEDGE REPORT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
    end else begin
      ack_valid_q <= ack_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ack_valid_i) begin
      ack_tag_q <= ack_tag_i;
      ack_line_addr_q <= ack_line_addr;
    end
  end

  assign ack_valid_o = rst_ni & ack_valid_q;
  assign ack_tag_o = ack_tag_q;
  assign ack_line_addr_o = ack_line_addr_q;
  assign entry_valid_o = valid_q;
  assign entry_line_addr_o = line_addr_q;

  // VICTIM READOUT QUEUE
  // Each entry is queued at most once, so the queue never fills.
  zam_fifo #(
      .WIDTH(READOUT_W),
      .DEPTH(ZAM_WB_ENTRIES)
  ) u_readout_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(victim_valid_i),
      .push_ready_o(readout_push_ready),
      .push_data_i ({victim_tag_o, victim_slot_i, victim_poison_i}),
      .pop_valid_o (readout_valid_o),
      .pop_ready_i (readout_ready_i),
      .pop_data_o  (readout_data),
      .count_o     (readout_count)
  );

  assign {readout_tag_o, readout_slot_o, readout_poison_o} = readout_data;
  assign readout_addr_o = line_addr_q[readout_tag_o];

endmodule
