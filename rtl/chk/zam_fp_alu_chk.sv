// Protocol assertions for the FP atomic ALU.
module zam_fp_alu_chk
  import zam_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         in_valid_i,
    input zam_fp_op_e                   op_i,
    input zam_fp_fmt_e                  fmt_i,
    input logic        [ZAM_WORD_W-1:0] old_i,
    input logic        [ZAM_WORD_W-1:0] operand_i,
    input logic                         out_valid_o,
    input logic        [ZAM_WORD_W-1:0] result_o
);

  // Inputs delayed by the pipeline latency. The valid history is cleared by
  // reset because ops in flight at a reset are dropped.
  logic        [ZAM_FP_LAT-1:0] valid_history_q;
  zam_fp_fmt_e                  fmt_history_q   [ZAM_FP_LAT];
  logic                         expected_valid;
  zam_fp_fmt_e                  expected_fmt;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_history_q <= '0;
    end else begin
      valid_history_q <= {valid_history_q[ZAM_FP_LAT-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    fmt_history_q[0] <= fmt_i;
    for (int stage = 1; stage < ZAM_FP_LAT; stage++) begin
      fmt_history_q[stage] <= fmt_history_q[stage-1];
    end
  end

  assign expected_valid = valid_history_q[ZAM_FP_LAT-1];
  assign expected_fmt   = fmt_history_q[ZAM_FP_LAT-1];

  logic [ZAM_WORD_W-1:0] narrow_mask;

  always_comb begin
    case (expected_fmt)
      ZAM_FP32: narrow_mask = 64'h0000_0000_ffff_ffff;
      ZAM_FP16, ZAM_BF16: narrow_mask = 64'h0000_0000_0000_ffff;
      default: narrow_mask = 64'hffff_ffff_ffff_ffff;
    endcase
  end

  // INPUTS
  logic                  op_legal;
  logic                  fmt_legal;
  logic                  operands_known;
  logic [ZAM_WORD_W-1:0] width_mask;  // bits above the format width are ignored

  always_comb begin
    case (fmt_i)
      ZAM_FP32: width_mask = 64'h0000_0000_ffff_ffff;
      ZAM_FP16, ZAM_BF16: width_mask = 64'h0000_0000_0000_ffff;
      default: width_mask = 64'hffff_ffff_ffff_ffff;
    endcase
  end

  assign op_legal = !$isunknown(op_i) && (op_i inside {ZAM_FADD, ZAM_FMIN, ZAM_FMAX});
  assign fmt_legal = !$isunknown(fmt_i) && (fmt_i inside {ZAM_FP64, ZAM_FP32, ZAM_FP16, ZAM_BF16});
  assign operands_known = !$isunknown(old_i & width_mask) && !$isunknown(operand_i & width_mask);

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));

  a_op_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> op_legal);

  a_fmt_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> fmt_legal);

  a_operands_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> operands_known);

  // LATENCY
  a_valid_after_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##ZAM_FP_LAT out_valid_o);

  a_valid_only_after_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> expected_valid);

  // OUTPUTS
  a_out_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o));

  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(result_o));

  a_upper_bits_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> (result_o & ~narrow_mask) == '0);

endmodule

bind zam_fp_alu zam_fp_alu_chk u_zam_fp_alu_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .op_i       (op_i),
    .fmt_i      (fmt_i),
    .old_i      (old_i),
    .operand_i  (operand_i),
    .out_valid_o(out_valid_o),
    .result_o   (result_o)
);
