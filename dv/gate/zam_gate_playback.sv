// Plays the outputs of a netlist run back to the testbench in place of the RTL.
module zam_top
  import zam_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       req_valid_i,
    output logic                       req_ready_o,
    input  logic [      ZAM_TXN_W-1:0] req_txn_id_i,
    input  logic [      ZAM_SRC_W-1:0] req_src_id_i,
    input  logic [                3:0] req_opcode_i,
    input  logic [                3:0] req_func_i,
    input  logic [                2:0] req_size_i,
    input  logic [                1:0] req_fp_fmt_i,
    input  logic [     ZAM_ADDR_W-1:0] req_addr_i,
    input  logic [ ZAM_REQ_DATA_W-1:0] req_data_i,
    output logic                       rsp_valid_o,
    input  logic                       rsp_ready_i,
    output logic [      ZAM_TXN_W-1:0] rsp_txn_id_o,
    output logic [      ZAM_SRC_W-1:0] rsp_src_id_o,
    output logic [                3:0] rsp_status_o,
    output logic [      ZAM_RET_W-1:0] rsp_data_o,
    output logic                       lrq_valid_o,
    input  logic                       lrq_ready_i,
    output logic [ZAM_LINE_ADDR_W-1:0] lrq_addr_o,
    output logic [     ZAM_MSHR_W-1:0] lrq_tag_o,
    input  logic                       lrd0_valid_i,
    output logic                       lrd0_ready_o,
    input  logic [     ZAM_MSHR_W-1:0] lrd0_tag_i,
    input  logic                       lrd0_beat_i,
    input  logic [     ZAM_BEAT_W-1:0] lrd0_data_i,
    input  logic                       lrd0_poison_i,
    input  logic                       lrd1_valid_i,
    output logic                       lrd1_ready_o,
    input  logic [     ZAM_MSHR_W-1:0] lrd1_tag_i,
    input  logic                       lrd1_beat_i,
    input  logic [     ZAM_BEAT_W-1:0] lrd1_data_i,
    input  logic                       lrd1_poison_i,
    output logic                       lwr0_valid_o,
    input  logic                       lwr0_ready_i,
    output logic [ZAM_LINE_ADDR_W-1:0] lwr0_addr_o,
    output logic [   ZAM_WB_TAG_W-1:0] lwr0_tag_o,
    output logic                       lwr0_beat_o,
    output logic [     ZAM_BEAT_W-1:0] lwr0_data_o,
    output logic                       lwr0_poison_o,
    output logic                       lwr1_valid_o,
    input  logic                       lwr1_ready_i,
    output logic [ZAM_LINE_ADDR_W-1:0] lwr1_addr_o,
    output logic [   ZAM_WB_TAG_W-1:0] lwr1_tag_o,
    output logic                       lwr1_beat_o,
    output logic [     ZAM_BEAT_W-1:0] lwr1_data_o,
    output logic                       lwr1_poison_o,
    input  logic                       lwa_valid_i,
    output logic                       lwa_ready_o,
    input  logic [   ZAM_WB_TAG_W-1:0] lwa_tag_i,
    input  logic                       rcq_valid_i,
    output logic                       rcq_ready_o,
    input  logic [ZAM_LINE_ADDR_W-1:0] rcq_addr_i,
    output logic                       rcs_valid_o,
    input  logic                       rcs_ready_i,
    output logic [ZAM_LINE_ADDR_W-1:0] rcs_addr_o,
    output logic                       rcs_status_o,
    output logic                       evt_valid_o,
    input  logic                       evt_ready_i,
    output logic                       evt_type_o,
    output logic [      ZAM_SRC_W-1:0] evt_src_id_o,
    output logic [      ZAM_TXN_W-1:0] evt_txn_id_o,
    output logic [ZAM_LINE_ADDR_W-1:0] evt_addr_o,
    output logic [                1:0] evt_reason_o,
    output logic [  ZAM_BARRIER_W-1:0] evt_barrier_o,
    output logic                       evt_generation_o,
    input  logic                       psel_i,
    input  logic                       penable_i,
    input  logic                       pwrite_i,
    input  logic [ ZAM_APB_ADDR_W-1:0] paddr_i,
    input  logic [ ZAM_APB_DATA_W-1:0] pwdata_i,
    input  logic [                3:0] pstrb_i,
    input  logic [                2:0] pprot_i,
    output logic [ ZAM_APB_DATA_W-1:0] prdata_o,
    output logic                       pready_o,
    output logic                       pslverr_o,
    output logic                       irq_o
);

`include "zam_gate_ports.svh"

  localparam int unsigned INPUT_W = $bits(`ZAM_GATE_INPUTS);
  localparam int unsigned OUTPUT_W = $bits(`ZAM_GATE_OUTPUTS);

  logic  [OUTPUT_W-1:0] outputs_q;
  int                   inputs_file;
  int                   outputs_file;
  longint               cycle = 1;
  bit                   trace_ended = 1'b0;

  assign `ZAM_GATE_OUTPUTS = outputs_q;

  // Reads the outputs of the next cycle. The netlist run marks a cycle in
  // which a control output, or the payload of an asserted valid, was X.
  task automatic read_outputs(output logic [OUTPUT_W-1:0] value);
    int unknown;
    if ($fscanf(outputs_file, "%h %d\n", value, unknown) != 2) begin
      trace_ended = 1'b1;
      value = outputs_q;
    end else if (unknown != 0) begin
      $fatal(1, "zam_gate_playback: netlist output unknown in cycle %0d", cycle);
    end
  endtask

  // OPEN TRACES
  initial begin
    string inputs_path;
    string outputs_path;
    if (!$value$plusargs("gate_inputs=%s", inputs_path) ||
        !$value$plusargs("gate_outputs=%s", outputs_path)) begin
      $fatal(1, "zam_gate_playback: +gate_inputs= and +gate_outputs= are needed");
    end
    inputs_file  = $fopen(inputs_path, "r");
    outputs_file = $fopen(outputs_path, "r");
    if (inputs_file == 0 || outputs_file == 0) begin
      $fatal(1, "zam_gate_playback: cannot open %s or %s", inputs_path, outputs_path);
    end
    read_outputs(outputs_q);
    if (trace_ended) $fatal(1, "zam_gate_playback: %s is empty", outputs_path);
  end

  // CYCLE STEP
  // The netlist saw the recorded inputs, so its outputs hold only while the
  // testbench drives exactly those. Any difference ends the run.
  always @(posedge clk_i) begin
    logic [ INPUT_W-1:0] recorded;
    logic [OUTPUT_W-1:0] next_outputs;
    if (trace_ended) $fatal(1, "zam_gate_playback: netlist trace ends before cycle %0d", cycle);
    if ($fscanf(inputs_file, "%h\n", recorded) != 1) begin
      $fatal(1, "zam_gate_playback: input trace ends before cycle %0d", cycle);
    end
    if (recorded != `ZAM_GATE_INPUTS) begin
      $fatal(1, "zam_gate_playback: inputs in cycle %0d differ from the netlist run", cycle);
    end
    cycle++;
    read_outputs(next_outputs);
    outputs_q <= next_outputs;
  end

endmodule
