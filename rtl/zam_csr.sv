// APB4 register block: control, interrupt, error log, counters and ECC injection.
module zam_csr
  import zam_pkg::*;
#(
    parameter int unsigned PERF_SOURCES = 1,
    parameter int unsigned ERR_SOURCES  = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic [ZAM_APB_ADDR_W-1:0] paddr_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Reserved register bits ignore writes, and protection attributes do not
    // change any access.
    input  logic [ZAM_APB_DATA_W-1:0] pwdata_i,
    input  logic [               3:0] pstrb_i,
    input  logic [               2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ZAM_APB_DATA_W-1:0] prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,
    output logic                      irq_o,

    // UNIT SIDE
    output zam_ctrl_t                    ctrl_o,
    input  zam_perf_t [PERF_SOURCES-1:0] perf_i,
    input  logic      [ ERR_SOURCES-1:0] err_valid_i,
    input  zam_err_t  [ ERR_SOURCES-1:0] err_i,
    input  logic                         inject_done_i,
    input  logic      [   ZAM_ENTRY_W:0] entries_used_i
);

  localparam logic [31:0] ID_VALUE = 32'h5A41_4D01;
  localparam int unsigned PERF_COUNTERS = $bits(zam_perf_t);
  localparam int unsigned IRQ_BITS = 6;
  localparam int unsigned PERF_INC_W = $clog2(PERF_SOURCES + 1);
  localparam int unsigned ERR_INC_W = $clog2(ERR_SOURCES + 1);

  typedef enum logic [4:0] {
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_ERRLOG_INFO,
    REG_ERRLOG_ADDR_LO,
    REG_ERRLOG_ADDR_HI,
    REG_ERRLOG_CLEAR,
    REG_ERRLOG_OVERFLOW,
    REG_CNT_ECC_SINGLE,
    REG_CNT_ILLEGAL,
    REG_CNT_BARRIER_ERR,
    REG_CNT_WATCH_FULL,
    REG_ECC_INJECT,
    REG_BARRIER_CLEAR,
    REG_PERF_CLEAR,
    REG_PERF,
    REG_NONE
  } register_e;

  typedef enum logic [1:0] {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO
  } access_e;

  // BUS STATE
  logic                           setup;
  logic                           write;
  register_e                      decoded;
  access_e                        decoded_access;
  logic      [               3:0] decoded_perf;
  logic                           decoded_error;
  logic      [ZAM_APB_DATA_W-1:0] read_value;
  register_e                      select_q;
  logic                           error_q;
  logic      [ZAM_APB_DATA_W-1:0] rdata_q;

  // REGISTERS
  logic                           merge_enable_q;
  logic      [      IRQ_BITS-1:0] irq_status_q;
  logic      [      IRQ_BITS-1:0] irq_enable_q;
  logic                           log_valid_q;
  zam_err_t                       log_q;
  logic      [              31:0] overflow_q;
  logic      [              31:0] ecc_single_q;
  logic      [              31:0] illegal_q;
  logic      [              31:0] barrier_err_q;
  logic      [              31:0] watch_full_q;
  logic                           inject_arm_q;
  logic                           inject_double_q;
  logic      [               6:0] inject_bit_q;
  logic                           barrier_clear_q;
  logic      [ ZAM_BARRIER_W-1:0] barrier_id_q;
  logic      [              31:0] perf_q          [PERF_COUNTERS];

  // ERROR EVENTS
  logic      [      IRQ_BITS-1:0] irq_set;
  logic      [     ERR_INC_W-1:0] kind_count      [     IRQ_BITS];
  logic      [   ERR_SOURCES-1:0] uncorrectable;
  logic                           log_take;
  zam_err_t                       log_candidate;
  logic                           log_clear;

  // PERFORMANCE EVENTS
  logic      [    PERF_INC_W-1:0] perf_inc        [PERF_COUNTERS];
  zam_perf_t [  PERF_SOURCES-1:0] perf_event_q;
  logic                           perf_clear;

  // BUS
  // Decode happens in the setup phase and is registered, so the access phase
  // answers with zero wait states from flops only.
  assign pready_o = rst_ni;
  assign setup = psel_i & ~penable_i;
  assign write = psel_i & penable_i & pwrite_i & ~error_q;

  always_comb begin
    decoded        = REG_NONE;
    decoded_access = ACCESS_RO;
    decoded_perf   = '0;
    if (paddr_i[1:0] == 2'd0) begin
      case (paddr_i)
        12'h000: decoded = REG_ID;
        12'h004: decoded = REG_CTRL;
        12'h008: decoded = REG_STATUS;
        12'h010: decoded = REG_IRQ_STATUS;
        12'h014: decoded = REG_IRQ_ENABLE;
        12'h020: decoded = REG_ERRLOG_INFO;
        12'h024: decoded = REG_ERRLOG_ADDR_LO;
        12'h028: decoded = REG_ERRLOG_ADDR_HI;
        12'h02c: decoded = REG_ERRLOG_CLEAR;
        12'h030: decoded = REG_ERRLOG_OVERFLOW;
        12'h034: decoded = REG_CNT_ECC_SINGLE;
        12'h038: decoded = REG_CNT_ILLEGAL;
        12'h03c: decoded = REG_CNT_BARRIER_ERR;
        12'h040: decoded = REG_CNT_WATCH_FULL;
        12'h050: decoded = REG_ECC_INJECT;
        12'h060: decoded = REG_BARRIER_CLEAR;
        12'h070: decoded = REG_PERF_CLEAR;
        default: begin
          if (paddr_i >= 12'h080 && paddr_i <= 12'h0a0) begin
            decoded      = REG_PERF;
            decoded_perf = paddr_i[5:2];
          end
        end
      endcase
    end

    case (decoded)
      REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ECC_INJECT: decoded_access = ACCESS_RW;
      REG_ERRLOG_CLEAR, REG_BARRIER_CLEAR, REG_PERF_CLEAR: decoded_access = ACCESS_WO;
      default: decoded_access = ACCESS_RO;
    endcase

    decoded_error = (decoded == REG_NONE)
        || (pwrite_i && decoded_access == ACCESS_RO)
        || (!pwrite_i && decoded_access == ACCESS_WO);
  end

  always_comb begin
    read_value = '0;
    case (decoded)
      REG_ID: read_value = ID_VALUE;
      REG_CTRL: read_value[0] = merge_enable_q;
      REG_STATUS: begin
        read_value[0]    = entries_used_i == '0;
        read_value[14:8] = entries_used_i;
      end
      REG_IRQ_STATUS: read_value[IRQ_BITS-1:0] = irq_status_q;
      REG_IRQ_ENABLE: read_value[IRQ_BITS-1:0] = irq_enable_q;
      REG_ERRLOG_INFO: begin
        read_value[31]    = log_valid_q;
        read_value[2:0]   = log_q.kind;
        read_value[10:8]  = log_q.word;
        read_value[23:16] = log_q.syndrome;
      end
      REG_ERRLOG_ADDR_LO: read_value = log_q.line_addr[31:0];
      REG_ERRLOG_ADDR_HI: read_value[ZAM_LINE_ADDR_W-33:0] = log_q.line_addr[ZAM_LINE_ADDR_W-1:32];
      REG_ERRLOG_OVERFLOW: read_value = overflow_q;
      REG_CNT_ECC_SINGLE: read_value = ecc_single_q;
      REG_CNT_ILLEGAL: read_value = illegal_q;
      REG_CNT_BARRIER_ERR: read_value = barrier_err_q;
      REG_CNT_WATCH_FULL: read_value = watch_full_q;
      REG_ECC_INJECT: begin
        read_value[0]    = inject_arm_q;
        read_value[1]    = inject_double_q;
        read_value[14:8] = inject_bit_q;
      end
      REG_PERF: read_value = perf_q[decoded_perf];
      default: read_value = '0;
    endcase
    if (decoded_error) begin
      read_value = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      select_q <= REG_NONE;
      error_q  <= 1'b0;
      rdata_q  <= '0;
    end else if (setup) begin
      select_q <= decoded;
      error_q  <= decoded_error;
      rdata_q  <= pwrite_i ? '0 : read_value;
    end else if (psel_i && penable_i) begin
      select_q <= REG_NONE;
      error_q  <= 1'b0;
      rdata_q  <= '0;
    end
  end

  assign prdata_o  = rdata_q;
  assign pslverr_o = error_q;

  // CONTROL AND INJECTION
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      merge_enable_q  <= 1'b1;
      irq_enable_q    <= IRQ_BITS'(1);
      inject_arm_q    <= 1'b0;
      inject_double_q <= 1'b0;
      inject_bit_q    <= '0;
      barrier_clear_q <= 1'b0;
      barrier_id_q    <= '0;
    end else begin
      barrier_clear_q <= 1'b0;
      if (inject_done_i) begin
        inject_arm_q <= 1'b0;
      end
      if (write) begin
        case (select_q)
          REG_CTRL: begin
            if (pstrb_i[0]) begin
              merge_enable_q <= pwdata_i[0];
            end
          end
          REG_IRQ_ENABLE: begin
            if (pstrb_i[0]) begin
              irq_enable_q <= pwdata_i[IRQ_BITS-1:0];
            end
          end
          REG_ECC_INJECT: begin
            if (pstrb_i[0]) begin
              inject_arm_q    <= pwdata_i[0];
              inject_double_q <= pwdata_i[1];
            end
            if (pstrb_i[1]) begin
              inject_bit_q <= pwdata_i[14:8];
            end
          end
          REG_BARRIER_CLEAR: begin
            if (pstrb_i[0]) begin
              barrier_id_q <= pwdata_i[ZAM_BARRIER_W-1:0];
            end
            barrier_clear_q <= pstrb_i[3] & pwdata_i[31];
          end
          default: ;
        endcase
      end
    end
  end

  // A clear written with the ID byte strobed low uses the last ID written.
  always_comb begin
    ctrl_o                  = '0;
    ctrl_o.merge_enable     = merge_enable_q;
    ctrl_o.inject_valid     = inject_arm_q;
    ctrl_o.inject_double    = inject_double_q;
    ctrl_o.inject_bit       = inject_bit_q;
    ctrl_o.barrier_clear    = barrier_clear_q;
    ctrl_o.barrier_clear_id = barrier_id_q;
  end

  // ERROR EVENTS
  // The lowest source with an uncorrectable error is logged when the log is
  // empty, and every other uncorrectable error counts as an overflow.
  assign log_clear = write && (select_q == REG_ERRLOG_CLEAR) && pstrb_i[0] && pwdata_i[0];

  // Each kind is counted as a sum of match bits, which maps to an adder
  // tree. Indexing the count by the reported kind chained one adder per source.
  logic [IRQ_BITS-1:0][ERR_SOURCES-1:0] kind_hit;

  always_comb begin
    for (int kind = 0; kind < IRQ_BITS; kind++) begin
      for (int source = 0; source < ERR_SOURCES; source++) begin
        kind_hit[kind][source] = err_valid_i[source] && int'(err_i[source].kind) == kind;
      end
    end
    for (int kind = 0; kind < IRQ_BITS; kind++) begin
      kind_count[kind] = '0;
      for (int source = 0; source < ERR_SOURCES; source++) begin
        kind_count[kind] = kind_count[kind] + ERR_INC_W'(kind_hit[kind][source]);
      end
      irq_set[kind] = |kind_hit[kind];
    end
    for (int source = 0; source < ERR_SOURCES; source++) begin
      uncorrectable[source] = err_valid_i[source]
          && (err_i[source].kind == ZAM_ERR_ECC_DOUBLE || err_i[source].kind == ZAM_ERR_POISON);
    end
  end

  always_comb begin
    log_candidate = err_i[0];
    for (int source = ERR_SOURCES - 1; source >= 0; source--) begin
      if (uncorrectable[source]) begin
        log_candidate = err_i[source];
      end
    end
  end

  assign log_take = (|uncorrectable) && (log_clear || !log_valid_q);

  function automatic logic [31:0] saturate(input logic [31:0] count, input logic [31:0] inc);
    logic [32:0] sum;
    sum = {1'b0, count} + {1'b0, inc};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // OVERFLOW SUMS
  // The sums with and without a log clear are formed side by side, and the
  // clear selects one last. This keeps the APB decode out of the saturating add.
  logic [ERR_INC_W-1:0] uncorrectable_count;
  logic [ERR_INC_W-1:0] cleared_inc;
  logic [ERR_INC_W-1:0] held_inc;
  logic [31:0] overflow_cleared;
  logic [31:0] overflow_held;

  assign uncorrectable_count = kind_count[ZAM_ERR_ECC_DOUBLE] + kind_count[ZAM_ERR_POISON];
  assign cleared_inc = uncorrectable_count - ERR_INC_W'(|uncorrectable);
  assign held_inc = uncorrectable_count - ERR_INC_W'((|uncorrectable) && !log_valid_q);
  assign overflow_cleared = 32'(cleared_inc);
  assign overflow_held = saturate(overflow_q, 32'(held_inc));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_status_q  <= '0;
      log_valid_q   <= 1'b0;
      overflow_q    <= '0;
      ecc_single_q  <= '0;
      illegal_q     <= '0;
      barrier_err_q <= '0;
      watch_full_q  <= '0;
    end else begin
      if (write && select_q == REG_IRQ_STATUS && pstrb_i[0]) begin
        irq_status_q <= (irq_status_q & ~pwdata_i[IRQ_BITS-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end

      if (log_take) begin
        log_valid_q <= 1'b1;
      end else if (log_clear) begin
        log_valid_q <= 1'b0;
      end

      overflow_q    <= log_clear ? overflow_cleared : overflow_held;
      ecc_single_q  <= saturate(ecc_single_q, 32'(kind_count[ZAM_ERR_ECC_SINGLE]));
      illegal_q     <= saturate(illegal_q, 32'(kind_count[ZAM_ERR_ILLEGAL]));
      barrier_err_q <= saturate(barrier_err_q, 32'(kind_count[ZAM_ERR_BARRIER]));
      watch_full_q  <= saturate(watch_full_q, 32'(kind_count[ZAM_ERR_WATCH_FULL]));
    end
  end

  // The cleared log reads as zero, and the fields are reset for that reason.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      log_q <= '0;
    end else if (log_take) begin
      log_q <= log_candidate;
    end else if (log_clear) begin
      log_q <= '0;
    end
  end

  // INTERRUPT
  assign irq_o = |(irq_status_q & irq_enable_q);

  // PERFORMANCE COUNTERS
  // Counter k counts field k of zam_perf_t from the top, OPS first, summed
  // over every source.
  assign perf_clear = write && (select_q == REG_PERF_CLEAR) && pstrb_i[0] && pwdata_i[0];

  // The events are registered first, because some of them end deep cones in
  // the tracker and the fill engine. A counter moves one cycle after its event.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      perf_event_q <= '0;
    end else begin
      perf_event_q <= perf_i;
    end
  end

  always_comb begin
    for (int counter = 0; counter < PERF_COUNTERS; counter++) begin
      perf_inc[counter] = '0;
      for (int source = 0; source < PERF_SOURCES; source++) begin
        perf_inc[counter] = perf_inc[counter]
            + PERF_INC_W'(perf_event_q[source][PERF_COUNTERS-1-counter]);
      end
    end
  end

  for (genvar counter = 0; counter < PERF_COUNTERS; counter++) begin : g_perf
    always_ff @(posedge clk_i) begin
      if (!rst_ni || perf_clear) begin
        perf_q[counter] <= '0;
      end else begin
        perf_q[counter] <= perf_q[counter] + 32'(perf_inc[counter]);
      end
    end
  end

endmodule
