// Lane and store invariants of the integer atomic ALU.
module zam_int_alu_chk
  import zam_pkg::*;
(
    input zam_class_e                                      op_class_i,
    input zam_size_e                                       size_i,
    input logic       [ZAM_BYTE_IDX_W-1:0]                 byte_offset_i,
    input logic       [               1:0][ZAM_WORD_W-1:0] near_i,
    input logic       [               1:0][ZAM_WORD_W-1:0] far_i,
    input logic       [               1:0]                 near_low_i,
    input logic       [               1:0]                 near_high_i,
    input logic       [               1:0]                 far_sel_i,
    input logic       [               1:0][ZAM_WORD_W-1:0] old_o,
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

  assign known = !$isunknown(
      {
        op_class_i,
        size_i,
        byte_offset_i,
        near_i,
        far_i,
        near_low_i,
        near_high_i,
        far_sel_i,
        combined_i,
        compare_i
      }
  );
  assign pair = size_i == ZAM_SIZE_16;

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

      a_outside_lane_kept : assert final (((new_o[0] ^ old_o[0]) & outside) == '0);

      a_high_word_kept : assert final (pair || new_o[1] == old_o[1]);

      a_no_store_no_change : assert final (stores_o || new_o == old_o);

      a_wait_never_stores :
      assert final (!(op_class_i inside {ZAM_CL_WAIT, ZAM_CL_FP}) || !stores_o);

      a_compare_store : assert final (op_class_i != ZAM_CL_CMP || stores_o == compare_equal_o);

      // The old value is the one selected source of each half.
      for (int half = 0; half < 2; half++) begin
        a_old_selected :
        assert final ($countones(
            {near_low_i[half], near_high_i[half], far_sel_i[half]}
        ) > 1 || old_o[half] == (near_low_i[half] ? near_i[0] : near_high_i[half] ? near_i[1] :
                                 far_sel_i[half] ? far_i[half] : '0));
      end

      a_equal_only_compares :
      assert final (op_class_i inside {ZAM_CL_CMP, ZAM_CL_WAIT} || !compare_equal_o);
    end
  end

endmodule

bind zam_int_alu zam_int_alu_chk u_zam_int_alu_chk (.*);
