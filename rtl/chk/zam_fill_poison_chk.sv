// Room and order of the poisoned-fill report queue.
module zam_fill_poison_chk
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic           [ZAM_FILL_LANES-1:0]                held_valid_i,
    input zam_line_addr_t [ZAM_FILL_LANES-1:0]                held_line_addr_i,
    input logic           [ZAM_FILL_LANES-1:0][ZAM_BEATS-1:0] held_poison_i,
    input logic                                               err_valid_o,
    input zam_err_t                                           err_o,

    input logic [1:0] bank_push_valid,
    input logic [1:0] bank_push_ready
);

  typedef struct packed {
    zam_line_addr_t            line_addr;
    logic [ZAM_WORD_IDX_W-1:0] word;
  } report_t;

  // QUEUE ROOM
  // The held-report backlog bound of the fill engine checker sizes the queue.
  a_poison_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bank_push_valid & ~bank_push_ready) == '0);

  // ONE REPORT PER POISONED FILL, IN ARRIVAL ORDER
  // Lane 0 comes ahead of lane 1 within a cycle. The poison bits of a held
  // report arrive one cycle after its valid and address.
  logic [ZAM_FILL_LANES-1:0] held_valid_q;
  zam_line_addr_t [ZAM_FILL_LANES-1:0] held_line_addr_q;
  logic [ZAM_FILL_LANES-1:0] arrival;
  report_t expected[$];
  report_t arrived;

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

  for (genvar lane = 0; lane < ZAM_FILL_LANES; lane++) begin : g_lane
    assign arrival[lane] = held_valid_q[lane] && (held_poison_i[lane] != '0);
  end

  /* verilator lint_off BLKSEQ */
  // The queue is simulation bookkeeping that is read and updated in order within one edge.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      expected.delete();
    end else begin
      if (err_valid_o) begin
        a_report_expected :
        assert (expected.size() != 0 && err_o.kind == ZAM_ERR_POISON && err_o.syndrome == '0
            && err_o.line_addr == expected[0].line_addr && err_o.word == expected[0].word)
        else
          $error(
              "poison report for line %h word %0d, expected %s",
              err_o.line_addr,
              err_o.word,
              expected.size() != 0 ? $sformatf(
                  "line %h word %0d", expected[0].line_addr, expected[0].word
              ) : "none"
          );
        if (expected.size() != 0) begin
          void'(expected.pop_front());
        end
      end
      for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
        if (arrival[lane]) begin
          arrived.line_addr = held_line_addr_q[lane];
          arrived.word = held_poison_i[lane][0] ? '0 : ZAM_WORD_IDX_W'(ZAM_WORDS_PER_BEAT);
          expected.push_back(arrived);
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  a_report_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrival != '0 |=> err_valid_o);

endmodule

bind zam_fill_poison zam_fill_poison_chk u_zam_fill_poison_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .held_valid_i    (held_valid_i),
    .held_line_addr_i(held_line_addr_i),
    .held_poison_i   (held_poison_i),
    .err_valid_o     (err_valid_o),
    .err_o           (err_o),
    .bank_push_valid (bank_push_valid),
    .bank_push_ready (bank_push_ready)
);
