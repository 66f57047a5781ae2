// Lane and store invariants of the integer atomic ALU.
module zam_int_alu_chk
  import zam_pkg::*;
(
    input zam_class_e                                      op_class_i,
    input zam_size_e                                       size_i,
    input logic       [ZAM_BYTE_IDX_W-1:0]                 byte_offset_i,
    input logic       [               1:0][ZAM_WORD_W-1:0] old_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Operands only matter through the outputs checked here.
    input logic       [               1:0][ZAM_WORD_W-1:0] combined_i,
    input logic       [               1:0][ZAM_WORD_W-1:0] compare_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [               1:0][ZAM_WORD_W-1:0] new_o,
    input logic                                            stores_o,
    input logic                                            compare_equal_o
);

  // The ALU is combinational, so these are deferred immediate assertions that
  // settle before they are evaluated.
  logic                  known;
  logic                  pair;
  logic [ZAM_WORD_W-1:0] outside;

  assign known = !$isunknown({op_class_i, size_i, byte_offset_i, old_i, combined_i, compare_i});
  assign pair  = size_i == ZAM_SIZE_16;

  always_comb begin
    outside = '1;
    unique case (size_i)
      ZAM_SIZE_1: outside[8*byte_offset_i+:8] = '0;
      ZAM_SIZE_2: outside[8*byte_offset_i+:16] = '0;
      ZAM_SIZE_4: outside[8*byte_offset_i+:32] = '0;
      default:    outside = '0;
    endcase
  end

  always_comb begin
    if (known) begin
      a_outputs_known : assert final (!$isunknown({new_o, stores_o, compare_equal_o}));

      a_outside_lane_kept : assert final (((new_o[0] ^ old_i[0]) & outside) == '0);

      a_high_word_kept : assert final (pair || new_o[1] == old_i[1]);

      a_no_store_no_change : assert final (stores_o || new_o == old_i);

      a_wait_never_stores :
      assert final (!(op_class_i inside {ZAM_CL_WAIT, ZAM_CL_FP}) || !stores_o);

      a_compare_store : assert final (op_class_i != ZAM_CL_CMP || stores_o == compare_equal_o);

      a_equal_only_compares :
      assert final (op_class_i inside {ZAM_CL_CMP, ZAM_CL_WAIT} || !compare_equal_o);
    end
  end

endmodule

bind zam_int_alu zam_int_alu_chk u_zam_int_alu_chk (.*);
