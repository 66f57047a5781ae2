// Bank port scheduling between the RMW pipeline, fill writes and line readouts.
module zam_lb_bank_sched
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PASS READ AT THE READ STAGE
    input logic                           pass_rd_valid_i,
    input zam_slot_t                      pass_rd_slot_i,
    input logic      [ZAM_WORD_IDX_W-1:0] pass_rd_word_i,
    input logic                           pass_rd_pair_i,

    // PASS WRITE AT THE WRITE STAGE
    input logic                                           pass_wr_valid_i,
    input zam_slot_t                                      pass_wr_slot_i,
    input logic      [ZAM_WORD_IDX_W-1:0]                 pass_wr_word_i,
    input logic                                           pass_wr_pair_i,
    input logic      [               1:0][ZAM_WORD_W-1:0] pass_wr_data_i,
    input logic      [     ZAM_ECC_W-1:0]                 pass_wr_flip_i,

    // FILL ENGINE PORT
    input  logic           [ZAM_WORDS-1:0]                 fill_valid_i,
    input  zam_slot_t      [ZAM_WORDS-1:0]                 fill_slot_i,
    input  logic           [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] fill_data_i,
    output logic           [ZAM_WORDS-1:0]                 fill_ready_o,
    input  logic           [ZAM_WORDS-1:0]                 read_valid_i,
    input  zam_slot_t      [ZAM_WORDS-1:0]                 read_slot_i,
    input  zam_line_addr_t [ZAM_WORDS-1:0]                 read_line_addr_i,
    output logic           [ZAM_WORDS-1:0]                 read_ready_o,
    output logic           [ZAM_WORDS-1:0]                 data_valid_o,
    output zam_slot_t      [ZAM_WORDS-1:0]                 data_slot_o,
    output logic           [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] data_o,
    output logic           [ZAM_WORDS-1:0]                 data_poison_o,

    // RECALL ENGINE PORT
    output logic           [ZAM_WORDS-1:0]                 recall_fill_ready_o,
    input  logic           [ZAM_WORDS-1:0]                 recall_read_valid_i,
    input  zam_slot_t      [ZAM_WORDS-1:0]                 recall_read_slot_i,
    input  zam_line_addr_t [ZAM_WORDS-1:0]                 recall_read_line_addr_i,
    output logic           [ZAM_WORDS-1:0]                 recall_read_ready_o,
    output logic           [ZAM_WORDS-1:0]                 recall_data_valid_o,
    output zam_slot_t      [ZAM_WORDS-1:0]                 recall_data_slot_o,
    output logic           [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] recall_data_o,
    output logic           [ZAM_WORDS-1:0]                 recall_data_poison_o,

    // DIRECTORY AND WAKES
    input logic [ZAM_SLOTS-1:0] readout_wait_i,
    input logic                 wake_starve_i,

    // FORCED SLOT OF A RECALL
    input logic forced_read_wait_i,
    input logic forced_fill_wait_i,

    // BANK ARRAY
    output logic      [ZAM_WORDS-1:0]                 rd_en_o,
    output zam_slot_t [ZAM_WORDS-1:0]                 rd_slot_o,
    input  logic      [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] rd_data_i,
    input  logic      [ZAM_WORDS-1:0]                 rd_single_i,
    input  logic      [ZAM_WORDS-1:0]                 rd_double_i,
    output logic      [ZAM_WORDS-1:0]                 wr_en_o,
    output zam_slot_t [ZAM_WORDS-1:0]                 wr_slot_o,
    output logic      [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] wr_data_o,
    output logic      [ZAM_WORDS-1:0][ ZAM_ECC_W-1:0] wr_flip_o,

    // ECC ERRORS OF READOUT WORDS, IN THE CYCLE AFTER THE READ
    output logic           [ZAM_WORDS-1:0] readout_single_o,
    output logic           [ZAM_WORDS-1:0] readout_double_o,
    output zam_line_addr_t [ZAM_WORDS-1:0] readout_line_addr_o,

    // ISSUE BUBBLE
    output logic bubble_o
);

  localparam int unsigned WAIT_W = $clog2(ZAM_STARVE_LIMIT + 1);
  localparam int unsigned HOLE_HISTORY = ZAM_STAGE_WRITE + 1;

  // PASS PORT USE
  logic [ZAM_WORDS-1:0] pass_rd;
  logic [ZAM_WORDS-1:0] pass_wr;
  logic [ZAM_WORDS-1:0] pass_wr_high;

  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_pass_use
    assign pass_rd[bank] = pass_rd_valid_i
        && (pass_rd_word_i == ZAM_WORD_IDX_W'(bank)
            || (pass_rd_pair_i && (pass_rd_word_i | 3'd1) == ZAM_WORD_IDX_W'(bank)));
    assign pass_wr_high[bank] = pass_wr_pair_i && (pass_wr_word_i | 3'd1) == ZAM_WORD_IDX_W'(bank);
    assign pass_wr[bank] = pass_wr_valid_i
        && (pass_wr_word_i == ZAM_WORD_IDX_W'(bank) || pass_wr_high[bank]);
  end

  // READ PORT ARBITRATION
  // The pass comes first, then the recall readout, then the fill engine.
  logic [ZAM_WORDS-1:0] recall_rd;
  logic [ZAM_WORDS-1:0] engine_rd;

  assign recall_read_ready_o = {ZAM_WORDS{rst_ni}} & ~pass_rd;
  assign read_ready_o = {ZAM_WORDS{rst_ni}} & ~pass_rd & ~recall_read_valid_i;
  assign recall_rd = recall_read_valid_i & recall_read_ready_o;
  assign engine_rd = read_valid_i & read_ready_o;

  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_read
    assign rd_en_o[bank] = pass_rd[bank] | recall_rd[bank] | engine_rd[bank];
    always_comb begin
      if (pass_rd[bank]) begin
        rd_slot_o[bank] = pass_rd_slot_i;
      end else if (recall_rd[bank]) begin
        rd_slot_o[bank] = recall_read_slot_i[bank];
      end else begin
        rd_slot_o[bank] = read_slot_i[bank];
      end
    end
  end

  // Readouts bring the line address along, because a victim slot already
  // holds the new line's tag when its old data is read.
  zam_line_addr_t [ZAM_WORDS-1:0] rd_line_addr;

  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_read_line
    assign rd_line_addr[bank] = recall_rd[bank] ? recall_read_line_addr_i[bank]
        : read_line_addr_i[bank];
  end

  // WRITE PORT ARBITRATION
  // Fill words for a slot wait until the victim readout of that slot is done.
  logic [ZAM_WORDS-1:0] fill_allowed;

  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_write
    assign fill_allowed[bank] = ~readout_wait_i[fill_slot_i[bank]];
    assign fill_ready_o[bank] = rst_ni & ~pass_wr[bank] & fill_allowed[bank];
    assign wr_en_o[bank] = pass_wr[bank] | (fill_valid_i[bank] & fill_ready_o[bank]);
    assign wr_slot_o[bank] = pass_wr[bank] ? pass_wr_slot_i : fill_slot_i[bank];
    assign wr_flip_o[bank] = (pass_wr[bank] && !pass_wr_high[bank]) ? pass_wr_flip_i : '0;

    always_comb begin
      if (pass_wr[bank]) begin
        wr_data_o[bank] = pass_wr_data_i[pass_wr_high[bank]];
      end else begin
        wr_data_o[bank] = fill_data_i[bank];
      end
    end
  end

  assign recall_fill_ready_o = '0;

  // READOUT RETURN
  logic           [ZAM_WORDS-1:0] engine_rd_q;
  logic           [ZAM_WORDS-1:0] recall_rd_q;
  zam_slot_t      [ZAM_WORDS-1:0] rd_slot_q;
  zam_line_addr_t [ZAM_WORDS-1:0] rd_line_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      engine_rd_q <= '0;
      recall_rd_q <= '0;
      data_valid_o <= '0;
      recall_data_valid_o <= '0;
    end else begin
      engine_rd_q <= engine_rd;
      recall_rd_q <= recall_rd;
      data_valid_o <= engine_rd_q;
      recall_data_valid_o <= recall_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_slot_q <= rd_slot_o;
    rd_line_addr_q <= rd_line_addr;
    for (int bank = 0; bank < ZAM_WORDS; bank++) begin
      if (engine_rd_q[bank]) begin
        data_slot_o[bank] <= rd_slot_q[bank];
        data_o[bank] <= rd_data_i[bank];
        data_poison_o[bank] <= rd_double_i[bank];
      end
      if (recall_rd_q[bank]) begin
        recall_data_slot_o[bank] <= rd_slot_q[bank];
        recall_data_o[bank] <= rd_data_i[bank];
        recall_data_poison_o[bank] <= rd_double_i[bank];
      end
    end
  end

  // READOUT ERRORS
  assign readout_single_o = (engine_rd_q | recall_rd_q) & rd_single_i;
  assign readout_double_o = (engine_rd_q | recall_rd_q) & rd_double_i;
  assign readout_line_addr_o = rd_line_addr_q;

  // STARVATION
  logic [ZAM_WORDS-1:0][WAIT_W-1:0] fill_wait_q;
  logic [ZAM_WORDS-1:0][WAIT_W-1:0] read_wait_q;
  logic [ZAM_WORDS-1:0]             fill_starved;
  logic [ZAM_WORDS-1:0]             read_starved;

  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_wait
    logic fill_blocked;
    logic read_blocked;

    assign fill_blocked = fill_valid_i[bank] & fill_allowed[bank] & pass_wr[bank];
    assign read_blocked = read_valid_i[bank] & ~read_ready_o[bank];

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !fill_blocked) begin
        fill_wait_q[bank] <= '0;
      end else if (!fill_starved[bank]) begin
        fill_wait_q[bank] <= fill_wait_q[bank] + WAIT_W'(1);
      end
      if (!rst_ni || !read_blocked) begin
        read_wait_q[bank] <= '0;
      end else if (!read_starved[bank]) begin
        read_wait_q[bank] <= read_wait_q[bank] + WAIT_W'(1);
      end
    end

    assign fill_starved[bank] = fill_wait_q[bank] == WAIT_W'(ZAM_STARVE_LIMIT);
    assign read_starved[bank] = read_wait_q[bank] == WAIT_W'(ZAM_STARVE_LIMIT);
  end

  // ISSUE BUBBLE
  // A bubble sent in cycle t empties the read stage in t+2 and the write stage
  // in t+7. The history holds back a new request while an earlier bubble is
  // still on its way to the port that needs it. Words of a slot forced by a
  // recall ask at once rather than after the starvation limit.
  logic                    recall_blocked;
  logic                    bubble_q;
  logic [HOLE_HISTORY-1:0] bubble_history_q;
  logic                    read_hole_coming;
  logic                    write_hole_coming;
  logic                    need_read_hole;
  logic                    need_write_hole;

  assign read_hole_coming = bubble_q | bubble_history_q[0];
  assign write_hole_coming = bubble_q | (|bubble_history_q);
  assign recall_blocked = |(recall_read_valid_i & ~recall_read_ready_o);
  assign need_read_hole = recall_blocked | (|read_starved) | forced_read_wait_i;
  assign need_write_hole = (|fill_starved) | wake_starve_i | forced_fill_wait_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bubble_q <= 1'b0;
      bubble_history_q <= '0;
    end else begin
      bubble_q <= (need_read_hole & ~read_hole_coming) | (need_write_hole & ~write_hole_coming);
      bubble_history_q <= {bubble_history_q[HOLE_HISTORY-2:0], bubble_q};
    end
  end

  assign bubble_o = bubble_q;

endmodule
