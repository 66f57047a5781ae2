// Two write-back lanes, each sending a line as beat 0 then beat 1 back to back.
module zam_fill_wb_lanes
  import zam_pkg::*;
#(
    parameter int unsigned ENTRIES = 9,  // staging entries, the last one holds recall lines
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // STAGING
    input  logic           [       ENTRIES-1:0]                                   send_i,
    input  logic           [       ENTRIES-1:0][ZAM_WB_TAG_W-1:0]                 entry_tag_i,
    input  logic           [       ENTRIES-1:0][   ZAM_WORDS-1:0][ZAM_WORD_W-1:0] entry_data_i,
    input  logic           [       ENTRIES-1:0][   ZAM_BEATS-1:0]                 entry_poison_i,
    input  zam_line_addr_t [ZAM_WB_ENTRIES-1:0]                                   table_line_addr_i,
    output logic                                                                  take_valid_o,
    output logic           [       INDEX_W-1:0]                                   take_index_o,
    output logic           [  ZAM_WB_LANES-1:0]                                   release_valid_o,
    output logic           [  ZAM_WB_LANES-1:0][     INDEX_W-1:0]                 release_index_o,

    // WRITE LANES
    output logic           [ZAM_WB_LANES-1:0]                   lwr_valid_o,
    input  logic           [ZAM_WB_LANES-1:0]                   lwr_ready_i,
    output zam_line_addr_t [ZAM_WB_LANES-1:0]                   lwr_line_addr_o,
    output logic           [ZAM_WB_LANES-1:0][ZAM_WB_TAG_W-1:0] lwr_tag_o,
    output logic           [ZAM_WB_LANES-1:0]                   lwr_beat_o,
    output logic           [ZAM_WB_LANES-1:0][  ZAM_BEAT_W-1:0] lwr_data_o,
    output logic           [ZAM_WB_LANES-1:0]                   lwr_poison_o
);

  localparam int unsigned RECALL = ENTRIES - 1;
  localparam int unsigned VICTIMS = ENTRIES - 1;
  localparam int unsigned VICTIM_W = (VICTIMS > 1) ? $clog2(VICTIMS) : 1;

  typedef logic [ZAM_WORDS_PER_BEAT-1:0][ZAM_WORD_W-1:0] beat_words_t;

  logic           [ZAM_WB_LANES-1:0]                   valid_q;
  logic           [ZAM_WB_LANES-1:0]                   beat_q;
  logic           [ZAM_WB_LANES-1:0][     INDEX_W-1:0] index_q;
  zam_line_addr_t [ZAM_WB_LANES-1:0]                   line_addr_q;
  logic           [ZAM_WB_LANES-1:0][ZAM_WB_TAG_W-1:0] tag_q;
  logic           [ZAM_WB_LANES-1:0][  ZAM_BEAT_W-1:0] data_q;
  logic           [ZAM_WB_LANES-1:0]                   poison_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The index output of the arbiter is used instead.

  logic           [     VICTIMS-1:0]                   victim_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [    VICTIM_W-1:0]                   victim_index;
  logic                                                pick_found;
  logic           [     INDEX_W-1:0]                   pick;
  logic           [ZAM_WB_LANES-1:0]                   load_ok;
  logic                                                take_lane;
  logic           [ZAM_WB_LANES-1:0]                   first_sent;
  logic           [ZAM_WB_LANES-1:0]                   second_sent;
  logic           [ZAM_WB_TAG_W-1:0]                   pick_tag;
  beat_words_t                                         pick_first;

  // LINE CHOICE
  // A recall line goes first. Victim lines take turns.
  zam_rr_arb #(
      .N(VICTIMS)
  ) u_victim_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (send_i[VICTIMS-1:0]),
      .advance_i    (take_valid_o & ~send_i[RECALL]),
      .grant_o      (victim_grant),
      .grant_index_o(victim_index)
  );

  assign pick_found = |send_i;
  assign pick = send_i[RECALL] ? INDEX_W'(RECALL) : INDEX_W'(victim_index);
  assign pick_tag = entry_tag_i[pick];
  assign pick_first = entry_data_i[pick][ZAM_WORDS_PER_BEAT-1:0];

  // LANE CHOICE
  // One line starts per cycle, which covers both lanes at one beat per cycle.
  for (genvar lane = 0; lane < ZAM_WB_LANES; lane++) begin : g_lane_state
    assign load_ok[lane] = ~valid_q[lane] | (beat_q[lane] & lwr_ready_i[lane]);
    assign first_sent[lane] = valid_q[lane] & ~beat_q[lane] & lwr_ready_i[lane];
    assign second_sent[lane] = valid_q[lane] & beat_q[lane] & lwr_ready_i[lane];
  end

  assign take_lane = ~load_ok[0];
  assign take_valid_o = rst_ni & pick_found & (|load_ok);
  assign take_index_o = pick;

  // LANES
  // The second beat is copied when the first is taken, which frees the
  // staging entry.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int lane = 0; lane < ZAM_WB_LANES; lane++) begin
        if (take_valid_o && (int'(take_lane) == lane)) begin
          valid_q[lane] <= 1'b1;
        end else if (second_sent[lane]) begin
          valid_q[lane] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < ZAM_WB_LANES; lane++) begin
      if (take_valid_o && (int'(take_lane) == lane)) begin
        beat_q[lane] <= 1'b0;
        index_q[lane] <= pick;
        tag_q[lane] <= pick_tag;
        line_addr_q[lane] <= table_line_addr_i[pick_tag];
        data_q[lane] <= pick_first;
        poison_q[lane] <= entry_poison_i[pick][0];
      end else if (first_sent[lane]) begin
        beat_q[lane]   <= 1'b1;
        data_q[lane]   <= entry_data_i[index_q[lane]][ZAM_WORDS-1:ZAM_WORDS_PER_BEAT];
        poison_q[lane] <= entry_poison_i[index_q[lane]][1];
      end
    end
  end

  for (genvar lane = 0; lane < ZAM_WB_LANES; lane++) begin : g_lane
    assign lwr_valid_o[lane] = rst_ni & valid_q[lane];
    assign lwr_line_addr_o[lane] = line_addr_q[lane];
    assign lwr_tag_o[lane] = tag_q[lane];
    assign lwr_beat_o[lane] = beat_q[lane];
    assign lwr_data_o[lane] = data_q[lane];
    assign lwr_poison_o[lane] = poison_q[lane];
    assign release_valid_o[lane] = rst_ni & first_sent[lane];
    assign release_index_o[lane] = index_q[lane];
  end

endmodule
