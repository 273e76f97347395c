// Reference arithmetic against the simulator's floating point, and the collective model
module tb_ar_ref;
  import kz_ar_pkg::*;
  import kz_ar_ref_pkg::*;

  localparam int unsigned Fp32Pairs = 300000;
  localparam int unsigned Bf16Pairs = 200000;
  localparam int unsigned Int32Pairs = 20000;

  int unsigned checks;
  int unsigned errors;
  int unsigned skipped;
  bit          keeps_subnormals;

  logic [31:0] fp32_specials[$] = '{
      32'h0000_0000, 32'h8000_0000, 32'h0000_0001, 32'h8000_0001, 32'h0000_0002, 32'h0040_0000,
      32'h007F_FFFF, 32'h807F_FFFF, 32'h0080_0000, 32'h8080_0000, 32'h0080_0001, 32'h0100_0000,
      32'h7F7F_FFFF, 32'hFF7F_FFFF, 32'h7F7F_FFFE, 32'h7F00_0000, 32'h7F80_0000, 32'hFF80_0000,
      32'h7FC0_0000, 32'hFFC0_0000, 32'h7FC0_0001, 32'hFFE1_2345, 32'h7F80_0001, 32'h7FA0_0000,
      32'hFF80_0F0F, 32'h3F80_0000, 32'hBF80_0000, 32'h3F80_0001, 32'h3FFF_FFFF, 32'h3380_0000,
      32'h3400_0000, 32'h33C0_0000, 32'h4B00_0000, 32'h4B7F_FFFF, 32'h3F7F_FFFF, 32'hBF7F_FFFF
  };

  function automatic bit is_subnormal(input logic [31:0] value);
    return value[30:23] == 8'd0 && value[22:0] != 0;
  endfunction

  function automatic logic [31:0] fp32_canonical(input logic [31:0] value);
    return float_is_nan(value, Fp32ManBits) ? Fp32CanonicalNan : value;
  endfunction

  // Exact value of a float as a double
  function automatic real to_real(input logic [31:0] value, input int unsigned man_bits);
    int unsigned sign_pos = ExpBits + man_bits;
    bit          sign = value[sign_pos];
    int          exponent = int'((value >> man_bits) & 32'hFF);
    logic [31:0] man_mask = (32'd1 << man_bits) - 1;
    longint      mantissa = longint'(64'(value & man_mask));
    logic [63:0] bits;
    if (exponent == 255) begin
      bits = (mantissa != 0) ? 64'h7FF8_0000_0000_0000 : 64'h7FF0_0000_0000_0000;
      return $bitstoreal(bits | 64'(sign) << 63);
    end
    if (exponent == 0 && mantissa == 0) return $bitstoreal(64'(sign) << 63);
    if (exponent == 0) begin
      exponent = 1;
      while (mantissa < (longint'(1) << man_bits)) begin
        mantissa <<= 1;
        exponent--;
      end
    end
    mantissa &= (longint'(1) << man_bits) - 1;
    bits = {sign, 11'(exponent + 1023 - 127), 52'(mantissa << (52 - man_bits))};
    return $bitstoreal(bits);
  endfunction

  function automatic real distance(input real x, input real y);
    return (x > y) ? x - y : y - x;
  endfunction

  // Whether a float result is the double sum rounded to nearest even. The value past the largest
  // finite one is 2^128, so overflow follows the same rule.
  function automatic bit rounds_to(input logic [31:0] result, input real sum,
                                   input int unsigned man_bits);
    int unsigned sign_pos = ExpBits + man_bits;
    logic [31:0] magnitude = result & ((32'd1 << sign_pos) - 1);
    logic [31:0] infinity = 32'hFF << man_bits;
    logic [63:0] sum_bits = $realtobits(sum);
    real         value;
    real         up;
    real         down;
    if (sum_bits[62:52] == 11'h7FF && sum_bits[51:0] != 0) return result == canonical_nan(man_bits);
    if (sum_bits[62:52] == 11'h7FF) return result == (infinity | 32'(sum_bits[63]) << sign_pos);
    if (sum == 0.0) return result == 32'(sum_bits[63]) << sign_pos;
    if (magnitude == 0 || magnitude > infinity) return 0;
    if (result[sign_pos] != sum_bits[63]) return 0;

    value = (magnitude == infinity) ? 2.0 ** 128 : to_real(magnitude, man_bits);
    down  = to_real(magnitude - 1, man_bits);
    up    = (magnitude + 1 >= infinity) ? 2.0 ** 128 : to_real(magnitude + 1, man_bits);
    sum   = (sum < 0.0) ? -sum : sum;
    if (distance(sum, value) > distance(sum, down)) return 0;
    if (magnitude != infinity && distance(sum, value) > distance(sum, up)) return 0;
    if (distance(sum, value) == distance(sum, down) && magnitude[0] && magnitude != infinity)
      return 0;
    if (distance(sum, value) == distance(sum, up) && magnitude[0]) return 0;
    return 1;
  endfunction

  // Simulator max/min, with NaN and zero pairs settled by the rules first
  function automatic logic [31:0] double_max_min(input logic [31:0] a, input logic [31:0] b,
                                                 input int unsigned man_bits, input bit maximum);
    int unsigned sign_pos = ExpBits + man_bits;
    real         x = to_real(a, man_bits);
    real         y = to_real(b, man_bits);
    if (float_is_nan(a, man_bits) || float_is_nan(b, man_bits)) return canonical_nan(man_bits);
    if (x == 0.0 && y == 0.0) begin
      if (maximum) return (a[sign_pos] && b[sign_pos]) ? a : 32'd0;
      return (a[sign_pos] || b[sign_pos]) ? 32'd1 << sign_pos : 32'd0;
    end
    if (maximum) return (y > x) ? b : a;
    return (y < x) ? b : a;
  endfunction

`ifndef VERILATOR
  // Verilator has no single precision: its shortreal is a double, and $bitstoshortreal reads
  // the 32 bits as the low half of a double, so this comparison runs in the team simulator only
  function automatic logic [31:0] sim_add(input logic [31:0] a, input logic [31:0] b);
    shortreal x = $bitstoshortreal(a);
    shortreal y = $bitstoshortreal(b);
    shortreal z = x + y;
    return fp32_canonical($shortrealtobits(z));
  endfunction

  function automatic logic [31:0] sim_max_min(input logic [31:0] a, input logic [31:0] b,
                                              input bit maximum);
    shortreal x = $bitstoshortreal(a);
    shortreal y = $bitstoshortreal(b);
    if (float_is_nan(a, Fp32ManBits) || float_is_nan(b, Fp32ManBits)) return Fp32CanonicalNan;
    if (a[30:0] == 0 && b[30:0] == 0) begin
      if (maximum) return (a[31] && b[31]) ? 32'h8000_0000 : 32'h0;
      return (a[31] || b[31]) ? 32'h8000_0000 : 32'h0;
    end
    if (maximum) return (y > x) ? b : a;
    return (y < x) ? b : a;
  endfunction
`endif

  // fp32 to bf16, round to nearest even on the bit pattern
  function automatic logic [15:0] to_bf16(input logic [31:0] value);
    logic [32:0] rounded;
    if (float_is_nan(value, Fp32ManBits)) return Bf16CanonicalNan;
    rounded = {1'b0, value} + 33'h7FFF + 33'(value[16]);
    return rounded[31:16];
  endfunction

  task automatic report(input string what, input logic [31:0] a, input logic [31:0] b,
                        input logic [31:0] seen, input logic [31:0] expected);
    errors++;
    if (errors <= 30) $error("%s a %h b %h: reference %h, expected %h", what, a, b, seen, expected);
  endtask

  task automatic report_sum(input string what, input logic [31:0] a, input logic [31:0] b,
                            input logic [31:0] seen, input real sum);
    errors++;
    if (errors <= 30) $error("%s a %h b %h: reference %h, double sum %g", what, a, b, seen, sum);
  endtask

  // Operand pairs
  function automatic logic [31:0] random_exponent(input logic [31:0] value, input int low,
                                                  input int high);
    int exponent = int'(value[30:23]) + low + int'($urandom_range(high - low));
    if (exponent < 0) exponent = 0;
    if (exponent > 254) exponent = 254;
    value[30:23] = 8'(exponent);
    return value;
  endfunction

  function automatic logic [63:0] fp32_pair();
    logic [31:0] a = $urandom;
    logic [31:0] b = $urandom;
    unique case ($urandom_range(9))
      0: begin
        a = fp32_specials[$urandom_range(fp32_specials.size() - 1)];
        b = fp32_specials[$urandom_range(fp32_specials.size() - 1)];
      end
      1: a = fp32_specials[$urandom_range(fp32_specials.size() - 1)];
      2: ;
      // close exponents
      3: b = random_exponent(a, -26, 26) ^ (32'($urandom_range(1)) << 31);
      // cancellation to zero and to small values
      4: begin
        b = a ^ 32'h8000_0000;
        if ($urandom_range(1) != 0) b = b + 32'($urandom_range(3)) - 32'd1;
      end
      // ties: b is half an ulp of a, or an odd multiple of it
      5: begin
        a[30:23] = 8'($urandom_range(254, 30));
        b = {1'($urandom), a[30:23] - 8'd24, 23'd0};
        if ($urandom_range(1) != 0) b[22:21] = 2'b10;
      end
      // subnormals
      6: begin
        a[30:23] = 8'd0;
        b[30:23] = 8'($urandom_range(1));
      end
      // near overflow
      7: begin
        a[30:23] = 8'($urandom_range(254, 250));
        b[30:23] = 8'($urandom_range(254, 250));
      end
      // carries into the exponent
      8: begin
        a[22:0] = 23'h7F_FFFF ^ 23'($urandom_range(3));
        b = random_exponent({a[31], a[30:23], 23'd0}, -25, -20);
      end
      default: begin
        a[30:23] = 8'($urandom_range(2));
        b = random_exponent(a, -2, 2);
      end
    endcase
    return {a, b};
  endfunction

  // Subnormal behaviour of the simulator's shortreal
  task automatic probe_simulator();
`ifdef VERILATOR
    keeps_subnormals = 1'b0;
    $display("Verilator has no single precision: sums are checked against double precision only");
`else
    logic [31:0] round_trip = $shortrealtobits($bitstoshortreal(32'h0000_0001));
    logic [31:0] tiny_sum = sim_add(32'h0000_0001, 32'h0000_0001);
    logic [31:0] to_subnormal = sim_add(32'h0080_0000, 32'h8000_0001);
    keeps_subnormals = round_trip == 32'h1 && tiny_sum == 32'h2 && to_subnormal == 32'h007F_FFFF;
    $display("shortreal: 0x00000001 reads back %h, 2^-149 + 2^-149 = %h, 2^-126 - 2^-149 = %h",
             round_trip, tiny_sum, to_subnormal);
    if (keeps_subnormals) $display("shortreal keeps subnormals");
    else $display("shortreal flushes subnormals: pairs with a subnormal are left out of its check");
`endif
  endtask

  // Against double precision in every simulator, and shortreal where it is single precision
  task automatic check_fp32();
    logic [63:0] pair;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] ours;
    logic [31:0] ours_max;
    logic [31:0] ours_min;
    for (int unsigned n = 0; n < Fp32Pairs; n++) begin
      pair = fp32_pair();
      a = pair[63:32];
      b = pair[31:0];
      ours = fp32_add(a, b);
      ours_max = reduce_element(TypeFp32, OpMax, a, b);
      ours_min = reduce_element(TypeFp32, OpMin, a, b);

      checks += 3;
      if (!rounds_to(ours, to_real(a, Fp32ManBits) + to_real(b, Fp32ManBits), Fp32ManBits))
        report_sum("fp32 sum", a, b, ours, to_real(a, Fp32ManBits) + to_real(b, Fp32ManBits));
      if (ours_max !== double_max_min(a, b, Fp32ManBits, 1'b1))
        report("fp32 max, double", a, b, ours_max, double_max_min(a, b, Fp32ManBits, 1'b1));
      if (ours_min !== double_max_min(a, b, Fp32ManBits, 1'b0))
        report("fp32 min, double", a, b, ours_min, double_max_min(a, b, Fp32ManBits, 1'b0));

`ifndef VERILATOR
      if (!keeps_subnormals && (is_subnormal(a) || is_subnormal(b) || is_subnormal(ours))) begin
        skipped++;
        continue;
      end
      checks += 3;
      if (ours !== sim_add(a, b)) report("fp32 sum", a, b, ours, sim_add(a, b));
      if (ours_max !== sim_max_min(a, b, 1'b1)) report("fp32 max", a, b, ours_max, sim_max_min(a, b, 1'b1));
      if (ours_min !== sim_max_min(a, b, 1'b0)) report("fp32 min", a, b, ours_min, sim_max_min(a, b, 1'b0));
`endif
    end
  endtask

  task automatic check_bf16();
    logic [63:0] pair;
    logic [15:0] a;
    logic [15:0] b;
    logic [15:0] ours;
    logic [15:0] ours_max;
    logic [15:0] ours_min;
    logic [31:0] wide_sum;
    for (int unsigned n = 0; n < Bf16Pairs; n++) begin
      pair = fp32_pair();
      a = pair[63:48];
      b = pair[31:16];
      // bf16 ties sit 8 exponents below
      if ($urandom_range(7) == 0) begin
        a[14:7] = 8'($urandom_range(254, 12));
        b = {1'($urandom), a[14:7] - 8'd8, 7'($urandom_range(1) << 6)};
      end
      ours = bf16_add(a, b);
      ours_max = 16'(reduce_element(TypeBf16, OpMax, 32'(a), 32'(b)));
      ours_min = 16'(reduce_element(TypeBf16, OpMin, 32'(a), 32'(b)));

      checks += 3;
      if (!rounds_to(32'(ours), to_real(32'(a), Bf16ManBits) + to_real(32'(b), Bf16ManBits),
                     Bf16ManBits))
        report_sum("bf16 sum", 32'(a), 32'(b), 32'(ours),
                   to_real(32'(a), Bf16ManBits) + to_real(32'(b), Bf16ManBits));
      if (32'(ours_max) !== double_max_min(32'(a), 32'(b), Bf16ManBits, 1'b1))
        report("bf16 max, double", 32'(a), 32'(b), 32'(ours_max),
               double_max_min(32'(a), 32'(b), Bf16ManBits, 1'b1));
      if (32'(ours_min) !== double_max_min(32'(a), 32'(b), Bf16ManBits, 1'b0))
        report("bf16 min, double", 32'(a), 32'(b), 32'(ours_min),
               double_max_min(32'(a), 32'(b), Bf16ManBits, 1'b0));

`ifndef VERILATOR
      wide_sum = sim_add({a, 16'd0}, {b, 16'd0});
      if (!keeps_subnormals && (is_subnormal({a, 16'd0}) || is_subnormal({b, 16'd0}) ||
                                is_subnormal(wide_sum) || is_subnormal({ours, 16'd0}))) begin
        skipped++;
        continue;
      end
      checks += 3;
      if (ours !== to_bf16(wide_sum)) report("bf16 sum", 32'(a), 32'(b), 32'(ours), 32'(to_bf16(wide_sum)));
      if (ours_max !== sim_max_min({a, 16'd0}, {b, 16'd0}, 1'b1) >> 16)
        report("bf16 max", 32'(a), 32'(b), 32'(ours_max), sim_max_min({a, 16'd0}, {b, 16'd0}, 1'b1) >> 16);
      if (ours_min !== sim_max_min({a, 16'd0}, {b, 16'd0}, 1'b0) >> 16)
        report("bf16 min", 32'(a), 32'(b), 32'(ours_min), sim_max_min({a, 16'd0}, {b, 16'd0}, 1'b0) >> 16);
`endif
    end
  endtask

  // Every bf16 value against a set of second operands
  task automatic sweep_bf16();
    logic [15:0] partners[$] = '{
        'h0000, 'h8000, 'h0001, 'h8001, 'h007F, 'h807F, 'h0080, 'h8080, 'h7F7F, 'hFF7F, 'h7F80,
        'hFF80, 'h7FC0, 'hFF81, 'h3F80, 'hBF80, 'h3B80, 'hBB80, 'h3C00, 'h3F81, 'h4000, 'hC000
    };
    logic [15:0] ours;
    logic [15:0] a;
`ifdef VERILATOR
    int unsigned stride = 7;
`else
    int unsigned stride = 1;
`endif
    repeat (10) partners.push_back(16'($urandom));
    for (int unsigned value = 0; value < 65536; value += stride) begin
      a = 16'(value);
      foreach (partners[i]) begin
        ours = bf16_add(a, partners[i]);
        checks++;
        if (!rounds_to(32'(ours), to_real(32'(a), Bf16ManBits) +
                       to_real(32'(partners[i]), Bf16ManBits), Bf16ManBits))
          report_sum("bf16 sweep", 32'(a), 32'(partners[i]), 32'(ours),
                     to_real(32'(a), Bf16ManBits) + to_real(32'(partners[i]), Bf16ManBits));
`ifndef VERILATOR
        checks++;
        if (ours !== to_bf16(sim_add({a, 16'd0}, {partners[i], 16'd0})))
          report("bf16 sweep", 32'(a), 32'(partners[i]), 32'(ours),
                 32'(to_bf16(sim_add({a, 16'd0}, {partners[i], 16'd0}))));
`endif
      end
    end
  endtask

  task automatic check_int32();
    int a;
    int b;
    int extremes[5] = '{32'h8000_0000, 32'h7FFF_FFFF, 0, -1, 1};
    for (int unsigned n = 0; n < Int32Pairs; n++) begin
      a = (n % 4 == 0) ? extremes[$urandom_range(4)] : $urandom;
      b = (n % 3 == 0) ? extremes[$urandom_range(4)] : $urandom;
      checks += 3;
      if (reduce_element(TypeInt32, OpSum, a, b) !== 32'(a + b))
        report("int32 sum", a, b, reduce_element(TypeInt32, OpSum, a, b), a + b);
      if (reduce_element(TypeInt32, OpMax, a, b) !== 32'((a > b) ? a : b))
        report("int32 max", a, b, reduce_element(TypeInt32, OpMax, a, b), (a > b) ? a : b);
      if (reduce_element(TypeInt32, OpMin, a, b) !== 32'((a < b) ? a : b))
        report("int32 min", a, b, reduce_element(TypeInt32, OpMin, a, b), (a < b) ? a : b);
    end
  endtask

  // Cases written out from the rules, independent of the simulator
  task automatic check_fixed(input string what, input dtype_e dtype, input op_e op,
                             input logic [31:0] a, input logic [31:0] b,
                             input logic [31:0] expected);
    logic [31:0] seen = reduce_element(dtype, op, a, b);
    checks++;
    if (seen !== expected) report(what, a, b, seen, expected);
  endtask

  task automatic check_rules();
    check_fixed("-0 + -0", TypeFp32, OpSum, 32'h8000_0000, 32'h8000_0000, 32'h8000_0000);
    check_fixed("+0 + -0", TypeFp32, OpSum, 32'h0000_0000, 32'h8000_0000, 32'h0000_0000);
    check_fixed("x - x", TypeFp32, OpSum, 32'hC1A0_0000, 32'h41A0_0000, 32'h0000_0000);
    check_fixed("inf - inf", TypeFp32, OpSum, 32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000);
    check_fixed("sNaN + 1", TypeFp32, OpSum, 32'hFF80_0001, 32'h3F80_0000, 32'h7FC0_0000);
    check_fixed("overflow", TypeFp32, OpSum, 32'h7F7F_FFFF, 32'h7380_0000, 32'h7F80_0000);
    check_fixed("below half ulp", TypeFp32, OpSum, 32'h7F7F_FFFF, 32'h72FF_FFFF, 32'h7F7F_FFFF);
    check_fixed("tie to even down", TypeFp32, OpSum, 32'h3F80_0000, 32'h3380_0000, 32'h3F80_0000);
    check_fixed("tie to even up", TypeFp32, OpSum, 32'h3F80_0001, 32'h3380_0000, 32'h3F80_0002);
    check_fixed("subnormal sum", TypeFp32, OpSum, 32'h0040_0000, 32'h0040_0000, 32'h0080_0000);
    check_fixed("to subnormal", TypeFp32, OpSum, 32'h0080_0001, 32'h8080_0000, 32'h0000_0001);
    check_fixed("max zeros", TypeFp32, OpMax, 32'h8000_0000, 32'h0000_0000, 32'h0000_0000);
    check_fixed("min zeros", TypeFp32, OpMin, 32'h0000_0000, 32'h8000_0000, 32'h8000_0000);
    check_fixed("max NaN", TypeFp32, OpMax, 32'h7FC0_0001, 32'h3F80_0000, 32'h7FC0_0000);
    check_fixed("min subnormal", TypeFp32, OpMin, 32'h0000_0003, 32'h0000_0002, 32'h0000_0002);
    check_fixed("bf16 -0 + -0", TypeBf16, OpSum, 32'h8000, 32'h8000, 32'h8000);
    check_fixed("bf16 tie down", TypeBf16, OpSum, 32'h3F80, 32'h3B80, 32'h3F80);
    check_fixed("bf16 tie up", TypeBf16, OpSum, 32'h3F81, 32'h3B80, 32'h3F82);
    check_fixed("bf16 carry", TypeBf16, OpSum, 32'h3FFF, 32'h3C00, 32'h4000);
    check_fixed("bf16 overflow", TypeBf16, OpSum, 32'h7F7F, 32'h7B80, 32'h7F80);
    check_fixed("bf16 inf - inf", TypeBf16, OpSum, 32'hFF80, 32'h7F80, 32'h7FC0);
    check_fixed("bf16 NaN", TypeBf16, OpMin, 32'h0001, 32'hFF81, 32'h7FC0);
    check_fixed("bf16 subnormal", TypeBf16, OpSum, 32'h0001, 32'h807F, 32'h807E);
    check_fixed("int32 wrap", TypeInt32, OpSum, 32'h7FFF_FFFF, 32'h0000_0001, 32'h8000_0000);
    check_fixed("int32 max", TypeInt32, OpMax, 32'h8000_0000, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    check_fixed("int32 min", TypeInt32, OpMin, 32'h7FFF_FFFF, 32'h8000_0000, 32'h8000_0000);
  endtask

  // Lane order of a flit
  task automatic check_lanes();
    logic [127:0] a = 128'h4000_0000_3F80_0000_0000_0001_FFFF_FFFF;
    logic [127:0] b = 128'h3F80_0000_3F80_0000_0000_0002_0000_0001;
    logic [127:0] expected_int = 128'h7F80_0000_7F00_0000_0000_0003_0000_0000;
    logic [127:0] expected_fp = 128'h4040_0000_4000_0000_0000_0003_7FC0_0000;
    logic [127:0] expected_bf16 = 128'h4040_0000_4000_0000_0000_0003_7FC0_7FC0;
    checks += 4;
    if (reduce_flit(TypeInt32, OpSum, 1'b0, a, b) !== expected_int) begin
      errors++;
      $error("int32 flit %h", reduce_flit(TypeInt32, OpSum, 1'b0, a, b));
    end
    if (reduce_flit(TypeFp32, OpSum, 1'b0, a, b) !== expected_fp) begin
      errors++;
      $error("fp32 flit %h", reduce_flit(TypeFp32, OpSum, 1'b0, a, b));
    end
    if (reduce_flit(TypeBf16, OpSum, 1'b0, a, b) !== expected_bf16) begin
      errors++;
      $error("bf16 flit %h", reduce_flit(TypeBf16, OpSum, 1'b0, a, b));
    end
    if (reduce_flit(TypeBf16, OpMax, 1'b1, a, b) !== a) begin
      errors++;
      $error("pass flit %h", reduce_flit(TypeBf16, OpMax, 1'b1, a, b));
    end
  endtask


  // Collective model
  function automatic kz_ar_bytes_t pack(input logic [31:0] values[$], input int unsigned size);
    kz_ar_bytes_t bytes = new[values.size() * size];
    foreach (values[n]) for (int unsigned i = 0; i < size; i++) bytes[n*size+i] = values[n][8*i+:8];
    return bytes;
  endfunction

  function automatic logic [31:0] element(input kz_ar_bytes_t bytes, input int unsigned index,
                                          input int unsigned size);
    logic [31:0] value = '0;
    for (int unsigned i = 0; i < size; i++) value[8*i+:8] = bytes[index*size+i];
    return value;
  endfunction

  task automatic model_check(input string what, input kz_ar_model model, input int unsigned rank,
                             input logic [31:0] expected[$], input int unsigned size);
    kz_ar_bytes_t seen = model.result(rank);
    checks++;
    if (seen.size() != expected.size() * size) begin
      errors++;
      $error("%s: rank %0d has %0d bytes, expected %0d", what, rank, seen.size(),
             expected.size() * size);
      return;
    end
    foreach (expected[n]) begin
      if (element(seen, n, size) !== expected[n]) begin
        errors++;
        $error("%s: rank %0d element %0d is %h, expected %h", what, rank, n,
               element(seen, n, size), expected[n]);
      end
    end
  endtask

  task automatic plan_check(input string what, input kz_ar_model model, input int unsigned rank,
                            input phase_e phase, input int unsigned send_total,
                            input int unsigned recv_total);
    kz_ar_plan_t phases = model.plan(rank);
    int          found[$] = phases.find_index(entry) with (entry.phase == phase);
    checks++;
    if (found.size() != 1 || phases[found[0]].send_total != send_total ||
        phases[found[0]].recv_total != recv_total) begin
      errors++;
      $error("%s: rank %0d phase %s not planned with %0d sends and %0d receives", what, rank,
             phase.name(), send_total, recv_total);
    end
  endtask

  // Ring of 2, one piece: chunk 1 is empty, so rank 1 sums and rank 0 only gathers
  task automatic model_ring2();
    kz_ar_model model = new(2, 1, 1);
    model.set_input(0, pack('{1, 2, 3, 32'h7FFF_FFFF, -5}, 4));
    model.set_input(1, pack('{10, 20, 30, 1, -7}, 4));
    model.run(TypeInt32, OpSum, 5);
    model_check("ring of 2", model, 0, '{11, 22, 33, 32'h8000_0000, -12}, 4);
    model_check("ring of 2", model, 1, '{11, 22, 33, 32'h8000_0000, -12}, 4);
    plan_check("ring of 2", model, 0, PhaseRsX, 1, 0);
    plan_check("ring of 2", model, 1, PhaseRsX, 0, 1);
    plan_check("ring of 2", model, 0, PhaseAgX, 0, 1);
    plan_check("ring of 2", model, 1, PhaseAgX, 1, 0);
  endtask

  // Ring of 3 along Z: the piece goes rank 0, 1, 2 in reduce-scatter and 2, 0, 1 in all-gather
  task automatic model_ring3();
    kz_ar_model  model = new(1, 1, 3);
    logic [31:0] sums[$] = '{100, 32'h8000_00C9, 32'h8000_012F, 411, 505};
    model.set_input(0, pack('{1, 2, 3, 4, 5}, 4));
    model.set_input(1, pack('{100, 200, 300, 400, 500}, 4));
    model.set_input(2, pack('{-1, 32'h7FFF_FFFF, 32'h8000_0000, 7, 0}, 4));
    model.run(TypeInt32, OpSum, 5, 1'b1);
    for (int unsigned rank = 0; rank < 3; rank++) model_check("ring of 3", model, rank, sums, 4);
    plan_check("ring of 3", model, 0, PhaseRsZ, 1, 0);
    plan_check("ring of 3", model, 1, PhaseRsZ, 1, 1);
    plan_check("ring of 3", model, 2, PhaseRsZ, 0, 1);
    plan_check("ring of 3", model, 2, PhaseAgZ, 1, 0);
    plan_check("ring of 3", model, 0, PhaseAgZ, 1, 1);
    plan_check("ring of 3", model, 1, PhaseAgZ, 0, 1);

    // Ring order of fp32: (1 + 2^-24) + 2^-24 stays 1, 1 + (2^-24 + 2^-24) would not
    model = new(1, 1, 3);
    model.set_input(0, pack('{32'h3F80_0000, 32'h3380_0000}, 4));
    model.set_input(1, pack('{32'h3380_0000, 32'h3380_0000}, 4));
    model.set_input(2, pack('{32'h3380_0000, 32'h3F80_0000}, 4));
    model.run(TypeFp32, OpSum, 2);
    model_check("ring of 3 fp32", model, 0, '{32'h3F80_0000, 32'h3F80_0001}, 4);
    model_check("ring of 3 fp32", model, 2, '{32'h3F80_0000, 32'h3F80_0001}, 4);
  endtask

  task automatic model_copy();
    kz_ar_model  model = new(1, 1, 1);
    logic [31:0] values[$] = '{32'hDEAD_BEEF, 0, 32'h8000_0000, 7, 32'hFFFF_FFFF};
    model.set_input(0, pack(values, 4));
    model.run(TypeInt32, OpMax, 5);
    model_check("copy", model, 0, values, 4);
    model.run(TypeInt32, OpMax, 5, 1'b1);
    model_check("copy in place", model, 0, values, 4);
    checks++;
    if (model.plan(0).size() != 0) begin
      errors++;
      $error("copy: phases planned");
    end
  endtask

  // 2x2x1 bf16: X pairs first, then Y, so ties that round down one at a time add up to one ulp
  task automatic model_grid_bf16();
    kz_ar_model  model = new(2, 2, 1);
    logic [31:0] sums[$] = '{'h3F81, 'h3F82, 'h8000};
    kz_ar_plan_t phases;
    model.set_input(0, pack('{'h3F80, 'h3F81, 'h8000}, 2));
    model.set_input(1, pack('{'h3B80, 'h3B80, 'h8000}, 2));
    model.set_input(2, pack('{'h3B80, 'h8000, 'h8000}, 2));
    model.set_input(3, pack('{'h3B80, 'h0000, 'h8000}, 2));
    model.run(TypeBf16, OpSum, 3);
    for (int unsigned rank = 0; rank < 4; rank++) model_check("2x2x1 bf16", model, rank, sums, 2);
    phases = model.plan(0);
    checks++;
    if (phases.size() != 4 || phases[0].phase != PhaseRsX || phases[1].phase != PhaseRsY ||
        phases[2].phase != PhaseAgY || phases[3].phase != PhaseAgX) begin
      errors++;
      $error("2x2x1 bf16: %0d phases planned", phases.size());
    end
  endtask

  // Random shapes and lengths: every member gets the same bits, order-free operations match a
  // plain fold, and a single ring folds each chunk from the rank that owns it first
  task automatic model_random(input int unsigned runs);
    kz_ar_model   model;
    kz_ar_bytes_t sources[];
    kz_ar_bytes_t first;
    dtype_e       dtype;
    op_e          op;
    int unsigned  count;
    int unsigned  size;
    int unsigned  members;
    int unsigned  pieces;
    int unsigned  chunk;
    int unsigned  start;
    logic [31:0]  fold;
    bit           bad;
    int unsigned  folded = 0;
    int unsigned  ring_ordered = 0;

    for (int unsigned run = 0; run < runs; run++) begin
      do begin
        model = new($urandom_range(4, 1), $urandom_range(4, 1), $urandom_range(3, 1));
      end while (model.comm.members() > 24);
      if (run % 4 == 0) model = new($urandom_range(7, 2), 1, 1);
      members = model.comm.members();

      dtype = dtype_e'($urandom_range(2));
      op    = op_e'($urandom_range(2));
      if (run % 8 == 0) begin
        dtype = (run % 16 == 0) ? TypeFp32 : TypeBf16;
        op    = OpSum;
      end
      size  = elem_bytes(dtype);
      count = $urandom_range(2) == 0 ? $urandom_range(40, 1) : $urandom_range(1200, 1);
      sources = new[members];
      foreach (sources[m]) begin
        sources[m] = new[count * size];
        for (int unsigned i = 0; i < count * size; i++) sources[m][i] = 8'($urandom);
        model.set_input(m, sources[m]);
      end
      model.run(dtype, op, count, $urandom_range(1) == 1);

      checks++;
      bad = model.model_errors != 0;
      first = model.result(0);
      for (int unsigned m = 1; m < members; m++) if (model.result(m) != first) bad = 1'b1;

      for (int unsigned n = 0; n < count && !bad; n++) begin
        if (dtype == TypeInt32 || op != OpSum) begin
          fold = element(sources[0], n, size);
          for (int unsigned m = 1; m < members; m++)
            fold = reduce_element(dtype, op, element(sources[m], n, size), fold);
        end else if (model.comm.size[1] == 1 && model.comm.size[2] == 1) begin
          pieces = (count * size + 127) / 128;
          chunk = (pieces + members - 1) / members;
          start = (n * size / 128) / chunk;
          fold = element(sources[start], n, size);
          for (int unsigned step = 1; step < members; step++)
            fold = reduce_element(dtype, op, fold,
                                  element(sources[(start + step) % members], n, size));
        end else begin
          break;
        end
        if (dtype == TypeBf16) fold = 32'(fold[15:0]);
        if (element(first, n, size) !== fold) bad = 1'b1;
      end
      if (dtype == TypeInt32 || op != OpSum) folded++;
      else if (model.comm.size[1] == 1 && model.comm.size[2] == 1) ring_ordered++;
      if (bad) begin
        errors++;
        $error("random collective %0dx%0dx%0d, %0d elements of %s, %s: results differ",
               model.comm.size[0], model.comm.size[1], model.comm.size[2], count, dtype.name(),
               op.name());
      end
    end
    $display("%0d random collectives, %0d against a fold, %0d against the ring order of one ring",
             runs, folded, ring_ordered);
  endtask

  // Fault outcomes on a ring of 4 and a 2x2x1
  task automatic model_status();
    kz_ar_model    model = new(4, 1, 1);
    kz_ar_expect_t outcome;
    bit            bad = 0;

    for (int unsigned rank = 0; rank < 4; rank++) model.comm.set_node(rank, 0, 0, 'h100 + rank);
    outcome = model.expected_status(2, FaultSilent, '{2});
    bad |= outcome.record;
    outcome = model.expected_status(1, FaultSilent, '{2});
    bad |= outcome.causes != ((16'd1 << CauseRetryLimit) | (16'd1 << CauseAbortPkt));
    outcome = model.expected_status(3, FaultSilent, '{2});
    bad |= outcome.causes != ((16'd1 << CauseProbeLimit) | (16'd1 << CauseAbortPkt));
    outcome = model.expected_status(0, FaultSilent, '{2});
    bad |= outcome.causes != (16'd1 << CauseAbortPkt);
    bad |= outcome.origins.size() != 2 || !('h101 inside {outcome.origins}) ||
           !('h103 inside {outcome.origins});
    outcome = model.expected_status(0, FaultMemory, '{3}, 1'b1);
    bad |= outcome.causes != ((16'd1 << CauseAbortPkt) | (16'd1 << CauseNone));
    bad |= outcome.origins.size() != 1 || outcome.origins[0] != 'h103;
    outcome = model.expected_status(3, FaultMemory, '{3}, 1'b1);
    bad |= outcome.causes != (16'd1 << CauseMemory);
    outcome = model.expected_status(1, FaultDescriptor, '{3}, 1'b1);
    bad |= outcome.causes != (16'd1 << CauseAbortPkt);

    model = new(2, 2, 1);
    outcome = model.expected_status(3, FaultSilent, '{0});
    bad |= outcome.causes != (16'd1 << CauseAbortPkt);
    outcome = model.expected_status(1, FaultSilent, '{0});
    bad |= outcome.causes != ((16'd1 << CauseRetryLimit) | (16'd1 << CauseProbeLimit) |
                              (16'd1 << CauseAbortPkt));
    outcome = model.expected_status(2, FaultReset, '{0});
    bad |= outcome.causes != (16'd1 << CauseAbortPkt) || outcome.origins.size() != 1 ||
           outcome.remote_causes != (16'd1 << CauseDisabled);

    checks++;
    if (bad) begin
      errors++;
      $error("fault outcomes differ from the rules");
    end
  endtask

  initial begin
    checks = 0;
    errors = 0;
    skipped = 0;

    probe_simulator();
    check_rules();
    check_lanes();
    check_int32();
    check_fp32();
    check_bf16();
    sweep_bf16();
    $display("arithmetic: %0d checks, %0d errors, %0d pairs skipped", checks, errors, skipped);

    model_ring2();
    model_ring3();
    model_copy();
    model_grid_bf16();
    model_random(300);
    model_status();
    $display("total: %0d checks, %0d errors", checks, errors);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
