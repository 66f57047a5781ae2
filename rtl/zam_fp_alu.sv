// Three-stage FP add, minimumNumber and maximumNumber on FP64, FP32, FP16 and BF16.
module zam_fp_alu
  import zam_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  zam_fp_op_e                   op_i,
    input  zam_fp_fmt_e                  fmt_i,
    input  logic        [ZAM_WORD_W-1:0] old_i,
    input  logic        [ZAM_WORD_W-1:0] operand_i,
    output logic                         out_valid_o,
    output logic        [ZAM_WORD_W-1:0] result_o
);

  // Every format is unpacked to the FP64 field widths. Narrow exponents keep
  // their own bias and narrow fractions are left-aligned, so normalization is
  // shared and only the rounding position and the exponent limit depend on
  // the format.
  localparam int unsigned EXP_W = 11;
  localparam int unsigned FRAC_W = 52;
  localparam int unsigned MAG_W = EXP_W + FRAC_W;
  localparam int unsigned SIG_W = FRAC_W + 4;  // hidden, fraction, guard, round, sticky
  localparam int unsigned SUM_W = SIG_W + 1;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned LZC_W = 6;
  localparam int unsigned ALIGN_W = SIG_W + (1 << SHIFT_W) - 1;

  typedef struct packed {
    logic              sign;
    logic [EXP_W-1:0]  exponent;  // biased field
    logic [FRAC_W-1:0] fraction;  // left-aligned
  } fp_unpacked_t;

  // UNPACK AND PACK
  function automatic fp_unpacked_t unpack(input logic [ZAM_WORD_W-1:0] word,
                                          input zam_fp_fmt_e fmt);
    fp_unpacked_t value;
    unique case (fmt)
      ZAM_FP32: value = '{word[31], EXP_W'(word[30:23]), {word[22:0], 29'd0}};
      ZAM_FP16: value = '{word[15], EXP_W'(word[14:10]), {word[9:0], 42'd0}};
      ZAM_BF16: value = '{word[15], EXP_W'(word[14:7]), {word[6:0], 45'd0}};
      default:  value = '{word[63], word[62:52], word[51:0]};
    endcase
    return value;
  endfunction

  function automatic logic [ZAM_WORD_W-1:0] pack(
      input logic sign, input logic [MAG_W-1:0] magnitude, input zam_fp_fmt_e fmt);
    logic [ZAM_WORD_W-1:0] word;
    unique case (fmt)
      ZAM_FP32: word = {32'd0, sign, magnitude[59:52], magnitude[51:29]};
      ZAM_FP16: word = {48'd0, sign, magnitude[56:52], magnitude[51:42]};
      ZAM_BF16: word = {48'd0, sign, magnitude[59:52], magnitude[51:45]};
      default:  word = {sign, magnitude};
    endcase
    return word;
  endfunction

  function automatic logic [EXP_W-1:0] exp_max(input zam_fp_fmt_e fmt);
    logic [EXP_W-1:0] limit;
    unique case (fmt)
      ZAM_FP32: limit = EXP_W'(255);
      ZAM_FP16: limit = EXP_W'(31);
      ZAM_BF16: limit = EXP_W'(255);
      default:  limit = EXP_W'(2047);
    endcase
    return limit;
  endfunction

  function automatic logic [ZAM_WORD_W-1:0] width_mask(input zam_fp_fmt_e fmt);
    logic [ZAM_WORD_W-1:0] mask;
    unique case (fmt)
      ZAM_FP32: mask = 64'h0000_0000_ffff_ffff;
      ZAM_FP16: mask = 64'h0000_0000_0000_ffff;
      ZAM_BF16: mask = 64'h0000_0000_0000_ffff;
      default:  mask = 64'hffff_ffff_ffff_ffff;
    endcase
    return mask;
  endfunction

  function automatic logic [ZAM_WORD_W-1:0] quiet_nan(input zam_fp_fmt_e fmt);
    logic [ZAM_WORD_W-1:0] nan;
    unique case (fmt)
      ZAM_FP32: nan = 64'h0000_0000_7fc0_0000;
      ZAM_FP16: nan = 64'h0000_0000_0000_7e00;
      ZAM_BF16: nan = 64'h0000_0000_0000_7fc0;
      default:  nan = 64'h7ff8_0000_0000_0000;
    endcase
    return nan;
  endfunction

  // Last place of the packed magnitude
  function automatic logic [MAG_W-1:0] ulp(input zam_fp_fmt_e fmt);
    logic [MAG_W-1:0] unit;
    unique case (fmt)
      ZAM_FP32: unit = MAG_W'(1) << 29;
      ZAM_FP16: unit = MAG_W'(1) << 42;
      ZAM_BF16: unit = MAG_W'(1) << 45;
      default:  unit = MAG_W'(1);
    endcase
    return unit;
  endfunction

  // STAGE 1: CLASSIFY, COMPARE, SWAP AND ALIGN

  fp_unpacked_t                  op_a;
  fp_unpacked_t                  op_b;
  logic         [     EXP_W-1:0] limit_in;
  logic                          a_nan;
  logic                          b_nan;
  logic                          a_inf;
  logic                          b_inf;
  logic                          a_exp_zero;
  logic                          b_exp_zero;
  logic         [     EXP_W-1:0] a_exp;
  logic         [     EXP_W-1:0] b_exp;
  logic         [       EXP_W:0] a_minus_b;
  logic         [     EXP_W-1:0] b_minus_a;
  logic                          swap;
  logic         [     EXP_W-1:0] distance;
  logic         [   SHIFT_W-1:0] shift;
  logic         [     SIG_W-1:0] big_sig;
  logic         [     SIG_W-1:0] small_sig;
  logic         [   ALIGN_W-1:0] aligned;
  logic                          a_mag_less;
  logic                          a_less;
  logic                          a_wins;
  logic         [ZAM_WORD_W-1:0] a_word;
  logic         [ZAM_WORD_W-1:0] b_word;
  logic                          special;
  logic         [ZAM_WORD_W-1:0] special_result;

  assign op_a = unpack(old_i, fmt_i);
  assign op_b = unpack(operand_i, fmt_i);
  assign limit_in = exp_max(fmt_i);

  // Classify
  assign a_nan = (op_a.exponent == limit_in) && (op_a.fraction != '0);
  assign b_nan = (op_b.exponent == limit_in) && (op_b.fraction != '0);
  assign a_inf = (op_a.exponent == limit_in) && (op_a.fraction == '0);
  assign b_inf = (op_b.exponent == limit_in) && (op_b.fraction == '0);
  assign a_exp_zero = op_a.exponent == '0;
  assign b_exp_zero = op_b.exponent == '0;

  // Zeros and subnormals take the minimum exponent with a clear hidden bit
  assign a_exp = a_exp_zero ? EXP_W'(1) : op_a.exponent;
  assign b_exp = b_exp_zero ? EXP_W'(1) : op_b.exponent;

  // Exponent difference
  assign a_minus_b = {1'b0, a_exp} - {1'b0, b_exp};
  assign b_minus_a = b_exp - a_exp;
  assign swap = a_minus_b[EXP_W];
  assign distance = swap ? b_minus_a : a_minus_b[EXP_W-1:0];
  assign shift = (distance > EXP_W'(ALIGN_W - SIG_W)) ? SHIFT_W'(ALIGN_W - SIG_W) :
      distance[SHIFT_W-1:0];

  // Swap and align
  assign big_sig = swap ? {~b_exp_zero, op_b.fraction, 3'd0} : {~a_exp_zero, op_a.fraction, 3'd0};
  assign small_sig = swap ? {~a_exp_zero, op_a.fraction, 3'd0} : {~b_exp_zero, op_b.fraction, 3'd0};
  assign aligned = {small_sig, (ALIGN_W - SIG_W)'(0)} >> shift;

  // Magnitude order, also used for the sign of a difference
  assign a_mag_less = {op_a.exponent, op_a.fraction} < {op_b.exponent, op_b.fraction};

  // Total order with -0 below +0, valid when neither operand is a NaN
  always_comb begin
    if (op_a.sign != op_b.sign) begin
      a_less = op_a.sign;
    end else if (op_a.sign) begin
      a_less = ~a_mag_less;
    end else begin
      a_less = a_mag_less;
    end
  end

  // Results known before the add
  assign a_word = old_i & width_mask(fmt_i);
  assign b_word = operand_i & width_mask(fmt_i);
  assign a_wins = (op_i == ZAM_FMIN) ? a_less : ~a_less;

  always_comb begin
    special = 1'b1;
    special_result = quiet_nan(fmt_i);
    if ((op_i == ZAM_FMIN) || (op_i == ZAM_FMAX)) begin
      if (a_nan && b_nan) begin
        special_result = quiet_nan(fmt_i);
      end else if (a_nan) begin
        special_result = b_word;
      end else if (b_nan) begin
        special_result = a_word;
      end else begin
        special_result = a_wins ? a_word : b_word;
      end
    end else if (a_nan || b_nan || (a_inf && b_inf && (op_a.sign != op_b.sign))) begin
      special_result = quiet_nan(fmt_i);
    end else if (a_inf) begin
      special_result = a_word;
    end else if (b_inf) begin
      special_result = b_word;
    end else begin
      special = 1'b0;
    end
  end

  // Stage 1 registers
  logic                         s1_valid_q;
  zam_fp_fmt_e                  s1_fmt_q;
  logic                         s1_special_q;
  logic        [ZAM_WORD_W-1:0] s1_special_result_q;
  logic        [     EXP_W-1:0] s1_exp_q;  // larger exponent
  logic        [     SIG_W-1:0] s1_big_q;
  logic        [     SIG_W-1:0] s1_small_q;
  logic                         s1_subtract_q;
  logic                         s1_reverse_q;  // equal exponents, old smaller
  logic                         s1_sign_q;
  logic                         s1_zero_sign_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_fmt_q <= fmt_i;
      s1_special_q <= special;
      s1_special_result_q <= special_result;
      s1_exp_q <= swap ? b_exp : a_exp;
      s1_big_q <= big_sig;
      s1_small_q <= {
        aligned[ALIGN_W-1:ALIGN_W-SIG_W+1], aligned[ALIGN_W-SIG_W] | (|aligned[ALIGN_W-SIG_W-1:0])
      };
      s1_subtract_q <= op_a.sign ^ op_b.sign;
      s1_reverse_q <= (a_exp == b_exp) && a_mag_less;
      s1_sign_q <= a_mag_less ? op_b.sign : op_a.sign;
      s1_zero_sign_q <= op_a.sign & op_b.sign;
    end
  end

  // STAGE 2: SIGNIFICAND ADD

  logic [SIG_W-1:0] minuend;
  logic [SIG_W-1:0] subtrahend;
  logic [SUM_W-1:0] sum;
  logic [SIG_W-1:0] limit_mask;

  assign minuend = s1_reverse_q ? s1_small_q : s1_big_q;
  assign subtrahend = s1_reverse_q ? s1_big_q : s1_small_q;
  assign sum = s1_subtract_q ? ({1'b0, minuend} - {1'b0, subtrahend}) :
      ({1'b0, s1_big_q} + {1'b0, s1_small_q});

  // A left shift stops at the minimum exponent. The marker bit sits where the
  // leading one lands after the largest allowed shift, so the count stops there.
  assign limit_mask = {1'b1, (SIG_W - 1)'(0)} >> (s1_exp_q - EXP_W'(1));

  // Stage 2 registers
  logic                         s2_valid_q;
  zam_fp_fmt_e                  s2_fmt_q;
  logic                         s2_special_q;
  logic        [ZAM_WORD_W-1:0] s2_special_result_q;
  logic        [     SUM_W-1:0] s2_sum_q;
  logic        [     SIG_W-1:0] s2_limit_mask_q;
  logic        [     EXP_W-1:0] s2_exp_q;
  logic        [     EXP_W-1:0] s2_exp_up_q;
  logic        [     EXP_W-1:0] s2_exp_down_q;
  logic                         s2_exp_above_min_q;
  logic                         s2_carry_overflow_q;  // a carry out reaches the top exponent
  logic                         s2_sign_q;
  logic                         s2_zero_sign_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_fmt_q            <= s1_fmt_q;
      s2_special_q        <= s1_special_q;
      s2_special_result_q <= s1_special_result_q;
      s2_sum_q            <= sum;
      s2_limit_mask_q     <= limit_mask;
      s2_exp_q            <= s1_exp_q;
      s2_exp_up_q         <= s1_exp_q + EXP_W'(1);
      s2_exp_down_q       <= s1_exp_q - EXP_W'(1);
      s2_exp_above_min_q  <= s1_exp_q != EXP_W'(1);
      s2_carry_overflow_q <= s1_exp_q == (exp_max(s1_fmt_q) - EXP_W'(1));
      s2_sign_q           <= s1_sign_q;
      s2_zero_sign_q      <= s1_zero_sign_q;
    end
  end

  // STAGE 3: NORMALIZE, ROUND AND PACK

  // Far path: a shift of at most one place, then rounding
  logic [SIG_W-2:0] far_fraction;  // hidden bit dropped, it is implied by far_exp
  logic [EXP_W-1:0] far_exp;
  logic             round_lsb;
  logic             round_guard;
  logic             round_sticky;
  logic             round_up;
  logic [MAG_W-1:0] round_step;
  logic [MAG_W-1:0] far_magnitude;

  always_comb begin
    if (s2_sum_q[SUM_W-1]) begin
      far_fraction = {s2_sum_q[SUM_W-2:2], s2_sum_q[1] | s2_sum_q[0]};
      far_exp = s2_exp_up_q;
    end else if (s2_sum_q[SUM_W-2]) begin
      far_fraction = s2_sum_q[SIG_W-2:0];
      far_exp = s2_exp_q;
    end else if (s2_exp_above_min_q) begin
      far_fraction = {s2_sum_q[SIG_W-3:0], 1'b0};
      far_exp = s2_exp_down_q;
    end else begin
      far_fraction = s2_sum_q[SIG_W-2:0];
      far_exp = s2_exp_down_q;
    end
  end

  always_comb begin
    unique case (s2_fmt_q)
      ZAM_FP32: begin
        round_lsb    = far_fraction[32];
        round_guard  = far_fraction[31];
        round_sticky = |far_fraction[30:0];
      end
      ZAM_FP16: begin
        round_lsb    = far_fraction[45];
        round_guard  = far_fraction[44];
        round_sticky = |far_fraction[43:0];
      end
      ZAM_BF16: begin
        round_lsb    = far_fraction[48];
        round_guard  = far_fraction[47];
        round_sticky = |far_fraction[46:0];
      end
      default: begin
        round_lsb    = far_fraction[3];
        round_guard  = far_fraction[2];
        round_sticky = |far_fraction[1:0];
      end
    endcase
  end

  // A carry out of the fraction steps the exponent, up to infinity
  assign round_up = round_guard && (round_lsb || round_sticky);
  assign round_step = round_up ? ulp(s2_fmt_q) : '0;
  assign far_magnitude = {far_exp, far_fraction[SIG_W-2:3]} + round_step;

  // Near path: cancellation leaves the sum exact, so no rounding follows
  logic [SIG_W-1:0] near_search;
  logic [SIG_W-1:0] near_reversed;
  logic [LZC_W-1:0] near_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic             near_found;  // the limit marker or the zero check covers an empty search
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SIG_W-1:0] near_sig;
  logic [EXP_W-1:0] near_exp;
  logic [MAG_W-1:0] near_magnitude;

  assign near_search = s2_sum_q[SIG_W-1:0] | s2_limit_mask_q;

  for (genvar index = 0; index < SIG_W; index++) begin : g_reverse
    assign near_reversed[index] = near_search[SIG_W-1-index];
  end

  zam_find_first #(
      .N(SIG_W)
  ) u_leading_one (
      .in_i   (near_reversed),
      .index_o(near_count),
      .found_o(near_found)
  );

  assign near_sig = s2_sum_q[SIG_W-1:0] << near_count;
  assign near_exp = near_sig[SIG_W-1] ? (s2_exp_q - EXP_W'(near_count)) : '0;
  assign near_magnitude = {near_exp, near_sig[SIG_W-2:3]};

  // Result select
  logic                  near;
  logic                  zero;
  logic                  overflow;
  logic [ZAM_WORD_W-1:0] result;

  assign near = s2_sum_q[SUM_W-1:SUM_W-3] == '0;
  assign zero = s2_sum_q == '0;
  assign overflow = s2_sum_q[SUM_W-1] && s2_carry_overflow_q;

  always_comb begin
    if (s2_special_q) begin
      result = s2_special_result_q;
    end else if (zero) begin
      result = pack(s2_zero_sign_q, '0, s2_fmt_q);
    end else if (overflow) begin
      result = pack(s2_sign_q, {exp_max(s2_fmt_q), FRAC_W'(0)}, s2_fmt_q);
    end else if (near) begin
      result = pack(s2_sign_q, near_magnitude, s2_fmt_q);
    end else begin
      result = pack(s2_sign_q, far_magnitude, s2_fmt_q);
    end
  end

  // Output registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      result_o <= result;
    end
  end

endmodule
