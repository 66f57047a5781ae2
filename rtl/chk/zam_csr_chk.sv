// Bus, interrupt and counter rules of the register block.
module zam_csr_chk
  import zam_pkg::*;
#(
    parameter int unsigned ERR_SOURCES = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      psel_i,
    input logic                      penable_i,
    input logic                      pwrite_i,
    input logic [ZAM_APB_ADDR_W-1:0] paddr_i,
    input logic [ZAM_APB_DATA_W-1:0] pwdata_i,
    input logic [               3:0] pstrb_i,
    input logic [ZAM_APB_DATA_W-1:0] prdata_o,
    input logic                      pready_o,
    input logic                      pslverr_o,
    input logic                      irq_o,

    input logic        barrier_clear,
    input logic [ 5:0] irq_status_q,
    input logic [ 5:0] irq_enable_q,
    input logic        log_valid_q,
    input logic        log_clear,
    input logic [31:0] overflow_q,
    input logic [31:0] ecc_single_q,
    input logic [31:0] illegal_q,
    input logic [31:0] barrier_err_q,
    input logic [31:0] watch_full_q,

    input logic     [ERR_SOURCES-1:0] err_valid_i,
    input zam_err_t [ERR_SOURCES-1:0] err_i,
    input zam_err_t                   log_q
);

  localparam int unsigned KINDS = 6;
  localparam logic [31:0] GUARD = 32'hffff_ff00;  // far enough from saturation

  // ERRORS OF THE CYCLE PER KIND
  logic [KINDS-1:0][31:0] count;
  logic [31:0] uncorrectable;

  always_comb begin
    count = '0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        if (err_valid_i[source] && int'(err_i[source].kind) == kind) begin
          count[kind] = count[kind] + 32'd1;
        end
      end
    end
    uncorrectable = count[ZAM_ERR_ECC_DOUBLE] + count[ZAM_ERR_POISON];
  end

  // HOST PROTOCOL
  // The select falls with rst_ni at the top, one cycle before this block's
  // reset, so a setup phase can lose its access phase here. The host side is
  // checked on the ports, stable payload included, and only what holds on
  // the gated select is kept.
  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> $past(
      psel_i && !penable_i
  ));

  // SLAVE
  a_ready_out_of_reset :
  assert property (@(posedge clk_i) pready_o == rst_ni);

  a_error_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> $past(
      psel_i && !penable_i
  ));

  a_error_reads_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && pslverr_o |-> prdata_o == '0);

  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q));

  a_clear_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) barrier_clear |=> !barrier_clear);

  // ERROR COUNTERS
  // Saturating counters never fall, and the overflow count falls only when
  // the log is cleared.
  a_ecc_single_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 ecc_single_q >= $past(ecc_single_q));

  a_illegal_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 illegal_q >= $past(illegal_q));

  a_barrier_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 barrier_err_q >= $past(
      barrier_err_q
  ));

  a_watch_full_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 watch_full_q >= $past(watch_full_q));

  a_overflow_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !log_clear |=> overflow_q >= $past(
      overflow_q
  ));

  // Each counter adds every error of its kind reported in the cycle.
  a_ecc_single_adds_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ecc_single_q < GUARD
                   |=> ecc_single_q == $past(
      ecc_single_q
  ) + $past(
      count[ZAM_ERR_ECC_SINGLE]
  ));

  a_illegal_adds_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni) illegal_q < GUARD |=> illegal_q == $past(
      illegal_q
  ) + $past(
      count[ZAM_ERR_ILLEGAL]
  ));

  a_barrier_adds_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   barrier_err_q < GUARD
                   |=> barrier_err_q == $past(
      barrier_err_q
  ) + $past(
      count[ZAM_ERR_BARRIER]
  ));

  a_watch_full_adds_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   watch_full_q < GUARD
                   |=> watch_full_q == $past(
      watch_full_q
  ) + $past(
      count[ZAM_ERR_WATCH_FULL]
  ));

  // An uncorrectable error either fills the empty log or adds to the overflow.
  a_uncorrectable_all_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !log_clear && overflow_q < GUARD
                   |=> overflow_q + 32'(log_valid_q && !$past(
      log_valid_q
  )) == $past(
      overflow_q
  ) + $past(
      uncorrectable
  ));

  a_log_keeps_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   log_valid_q && !log_clear |=> log_valid_q && log_q == $past(
      log_q
  ));

  for (genvar kind = 0; kind < KINDS; kind++) begin : g_kind
    a_irq_for_every_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count[kind] != '0 |=> irq_status_q[kind]);
  end

  a_overflow_needs_log :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow_q != '0 |-> log_valid_q);

endmodule

bind zam_csr zam_csr_chk #(
    .ERR_SOURCES(ERR_SOURCES)
) u_zam_csr_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .paddr_i      (paddr_i),
    .pwdata_i     (pwdata_i),
    .pstrb_i      (pstrb_i),
    .prdata_o     (prdata_o),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o),
    .irq_o        (irq_o),
    .barrier_clear(ctrl_o.barrier_clear),
    .irq_status_q (irq_status_q),
    .irq_enable_q (irq_enable_q),
    .log_valid_q  (log_valid_q),
    .log_clear    (log_clear),
    .overflow_q   (overflow_q),
    .ecc_single_q (ecc_single_q),
    .illegal_q    (illegal_q),
    .barrier_err_q(barrier_err_q),
    .watch_full_q (watch_full_q),
    .err_valid_i  (err_valid_i),
    .err_i        (err_i),
    .log_q        (log_q)
);
