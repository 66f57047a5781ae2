module tb_int_alu;
  import zam_pkg::*;

  localparam int RANDOM_PER_LANE = 3000;

  zam_class_e                                      op_class;
  zam_size_e                                       size;
  logic       [ZAM_BYTE_IDX_W-1:0]                 byte_offset;
  logic       [               1:0][ZAM_WORD_W-1:0] old_words;
  logic       [               1:0][ZAM_WORD_W-1:0] near;
  logic       [               1:0][ZAM_WORD_W-1:0] far;
  logic       [               1:0]                 near_low;
  logic       [               1:0]                 near_high;
  logic       [               1:0]                 far_sel;
  logic       [               1:0][ZAM_WORD_W-1:0] old_seen;
  logic       [               1:0][ZAM_WORD_W-1:0] combined;
  logic       [               1:0][ZAM_WORD_W-1:0] compare;
  logic       [               1:0][ZAM_WORD_W-1:0] new_words;
  logic                                            stores;
  logic                                            compare_equal;

  int                                              passed;
  int                                              failed;
  int                                              lane_errors;

  zam_int_alu u_dut (
      .op_class_i     (op_class),
      .size_i         (size),
      .byte_offset_i  (byte_offset),
      .near_i         (near),
      .far_i          (far),
      .near_low_i     (near_low),
      .near_high_i    (near_high),
      .far_sel_i      (far_sel),
      .combined_i     (combined),
      .compare_i      (compare),
      .old_o          (old_seen),
      .new_o          (new_words),
      .stores_o       (stores),
      .compare_equal_o(compare_equal)
  );

  // OLD VALUE SOURCES
  // Each half takes the old word from a random source, and the sources not
  // taken hold noise. Two halves never share a near word.
  function automatic void place_old();
    int source[2];
    near = {random_word(), random_word()};
    far = {random_word(), random_word()};
    source[0] = $urandom_range(2);
    do source[1] = $urandom_range(2); while (source[1] == source[0] && source[0] != 2);
    for (int half = 0; half < 2; half++) begin
      near_low[half]  = source[half] == 0;
      near_high[half] = source[half] == 1;
      far_sel[half]   = source[half] == 2;
      if (source[half] == 2) far[half] = old_words[half];
      else near[source[half]] = old_words[half];
    end
  endfunction

  // REFERENCE
  // Written from the class table: take the lane out, apply the operation on
  // plain integers, put the lane back.
  typedef struct {
    logic [1:0][63:0] new_words;
    bit               stores;
    bit               compare_equal;
  } expect_t;

  function automatic longint sign_extend(logic [63:0] value, int bits);
    if (bits == 64) return longint'(value);
    return longint'(value << (64 - bits)) >>> (64 - bits);
  endfunction

  function automatic expect_t reference(
      zam_class_e op, int bytes, int offset, logic [1:0][63:0] old_value, logic [63:0] operand,
      logic [63:0] toggle, logic [127:0] expected, logic [127:0] swap_value);
    expect_t result;
    int bits;
    logic [63:0] mask;
    logic [63:0] old_lane;
    logic [63:0] lane;
    result.new_words = old_value;
    result.stores = 1'b0;
    result.compare_equal = 1'b0;

    if (bytes == 16) begin
      result.compare_equal = {old_value[1], old_value[0]} == expected;
      if (op == ZAM_CL_CMP) begin
        result.stores = result.compare_equal;
        if (result.compare_equal) result.new_words = swap_value;
      end
      return result;
    end

    bits = 8 * bytes;
    mask = (bits == 64) ? '1 : (64'd1 << bits) - 1;
    old_lane = (old_value[0] >> (8 * offset)) & mask;
    lane = old_lane;
    unique case (op)
      ZAM_CL_ADD: begin
        lane = (old_lane + operand) & mask;
        result.stores = 1'b1;
      end
      ZAM_CL_LOGIC: begin
        lane = ((old_lane & operand) ^ toggle) & mask;
        result.stores = 1'b1;
      end
      ZAM_CL_SMAX: begin
        lane = (sign_extend(operand, bits) > sign_extend(old_lane, bits)) ? operand : old_lane;
        result.stores = 1'b1;
      end
      ZAM_CL_SMIN: begin
        lane = (sign_extend(operand, bits) < sign_extend(old_lane, bits)) ? operand : old_lane;
        result.stores = 1'b1;
      end
      ZAM_CL_UMAX: begin
        lane = (operand > old_lane) ? operand : old_lane;
        result.stores = 1'b1;
      end
      ZAM_CL_UMIN: begin
        lane = (operand < old_lane) ? operand : old_lane;
        result.stores = 1'b1;
      end
      ZAM_CL_SWAP: begin
        lane = operand;
        result.stores = 1'b1;
      end
      ZAM_CL_CMP: begin
        result.compare_equal = old_lane == (expected[63:0] & mask);
        result.stores = result.compare_equal;
        if (result.compare_equal) lane = swap_value[63:0] & mask;
      end
      ZAM_CL_WAIT: begin
        result.compare_equal = old_lane == (expected[63:0] & mask);
      end
      default: ;
    endcase
    result.new_words[0] = (old_value[0] & ~(mask << (8 * offset))) | (lane << (8 * offset));
    return result;
  endfunction

  // STIMULUS
  function automatic logic [63:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [63:0] corner_value(int bits);
    logic [63:0] mask;
    mask = (bits == 64) ? '1 : (64'd1 << bits) - 1;
    unique case ($urandom_range(
        7
    ))
      0: return '0;
      1: return mask;
      2: return 64'd1 << (bits - 1);
      3: return (64'd1 << (bits - 1)) - 1;
      4: return 64'd1;
      5: return mask - 1;
      default: return random_word() & mask;
    endcase
  endfunction

  // The operand sits in its lane and every other byte holds random data,
  // which the ALU must ignore.
  function automatic logic [63:0] in_lane(logic [63:0] value, int bytes, int offset);
    logic [63:0] mask;
    mask = (bytes == 8) ? '1 : ((64'd1 << (8 * bytes)) - 1) << (8 * offset);
    return (random_word() & ~mask) | ((value << (8 * offset)) & mask);
  endfunction

  task automatic run_one(zam_class_e op, int bytes, int offset, bit corners);
    int bits;
    logic [63:0] mask;
    logic [63:0] operand;
    logic [63:0] toggle;
    logic [127:0] expected;
    logic [127:0] swap_value;
    logic [1:0][63:0] old_value;
    expect_t want;

    bits = (bytes == 16) ? 64 : 8 * bytes;
    mask = (bits == 64) ? '1 : (64'd1 << bits) - 1;
    old_value[0] = random_word();
    old_value[1] = random_word();
    if (corners) begin
      old_value[0] = (old_value[0] & ~(mask << (8 * (offset % 8)))) |
          (corner_value(bits) << (8 * (offset % 8)));
      operand = corner_value(bits);
    end else begin
      operand = random_word() & mask;
    end
    toggle = random_word() & mask;
    swap_value = {random_word(), random_word()};
    if (bytes != 16) swap_value = {64'd0, swap_value[63:0] & mask};
    if (op == ZAM_CL_CMP || op == ZAM_CL_WAIT) operand = swap_value[63:0];

    // Half the compares are made to succeed, and a quarter miss by one bit.
    if (bytes == 16) begin
      expected = {old_value[1], old_value[0]};
    end else begin
      expected = {64'd0, (old_value[0] >> (8 * offset)) & mask};
    end
    unique case ($urandom_range(
        3
    ))
      0: expected = {random_word(), random_word()} & ((bytes == 16) ? '1 : {64'd0, mask});
      1: expected[$urandom_range(8*bytes-1)] ^= 1'b1;
      default: ;
    endcase

    op_class = op;
    unique case (bytes)
      1: size = ZAM_SIZE_1;
      2: size = ZAM_SIZE_2;
      4: size = ZAM_SIZE_4;
      8: size = ZAM_SIZE_8;
      default: size = ZAM_SIZE_16;
    endcase
    byte_offset = ZAM_BYTE_IDX_W'(offset);
    old_words   = old_value;
    place_old();
    if (bytes == 16) begin
      combined = swap_value;
      compare  = expected;
    end else begin
      combined[0] = in_lane(operand, bytes, offset);
      combined[1] = in_lane(toggle, bytes, offset);
      compare[0]  = in_lane(expected[63:0], bytes, offset);
      compare[1]  = random_word();
    end
    #1;

    want = reference(op, bytes, offset, old_value, operand, toggle, expected, swap_value);
    if (old_seen !== old_words) begin
      lane_errors++;
      if (failed + lane_errors <= 20) $display("FAIL old value not taken from its source");
    end
    if (new_words !== want.new_words || stores !== want.stores
        || compare_equal !== want.compare_equal) begin
      lane_errors++;
      if (failed + lane_errors <= 20) begin
        $display("FAIL %s size %0d offset %0d old %h_%h operand %h toggle %h expected %h",
                 op.name(), bytes, offset, old_value[1], old_value[0], operand, toggle, expected);
        $display("     got new %h_%h stores %0b equal %0b, want %h_%h stores %0b equal %0b",
                 new_words[1], new_words[0], stores, compare_equal, want.new_words[1],
                 want.new_words[0], want.stores, want.compare_equal);
      end
    end
  endtask

  task automatic check_lane(zam_class_e op, int bytes, int offset);
    lane_errors = 0;
    for (int trial = 0; trial < RANDOM_PER_LANE; trial++) begin
      run_one(op, bytes, offset, trial % 2 == 0);
    end
    if (lane_errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s size %0d offset %0d: %0d mismatches", op.name(), bytes, offset,
               lane_errors);
    end
  endtask

  initial begin
    static
    zam_class_e
    classes[$] = '{
        ZAM_CL_ADD,
        ZAM_CL_LOGIC,
        ZAM_CL_SMAX,
        ZAM_CL_SMIN,
        ZAM_CL_UMAX,
        ZAM_CL_UMIN,
        ZAM_CL_SWAP,
        ZAM_CL_CMP,
        ZAM_CL_WAIT
    };
    passed = 0;
    failed = 0;

    // EVERY CLASS, SIZE AND LANE
    foreach (classes[index]) begin
      for (int bytes = 1; bytes <= 8; bytes *= 2) begin
        for (int offset = 0; offset < 8; offset += bytes) begin
          check_lane(classes[index], bytes, offset);
        end
      end
    end

    // 16-BYTE COMPARE
    check_lane(ZAM_CL_CMP, 16, 0);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_int_alu failed");
    $finish;
  end

endmodule
