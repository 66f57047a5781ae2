// Combined integer atomic on one byte lane of a word, or a 16-byte compare over two words.
module zam_int_alu
  import zam_pkg::*;
(
    input  zam_class_e                                      op_class_i,
    input  zam_size_e                                       size_i,
    input  logic       [ZAM_BYTE_IDX_W-1:0]                 byte_offset_i,
    input  logic       [               1:0][ZAM_WORD_W-1:0] old_i,
    input  logic       [               1:0][ZAM_WORD_W-1:0] combined_i,      // lane-placed
    input  logic       [               1:0][ZAM_WORD_W-1:0] compare_i,       // lane-placed
    output logic       [               1:0][ZAM_WORD_W-1:0] new_o,
    output logic                                            stores_o,
    output logic                                            compare_equal_o
);

  localparam int unsigned WORD_BYTES = ZAM_WORD_W / 8;

  // LANE MASKS
  logic                  pair;
  logic [WORD_BYTES-1:0] lane_bytes;
  logic [WORD_BYTES-1:0] top_byte;
  logic [ZAM_WORD_W-1:0] lane_mask;
  logic [ZAM_WORD_W-1:0] sign_mask;

  assign pair = size_i == ZAM_SIZE_16;

  always_comb begin
    unique case (size_i)
      ZAM_SIZE_1: lane_bytes = 8'h01 << byte_offset_i;
      ZAM_SIZE_2: lane_bytes = 8'h03 << byte_offset_i;
      ZAM_SIZE_4: lane_bytes = 8'h0f << byte_offset_i;
      default:    lane_bytes = 8'hff;
    endcase
  end

  assign top_byte = lane_bytes & ~(lane_bytes >> 1);

  for (genvar index = 0; index < WORD_BYTES; index++) begin : g_mask
    assign lane_mask[8*index+:8] = {8{lane_bytes[index]}};
    assign sign_mask[8*index+:8] = {top_byte[index], 7'd0};
  end

  // ADD
  // Bytes below the lane add zero, so no carry enters it; bytes above it are
  // restored by the lane merge. The adder selects its carry per 16-bit block,
  // which keeps the forwarding loop near one block add and three muxes even
  // where synthesis maps a plain add to a ripple chain.
  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned BLOCKS = ZAM_WORD_W / BLOCK_W;

  logic [ZAM_WORD_W-1:0] operand;
  logic [ZAM_WORD_W-1:0] sum;
  logic [BLOCKS-1:0] carry;

  assign operand  = combined_i[0] & lane_mask;
  assign carry[0] = 1'b0;

  for (genvar block = 0; block < BLOCKS; block++) begin : g_add
    /* verilator lint_off UNUSEDSIGNAL */
    // Bit 0 of the carried sum only injects the carry, and the top block's
    // carry out leaves the word.
    logic [  BLOCK_W:0] sum_no_carry;
    logic [BLOCK_W+1:0] sum_carry;
    /* verilator lint_on UNUSEDSIGNAL */

    assign sum_no_carry = {1'b0, old_i[0][BLOCK_W*block+:BLOCK_W]}
                        + {1'b0, operand[BLOCK_W*block+:BLOCK_W]};
    assign sum_carry = {1'b0, old_i[0][BLOCK_W*block+:BLOCK_W], 1'b1}
                     + {1'b0, operand[BLOCK_W*block+:BLOCK_W], 1'b1};
    assign sum[BLOCK_W*block+:BLOCK_W] = carry[block] ? sum_carry[BLOCK_W:1]
                                                      : sum_no_carry[BLOCK_W-1:0];
    if (block < BLOCKS - 1) begin : g_carry
      assign carry[block+1] = carry[block] ? sum_carry[BLOCK_W+1] : sum_no_carry[BLOCK_W];
    end
  end

  // LOGIC
  logic [ZAM_WORD_W-1:0] logic_result;

  assign logic_result = (old_i[0] & combined_i[0]) ^ combined_i[1];

  // MAX AND MIN
  // Flipping the lane sign bit turns the signed order into the unsigned one.
  logic                  signed_order;
  logic                  take_max;
  logic [ZAM_WORD_W-1:0] old_key;
  logic [ZAM_WORD_W-1:0] operand_key;
  logic                  old_below;
  logic                  take_operand;

  assign signed_order = op_class_i inside {ZAM_CL_SMAX, ZAM_CL_SMIN};
  assign take_max = op_class_i inside {ZAM_CL_SMAX, ZAM_CL_UMAX};
  assign old_key = (old_i[0] & lane_mask) ^ (signed_order ? sign_mask : '0);
  assign operand_key = operand ^ (signed_order ? sign_mask : '0);

  // The compare is split into 16-bit blocks for the same reason as the add.
  logic [BLOCKS-1:0] block_below;
  logic [BLOCKS-1:0] block_equal;

  for (genvar block = 0; block < BLOCKS; block++) begin : g_compare
    assign block_below[block] = old_key[BLOCK_W*block+:BLOCK_W]
                              < operand_key[BLOCK_W*block+:BLOCK_W];
    assign block_equal[block] = old_key[BLOCK_W*block+:BLOCK_W]
                              == operand_key[BLOCK_W*block+:BLOCK_W];
  end

  always_comb begin
    old_below = 1'b0;
    for (int block = 0; block < BLOCKS; block++) begin
      old_below = block_below[block] | (block_equal[block] & old_below);
    end
  end
  assign take_operand = take_max ? old_below : ~old_below;

  // COMPARE
  logic equal_low;
  logic equal_high;
  logic equal;

  assign equal_low = ((old_i[0] ^ compare_i[0]) & lane_mask) == '0;
  assign equal_high = old_i[1] == compare_i[1];
  assign equal = equal_low & (~pair | equal_high);

  // LANE RESULT
  logic [ZAM_WORD_W-1:0] lane_result;

  always_comb begin
    unique case (op_class_i)
      ZAM_CL_ADD: lane_result = sum;
      ZAM_CL_LOGIC: lane_result = logic_result;
      ZAM_CL_SMAX, ZAM_CL_SMIN, ZAM_CL_UMAX, ZAM_CL_UMIN:
      lane_result = take_operand ? combined_i[0] : old_i[0];
      ZAM_CL_SWAP: lane_result = combined_i[0];
      ZAM_CL_CMP: lane_result = equal ? combined_i[0] : old_i[0];
      default: lane_result = old_i[0];
    endcase
  end

  assign new_o[0] = (lane_result & lane_mask) | (old_i[0] & ~lane_mask);
  assign new_o[1] = (pair && op_class_i == ZAM_CL_CMP && equal) ? combined_i[1] : old_i[1];

  // FLAGS
  always_comb begin
    unique case (op_class_i)
      ZAM_CL_ADD, ZAM_CL_LOGIC, ZAM_CL_SWAP, ZAM_CL_SMAX, ZAM_CL_SMIN, ZAM_CL_UMAX, ZAM_CL_UMIN:
      stores_o = 1'b1;
      ZAM_CL_CMP: stores_o = equal;
      default: stores_o = 1'b0;
    endcase
  end

  assign compare_equal_o = (op_class_i inside {ZAM_CL_CMP, ZAM_CL_WAIT}) & equal;

endmodule
