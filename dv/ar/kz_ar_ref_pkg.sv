// Reference arithmetic and collective model of the all-reduce engine

package kz_ar_ref_pkg;
  import kz_ar_pkg::*;

  localparam logic [31:0] Fp32CanonicalNan = 32'h7FC0_0000;
  localparam logic [15:0] Bf16CanonicalNan = 16'h7FC0;

  // Formats, as exponent and mantissa widths
  localparam int unsigned ExpBits = 8;
  localparam int unsigned Fp32ManBits = 23;
  localparam int unsigned Bf16ManBits = 7;

  function automatic int unsigned elem_bytes(input dtype_e dtype);
    return (dtype == TypeBf16) ? 2 : 4;
  endfunction

  function automatic logic [31:0] canonical_nan(input int unsigned man_bits);
    return ((32'd1 << ExpBits) - 1) << man_bits | 32'd1 << (man_bits - 1);
  endfunction

  function automatic bit float_is_nan(input logic [31:0] value, input int unsigned man_bits);
    logic [31:0] exponent = (value >> man_bits) & ((32'd1 << ExpBits) - 1);
    logic [31:0] mantissa = value & ((32'd1 << man_bits) - 1);
    return exponent == (32'd1 << ExpBits) - 1 && mantissa != 0;
  endfunction

  // IEEE 754 addition with round to nearest even, for any format with an 8-bit exponent that fits
  // in 32 bits. Operands and result sit in the low 1 + 8 + man_bits bits. Both significands get
  // man_bits + 4 extra low bits, so an aligned operand loses bits only when it is shifted further
  // than that, and then it folds into one sticky bit below the round position.
  function automatic logic [31:0] float_add(input logic [31:0] a, input logic [31:0] b,
                                            input int unsigned man_bits);
    int unsigned      sign_pos = ExpBits + man_bits;
    int unsigned      exp_max = (1 << ExpBits) - 1;
    int unsigned      extra = man_bits + 4;
    int unsigned      top = man_bits + extra;
    logic [31:0]      man_mask = (32'd1 << man_bits) - 1;
    bit               sign_a;
    bit               sign_b;
    int               exp_a;
    int               exp_b;
    longint unsigned  sig_a;
    longint unsigned  sig_b;
    longint unsigned  aligned;
    longint unsigned  magnitude;
    longint unsigned  keep;
    longint unsigned  rest;
    longint unsigned  half;
    bit               sign;
    int               exponent;
    int               distance;
    int               msb;

    sign_a = a[sign_pos];
    sign_b = b[sign_pos];
    exp_a  = int'((a >> man_bits) & exp_max);
    exp_b  = int'((b >> man_bits) & exp_max);
    sig_a  = 64'(a & man_mask);
    sig_b  = 64'(b & man_mask);

    // NaN and infinity
    if (float_is_nan(a, man_bits) || float_is_nan(b, man_bits)) return canonical_nan(man_bits);
    if (exp_a == exp_max && exp_b == exp_max) begin
      if (sign_a != sign_b) return canonical_nan(man_bits);
      return a;
    end
    if (exp_a == exp_max) return a;
    if (exp_b == exp_max) return b;

    // Hidden bit, subnormals at exponent 1
    if (exp_a == 0) exp_a = 1;
    else sig_a |= 64'd1 << man_bits;
    if (exp_b == 0) exp_b = 1;
    else sig_b |= 64'd1 << man_bits;

    // Larger magnitude first
    if (exp_b > exp_a || (exp_b == exp_a && sig_b > sig_a)) begin
      {sign_a, sign_b} = {sign_b, sign_a};
      {exp_a, exp_b}   = {exp_b, exp_a};
      {sig_a, sig_b}   = {sig_b, sig_a};
    end

    // Align with sticky
    sig_a <<= extra;
    sig_b <<= extra;
    distance = exp_a - exp_b;
    if (distance >= 64) begin
      aligned = (sig_b != 0) ? 64'd1 : 64'd0;
    end else begin
      aligned = sig_b >> distance;
      if ((aligned << distance) != sig_b) aligned |= 64'd1;
    end

    if (sign_a == sign_b) magnitude = sig_a + aligned;
    else magnitude = sig_a - aligned;
    sign = sign_a;

    // Exact zero is +0 unless both operands are -0
    if (magnitude == 0) return (sign_a && sign_b) ? 32'd1 << sign_pos : 32'd0;

    // Normalize, stopping at the subnormal exponent
    exponent = exp_a;
    msb = 63;
    while (!magnitude[msb]) msb--;
    if (msb > int'(top)) begin
      magnitude = (magnitude >> 1) | (magnitude & 64'd1);
      exponent++;
    end else begin
      while (msb < int'(top) && exponent > 1) begin
        magnitude <<= 1;
        exponent--;
        msb++;
      end
    end

    // Round to nearest even
    keep = magnitude >> extra;
    rest = magnitude & ((64'd1 << extra) - 1);
    half = 64'd1 << (extra - 1);
    if (rest > half || (rest == half && keep[0])) keep++;
    if ((keep >> (man_bits + 1)) != 0) begin
      keep >>= 1;
      exponent++;
    end

    if (exponent >= int'(exp_max)) return (32'(sign) << sign_pos) | (32'(exp_max) << man_bits);
    if (!keep[man_bits]) exponent = 0;
    return (32'(sign) << sign_pos) | (32'(exponent) << man_bits) | (32'(keep) & man_mask);
  endfunction

  // Maximum or minimum, bit-exact apart from NaNs and the sign of a zero pair
  function automatic logic [31:0] float_max_min(input logic [31:0] a, input logic [31:0] b,
                                                input int unsigned man_bits, input bit maximum);
    int unsigned sign_pos = ExpBits + man_bits;
    logic [31:0] magnitude_mask = (32'd1 << sign_pos) - 1;
    longint      key_a;
    longint      key_b;

    if (float_is_nan(a, man_bits) || float_is_nan(b, man_bits)) return canonical_nan(man_bits);
    if ((a & magnitude_mask) == 0 && (b & magnitude_mask) == 0) begin
      if (maximum) return (a[sign_pos] && b[sign_pos]) ? a : 32'd0;
      return (a[sign_pos] || b[sign_pos]) ? 32'd1 << sign_pos : 32'd0;
    end

    key_a = longint'(64'(a & magnitude_mask));
    key_b = longint'(64'(b & magnitude_mask));
    if (a[sign_pos]) key_a = -key_a;
    if (b[sign_pos]) key_b = -key_b;
    if (maximum) return (key_b > key_a) ? b : a;
    return (key_b < key_a) ? b : a;
  endfunction

  function automatic logic [31:0] fp32_add(input logic [31:0] a, input logic [31:0] b);
    return float_add(a, b, Fp32ManBits);
  endfunction

  function automatic logic [15:0] bf16_add(input logic [15:0] a, input logic [15:0] b);
    return 16'(float_add(32'(a), 32'(b), Bf16ManBits));
  endfunction

  // One element of a type, bf16 in the low half. The received operand is a, our own is b.
  function automatic logic [31:0] reduce_element(input dtype_e dtype, input op_e op,
                                                 input logic [31:0] a, input logic [31:0] b);
    int unsigned man_bits = (dtype == TypeBf16) ? Bf16ManBits : Fp32ManBits;
    if (dtype == TypeBf16) begin
      a = 32'(a[15:0]);
      b = 32'(b[15:0]);
    end

    unique case (dtype)
      TypeInt32: begin
        unique case (op)
          OpSum: return a + b;
          OpMax: return ($signed(b) > $signed(a)) ? b : a;
          OpMin: return ($signed(b) < $signed(a)) ? b : a;
          default: return 'x;
        endcase
      end
      TypeFp32, TypeBf16: begin
        unique case (op)
          OpSum: return float_add(a, b, man_bits);
          OpMax: return float_max_min(a, b, man_bits, 1'b1);
          OpMin: return float_max_min(a, b, man_bits, 1'b0);
          default: return 'x;
        endcase
      end
      default: return 'x;
    endcase
  endfunction

  // One 128-bit flit: four 32-bit lanes or eight bf16 lanes, lane i in the bits of byte offset
  // 4i (2i), little-endian. Gather phases pass a through.
  function automatic logic [127:0] reduce_flit(input dtype_e dtype, input op_e op, input bit pass,
                                               input logic [127:0] a, input logic [127:0] b);
    logic [127:0] result;
    if (pass) return a;
    if (dtype == TypeBf16) begin
      for (int lane = 0; lane < 8; lane++)
        result[16*lane+:16] = 16'(reduce_element(dtype, op, 32'(a[16*lane+:16]),
                                                 32'(b[16*lane+:16])));
    end else begin
      for (int lane = 0; lane < 4; lane++)
        result[32*lane+:32] = reduce_element(dtype, op, a[32*lane+:32], b[32*lane+:32]);
    end
    return result;
  endfunction

  `include "kz_ar_model.svh"

endpackage
