package tb_lb_fp_ref;
  import zam_pkg::*;

  // Format fields: exponent bits, fraction bits.
  function automatic int exp_bits(zam_fp_fmt_e fmt);
    unique case (fmt)
      ZAM_FP32: return 8;
      ZAM_FP16: return 5;
      ZAM_BF16: return 8;
      default:  return 11;
    endcase
  endfunction

  function automatic int frac_bits(zam_fp_fmt_e fmt);
    unique case (fmt)
      ZAM_FP32: return 23;
      ZAM_FP16: return 10;
      ZAM_BF16: return 7;
      default:  return 52;
    endcase
  endfunction

  function automatic logic [63:0] canonical_nan(zam_fp_fmt_e fmt);
    unique case (fmt)
      ZAM_FP32: return 64'h7fc0_0000;
      ZAM_FP16: return 64'h7e00;
      ZAM_BF16: return 64'h7fc0;
      default:  return 64'h7ff8_0000_0000_0000;
    endcase
  endfunction

  function automatic logic [63:0] width_mask(zam_fp_fmt_e fmt);
    int bits = 1 + exp_bits(fmt) + frac_bits(fmt);
    return (bits == 64) ? '1 : (64'd1 << bits) - 1;
  endfunction

  function automatic bit sign_of(logic [63:0] value, zam_fp_fmt_e fmt);
    return value[exp_bits(fmt)+frac_bits(fmt)];
  endfunction

  function automatic longint exponent_of(logic [63:0] value, zam_fp_fmt_e fmt);
    return longint'((value >> frac_bits(fmt)) & ((64'd1 << exp_bits(fmt)) - 1));
  endfunction

  function automatic logic [63:0] fraction_of(logic [63:0] value, zam_fp_fmt_e fmt);
    return value & ((64'd1 << frac_bits(fmt)) - 1);
  endfunction

  function automatic bit is_nan(logic [63:0] value, zam_fp_fmt_e fmt);
    return exponent_of(value, fmt) == (64'd1 << exp_bits(fmt)) - 1 && fraction_of(value, fmt) != 0;
  endfunction

  function automatic bit is_inf(logic [63:0] value, zam_fp_fmt_e fmt);
    return exponent_of(value, fmt) == (64'd1 << exp_bits(fmt)) - 1 && fraction_of(value, fmt) == 0;
  endfunction

  function automatic real power_of_two(int exponent);
    return $bitstoreal({1'b0, 11'(1023 + exponent), 52'd0});
  endfunction

  // Finite values of every format are exact in binary64.
  function automatic real to_real(logic [63:0] value, zam_fp_fmt_e fmt);
    int bias;
    real magnitude;
    longint exponent;
    logic [63:0] fraction;
    if (fmt == ZAM_FP64) return $bitstoreal(value);
    bias = (1 << (exp_bits(fmt) - 1)) - 1;
    exponent = exponent_of(value, fmt);
    fraction = fraction_of(value, fmt);
    if (exponent == 0) begin
      magnitude = real'(fraction) * power_of_two(1 - bias - frac_bits(fmt));
    end else begin
      magnitude = real'(fraction | (64'd1 << frac_bits(fmt))) *
          power_of_two(int'(exponent) - bias - frac_bits(fmt));
    end
    return sign_of(value, fmt) ? -magnitude : magnitude;
  endfunction

  // Round a binary64 value to the format, nearest even. The sum of two values
  // of a narrower format rounded to binary64 first and then to the format is
  // correctly rounded, because binary64 has more than twice their precision
  // plus two bits.
  function automatic logic [63:0] round_to(real value, zam_fp_fmt_e fmt);
    logic [63:0] bits;
    logic sign;
    int field;
    logic [52:0] significand;
    int exponent;
    int bias;
    int minimum;
    int shift;
    longint biased;
    logic [63:0] kept;
    logic [63:0] rest;
    logic [63:0] half;
    logic [63:0] magnitude;
    logic [63:0] infinity;
    int ebits;
    int fbits;

    ebits = exp_bits(fmt);
    fbits = frac_bits(fmt);
    bits = $realtobits(value);
    sign = bits[63];
    field = int'(bits[62:52]);
    infinity = ((64'd1 << ebits) - 1) << fbits;

    if (field == 2047) begin
      if (bits[51:0] != 0) return canonical_nan(fmt);
      return (64'(sign) << (ebits + fbits)) | infinity;
    end
    if (field == 0 && bits[51:0] == 0) return 64'(sign) << (ebits + fbits);

    if (field == 0) begin
      exponent = -1022;
      significand = {1'b0, bits[51:0]};
    end else begin
      exponent = field - 1023;
      significand = {1'b1, bits[51:0]};
    end
    bias = (1 << (ebits - 1)) - 1;
    minimum = 1 - bias;
    if (exponent < minimum) begin
      shift  = 52 - fbits + (minimum - exponent);
      biased = 0;
    end else begin
      shift  = 52 - fbits;
      biased = exponent + bias;
    end
    if (biased >= (1 << ebits) - 1) return (64'(sign) << (ebits + fbits)) | infinity;
    if (shift > 60) return 64'(sign) << (ebits + fbits);

    // The kept significand carries its own leading bit, so a binary64
    // subnormal stays subnormal in FP64 and a rounding carry moves into the
    // exponent by itself.
    kept = 64'(significand) >> shift;
    rest = 64'(significand) & ((64'd1 << shift) - 1);
    half = (shift == 0) ? 64'd0 : 64'd1 << (shift - 1);
    if (biased == 0) magnitude = kept;
    else magnitude = (64'(biased - 1) << fbits) + kept;
    if (shift > 0 && (rest > half || (rest == half && kept[0]))) magnitude = magnitude + 1;
    if (magnitude >= infinity) magnitude = infinity;
    return (64'(sign) << (ebits + fbits)) | magnitude;
  endfunction

  function automatic logic [63:0] fadd(logic [63:0] a, logic [63:0] b, zam_fp_fmt_e fmt);
    if (is_nan(a, fmt) || is_nan(b, fmt)) return canonical_nan(fmt);
    if (is_inf(a, fmt) && is_inf(b, fmt) && sign_of(a, fmt) != sign_of(b, fmt)) begin
      return canonical_nan(fmt);
    end
    if (is_inf(a, fmt)) return a;
    if (is_inf(b, fmt)) return b;
    return round_to(to_real(a, fmt) + to_real(b, fmt), fmt);
  endfunction

  // minimumNumber and maximumNumber, with -0 below +0.
  function automatic logic [63:0] fminmax(logic [63:0] a, logic [63:0] b, zam_fp_fmt_e fmt,
                                          bit maximum);
    real x;
    real y;
    bit  a_first;
    if (is_nan(a, fmt) && is_nan(b, fmt)) return canonical_nan(fmt);
    if (is_nan(a, fmt)) return b;
    if (is_nan(b, fmt)) return a;
    x = to_real(a, fmt);
    y = to_real(b, fmt);
    if (x == y) begin
      if (sign_of(a, fmt) == sign_of(b, fmt)) return a;
      a_first = sign_of(a, fmt);  // a is -0
    end else begin
      a_first = x < y;
    end
    return (a_first ^ maximum) ? a : b;
  endfunction

  function automatic logic [63:0] compute(zam_fp_op_e op, zam_fp_fmt_e fmt, logic [63:0] old_value,
                                          logic [63:0] operand);
    logic [63:0] a;
    logic [63:0] b;
    a = old_value & width_mask(fmt);
    b = operand & width_mask(fmt);
    unique case (op)
      ZAM_FMIN: return fminmax(a, b, fmt, 1'b0);
      ZAM_FMAX: return fminmax(a, b, fmt, 1'b1);
      default:  return fadd(a, b, fmt);
    endcase
  endfunction

endpackage
