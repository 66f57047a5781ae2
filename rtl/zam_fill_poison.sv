// Poisoned-fill reports, queued in arrival order for the error log.
module zam_fill_poison
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // HELD LINES
    input logic           [ZAM_FILL_LANES-1:0]                held_valid_i,
    input zam_line_addr_t [ZAM_FILL_LANES-1:0]                held_line_addr_i,
    input logic           [ZAM_FILL_LANES-1:0][ZAM_BEATS-1:0] held_poison_i,

    // ERROR LOG
    output logic     err_valid_o,
    output zam_err_t err_o
);

  // A fill with a poisoned beat is logged once, when its last beat makes the
  // line held. Both lanes can report in one cycle while the log takes one
  // error per cycle, so reports wait in a queue, lane 0 ahead of lane 1.
  // A fill takes two beats on one lane and at most 32 are outstanding, so in
  // any run of cycles at most 16 more last beats arrive than there are
  // cycles, and at most 16 reports are queued at the end of a cycle.
  // The queue is two FIFO banks that are written and read in turn, so two
  // reports can enter in one cycle and still leave in arrival order.
  // Each bank holds one entry more than half of 16. With 15 queued, the bank
  // being read holds 8 and takes the second of two new reports in the same
  // cycle, and zam_fifo refuses a push while full even when it is popped.
  localparam int unsigned DEPTH = ZAM_MSHRS / 2;
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS + 1;
  localparam int unsigned COUNT_W = $clog2(BANK_DEPTH + 1);

  typedef struct packed {
    zam_line_addr_t            line_addr;
    logic [ZAM_WORD_IDX_W-1:0] word;
  } report_t;

  logic           [ZAM_FILL_LANES-1:0]              held_valid_q;
  zam_line_addr_t [ZAM_FILL_LANES-1:0]              held_line_addr_q;
  logic           [ZAM_FILL_LANES-1:0]              arrival;
  report_t        [ZAM_FILL_LANES-1:0]              report;
  report_t                                          first;
  logic                                             queued;
  logic           [         BANKS-1:0]              push;  // in order
  report_t        [         BANKS-1:0]              push_report;
  logic                                             write_bank_q;
  logic                                             read_bank_q;
  logic           [         BANKS-1:0]              bank_push_valid;
  report_t        [         BANKS-1:0]              bank_push_data;
  logic           [         BANKS-1:0]              bank_pop_valid;
  logic           [         BANKS-1:0]              bank_pop_ready;
  report_t        [         BANKS-1:0]              bank_pop_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Room follows from the bound above and is checked by assertion.
  logic           [         BANKS-1:0]              bank_push_ready;
  logic           [         BANKS-1:0][COUNT_W-1:0] bank_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             out_valid;
  report_t                                          out;
  logic                                             err_valid_q;
  zam_err_t                                         err_q;

  // HELD REPORTS
  // The poison bits of a report come one cycle after its valid and address.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
    end else begin
      held_valid_q <= held_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_line_addr_q <= held_line_addr_i;
  end

  // REPORTS
  // The logged word is the first word of the first poisoned beat.
  for (genvar lane = 0; lane < ZAM_FILL_LANES; lane++) begin : g_lane
    assign arrival[lane] = held_valid_q[lane] && (held_poison_i[lane] != '0);
    assign report[lane].line_addr = held_line_addr_q[lane];
    assign report[lane].word = held_poison_i[lane][0] ?
        ZAM_WORD_IDX_W'(0) : ZAM_WORD_IDX_W'(ZAM_WORDS_PER_BEAT);
  end

  // Oldest report leaves
  // With the queue empty the first arrival goes straight to the log, which
  // the bound above relies on.
  assign first = arrival[0] ? report[0] : report[1];
  assign queued = bank_pop_valid[read_bank_q];
  assign out_valid = queued || (arrival != '0);
  assign out = queued ? bank_pop_data[read_bank_q] : first;

  always_comb begin
    if (queued) begin
      push[0] = arrival != '0;
      push[1] = &arrival;
      push_report[0] = first;
    end else begin
      push[0] = &arrival;
      push[1] = 1'b0;
      push_report[0] = report[1];
    end
    push_report[1] = report[1];
  end

  // BANK STEERING
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic first_here;
    assign first_here = write_bank_q == 1'(bank);
    assign bank_push_valid[bank] = first_here ? push[0] : push[1];
    assign bank_push_data[bank] = first_here ? push_report[0] : push_report[1];
    assign bank_pop_ready[bank] = queued && (read_bank_q == 1'(bank));

    zam_fifo #(
        .WIDTH($bits(report_t)),
        .DEPTH(BANK_DEPTH)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(bank_push_valid[bank]),
        .push_ready_o(bank_push_ready[bank]),
        .push_data_i (bank_push_data[bank]),
        .pop_valid_o (bank_pop_valid[bank]),
        .pop_ready_i (bank_pop_ready[bank]),
        .pop_data_o  (bank_pop_data[bank]),
        .count_o     (bank_count[bank])
    );
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_bank_q <= 1'b0;
      read_bank_q  <= 1'b0;
      err_valid_q  <= 1'b0;
    end else begin
      write_bank_q <= write_bank_q ^ (push[0] ^ push[1]);
      read_bank_q  <= read_bank_q ^ queued;
      err_valid_q  <= out_valid;
    end
  end

  // ERROR LOG ENTRY
  always_ff @(posedge clk_i) begin
    err_q <= '{kind: ZAM_ERR_POISON, line_addr: out.line_addr, word: out.word, syndrome: '0};
  end

  assign err_valid_o = rst_ni & err_valid_q;
  assign err_o = err_q;

endmodule
