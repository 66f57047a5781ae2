// Reset of the synthesized netlist from an all-X start, with every control output checked.
module zam_gate_x_tb;
  import zam_pkg::*;

  localparam int unsigned CONTROLS = 14;
  localparam int unsigned OPEN_CYCLES = 32;  // idle cycles checked after the ports open

  // Phases of the check, by the cycle after the rising edge of rst_ni
  localparam int unsigned IN_RESET = 0;
  localparam int unsigned FIRST_CYCLE = 1;
  localparam int unsigned OPEN = 2;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // INPUTS, KNOWN FROM TIME ZERO
  logic                       rst_ni = 1'b0;
  logic                       req_valid_i = 1'b0;
  logic [      ZAM_TXN_W-1:0] req_txn_id_i = '0;
  logic [      ZAM_SRC_W-1:0] req_src_id_i = '0;
  logic [                3:0] req_opcode_i = '0;
  logic [                3:0] req_func_i = '0;
  logic [                2:0] req_size_i = '0;
  logic [                1:0] req_fp_fmt_i = '0;
  logic [     ZAM_ADDR_W-1:0] req_addr_i = '0;
  logic [ ZAM_REQ_DATA_W-1:0] req_data_i = '0;
  logic                       rsp_ready_i = 1'b0;
  logic                       lrq_ready_i = 1'b0;
  logic                       lrd0_valid_i = 1'b0;
  logic [     ZAM_MSHR_W-1:0] lrd0_tag_i = '0;
  logic                       lrd0_beat_i = 1'b0;
  logic [     ZAM_BEAT_W-1:0] lrd0_data_i = '0;
  logic                       lrd0_poison_i = 1'b0;
  logic                       lrd1_valid_i = 1'b0;
  logic [     ZAM_MSHR_W-1:0] lrd1_tag_i = '0;
  logic                       lrd1_beat_i = 1'b0;
  logic [     ZAM_BEAT_W-1:0] lrd1_data_i = '0;
  logic                       lrd1_poison_i = 1'b0;
  logic                       lwr0_ready_i = 1'b0;
  logic                       lwr1_ready_i = 1'b0;
  logic                       lwa_valid_i = 1'b0;
  logic [   ZAM_WB_TAG_W-1:0] lwa_tag_i = '0;
  logic                       rcq_valid_i = 1'b0;
  logic [ZAM_LINE_ADDR_W-1:0] rcq_addr_i = '0;
  logic                       rcs_ready_i = 1'b0;
  logic                       evt_ready_i = 1'b0;
  logic                       psel_i = 1'b0;
  logic                       penable_i = 1'b0;
  logic                       pwrite_i = 1'b0;
  logic [ ZAM_APB_ADDR_W-1:0] paddr_i = '0;
  logic [ ZAM_APB_DATA_W-1:0] pwdata_i = '0;
  logic [                3:0] pstrb_i = '0;
  logic [                2:0] pprot_i = '0;

  `include "zam_gate_dut.svh"

  // CONTROL OUTPUTS
  logic [CONTROLS-1:0] control;
  logic [CONTROLS-1:0] is_ready;
  logic [CONTROLS-1:0] closed_low;  // low in reset and in the first cycle after it

  assign control = {
    req_ready_o,
    rcq_ready_o,
    lrd0_ready_o,
    lrd1_ready_o,
    lwa_ready_o,
    pready_o,
    rsp_valid_o,
    lrq_valid_o,
    lwr0_valid_o,
    lwr1_valid_o,
    rcs_valid_o,
    evt_valid_o,
    irq_o,
    pslverr_o
  };
  assign is_ready = {6'b111111, 8'b0};
  assign closed_low = {13'h1fff, 1'b0};

  function automatic string control_name(int unsigned index);
    case (index)
      13: return "req_ready_o";
      12: return "rcq_ready_o";
      11: return "lrd0_ready_o";
      10: return "lrd1_ready_o";
      9: return "lwa_ready_o";
      8: return "pready_o";
      7: return "rsp_valid_o";
      6: return "lrq_valid_o";
      5: return "lwr0_valid_o";
      4: return "lwr1_valid_o";
      3: return "rcs_valid_o";
      2: return "evt_valid_o";
      1: return "irq_o";
      default: return "pslverr_o";
    endcase
  endfunction

  // CHECK
  // The inputs stay idle, so from the second cycle on the ready outputs are
  // high and the others low. Until then pslverr_o comes from a register that
  // may not have seen its reset yet, so it is not checked.
  int unsigned failures = 0;

  task automatic check(input int unsigned phase, input int unsigned cycle);
    logic  [CONTROLS-1:0] expected;
    string                when;
    expected = (phase == OPEN) ? is_ready : '0;
    if (phase == IN_RESET) when = $sformatf("in reset cycle %0d", cycle);
    else when = $sformatf("in cycle %0d after rst_ni rises", cycle);
    for (int index = CONTROLS - 1; index >= 0; index--) begin
      if ((phase == OPEN || closed_low[index]) && control[index] !== expected[index]) begin
        if (failures == 0) begin
          $display("FAIL gate_x %s is %b, expected %b, %s", control_name(index), control[index],
                   expected[index], when);
        end
        failures++;
      end
    end
  endtask

  // RESET SEQUENCE
  // Every netlist register starts at X. The outputs are sampled on the
  // falling edge, half a cycle after the rising edge that moved them.
  int unsigned reset_cycles;

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;

    #0.5;
    check(IN_RESET, 1);
    for (int unsigned cycle = 1; cycle <= reset_cycles; cycle++) begin
      @(posedge clk);
      if (cycle == reset_cycles) rst_ni <= 1'b1;
      @(negedge clk);
      if (cycle < reset_cycles) check(IN_RESET, cycle + 1);
    end
    check(FIRST_CYCLE, 1);

    for (int unsigned cycle = 2; cycle <= OPEN_CYCLES + 1; cycle++) begin
      @(negedge clk);
      check(OPEN, cycle);
    end

    if (failures == 0) begin
      $display("PASS gate_x reset_cycles=%0d, %0d control outputs known over %0d cycles", reset_cycles,
               CONTROLS, OPEN_CYCLES + 1);
    end else begin
      $display("FAIL gate_x reset_cycles=%0d, %0d mismatches", reset_cycles, failures);
    end
    $finish;
  end

endmodule
