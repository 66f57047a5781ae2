// Records the inputs of zam_top in each cycle for a replay into the netlist.
module zam_gate_recorder
  import zam_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       req_valid_i,
    input  logic [      ZAM_TXN_W-1:0] req_txn_id_i,
    input  logic [      ZAM_SRC_W-1:0] req_src_id_i,
    input  logic [                3:0] req_opcode_i,
    input  logic [                3:0] req_func_i,
    input  logic [                2:0] req_size_i,
    input  logic [                1:0] req_fp_fmt_i,
    input  logic [     ZAM_ADDR_W-1:0] req_addr_i,
    input  logic [ ZAM_REQ_DATA_W-1:0] req_data_i,
    input  logic                       rsp_ready_i,
    input  logic                       lrq_ready_i,
    input  logic                       lrd0_valid_i,
    input  logic [     ZAM_MSHR_W-1:0] lrd0_tag_i,
    input  logic                       lrd0_beat_i,
    input  logic [     ZAM_BEAT_W-1:0] lrd0_data_i,
    input  logic                       lrd0_poison_i,
    input  logic                       lrd1_valid_i,
    input  logic [     ZAM_MSHR_W-1:0] lrd1_tag_i,
    input  logic                       lrd1_beat_i,
    input  logic [     ZAM_BEAT_W-1:0] lrd1_data_i,
    input  logic                       lrd1_poison_i,
    input  logic                       lwr0_ready_i,
    input  logic                       lwr1_ready_i,
    input  logic                       lwa_valid_i,
    input  logic [   ZAM_WB_TAG_W-1:0] lwa_tag_i,
    input  logic                       rcq_valid_i,
    input  logic [ZAM_LINE_ADDR_W-1:0] rcq_addr_i,
    input  logic                       rcs_ready_i,
    input  logic                       evt_ready_i,
    input  logic                       psel_i,
    input  logic                       penable_i,
    input  logic                       pwrite_i,
    input  logic [ ZAM_APB_ADDR_W-1:0] paddr_i,
    input  logic [ ZAM_APB_DATA_W-1:0] pwdata_i,
    input  logic [                3:0] pstrb_i,
    input  logic [                2:0] pprot_i
);

`include "zam_gate_ports.svh"

  int file = 0;

  initial begin
    string path;
    if ($value$plusargs("gate_inputs=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "zam_gate_recorder: cannot open %s", path);
    end
  end

  // The values written are the ones the unit samples on this edge.
  always @(posedge clk_i) begin
    if (file != 0) $fwrite(file, "%h\n", `ZAM_GATE_INPUTS);
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule
