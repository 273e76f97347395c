// One floating-point adder lane of the reduction unit
//
// The lane adds two binary floating-point numbers with round to nearest even,
// keeping subnormals on input and output. The operands are ordered by
// magnitude beside the unit's input register, and then three stages align the
// smaller one, add the significands and normalize the sum. Rounding and the
// special values are left for the cycle after the last register. fp32 and bf16
// lanes are this module with different mantissa widths.
module kz_ar_reduce_fp #(
  parameter  int unsigned ExpWidth = 8,
  parameter  int unsigned ManWidth = 23,
  localparam int unsigned Width    = 1 + ExpWidth + ManWidth
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             valid_i,
  input  logic [Width-1:0] in_a_i,
  input  logic [Width-1:0] in_b_i,
  input  logic [Width-1:0] a_i,
  input  logic [Width-1:0] b_i,
  output logic [Width-1:0] result_o
);

  // Significand with the hidden bit, then guard, round and sticky below it
  localparam int unsigned SigWidth = ManWidth + 1;
  localparam int unsigned ExtWidth = SigWidth + 3;
  localparam int unsigned ShiftWidth = $clog2(SigWidth + 3);
  localparam int unsigned CountWidth = $clog2(ExtWidth + 1);
  localparam int unsigned NormExpWidth = ExpWidth + 1;
  localparam int unsigned NumStages = 4;

  typedef logic [ExpWidth-1:0] exp_t;
  typedef logic [NormExpWidth-1:0] norm_exp_t;
  typedef logic [SigWidth-1:0] sig_t;
  typedef logic [ExtWidth-1:0] ext_t;
  typedef logic [ExtWidth:0] sum_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam exp_t ExpMax = '1;
  localparam logic [Width-1:0] QuietNan = {1'b0, ExpMax, 1'b1, {(ManWidth - 1) {1'b0}}};

  // Order of the operands, found before the unit's input register
  typedef struct packed {
    logic   a_first;
    logic   beyond;
    shift_t shift;
  } order_t;

  // Special values travel beside the datapath and replace its result
  typedef struct packed {
    logic nan;
    logic infinite;
    logic infinite_sign;
    logic zero_sign;
  } special_t;

  typedef struct packed {
    special_t special;
    logic     sign;
    logic     subtract;
    exp_t     exp;
    sig_t     sig_large;
    sum_t     addend;
  } align_t;

  typedef struct packed {
    special_t special;
    logic     sign;
    exp_t     exp;
    ext_t     limit;
    sum_t     total;
  } add_t;

  typedef struct packed {
    special_t  special;
    logic      sign;
    logic      zero;
    norm_exp_t exp;
    ext_t      norm;
  } norm_t;

  // Leading zeros, counted from the top bit
  function automatic count_t leading_zeros(input ext_t value);
    count_t count;
    count = count_t'(ExtWidth);
    for (int i = 0; i < ExtWidth; i++) begin
      if (value[i]) begin
        count = count_t'(ExtWidth - 1 - i);
      end
    end
    return count;
  endfunction

  // A subnormal has the exponent of the smallest normal
  function automatic exp_t effective_exp(input exp_t exp);
    return (exp == '0) ? exp_t'(1) : exp;
  endfunction

  logic [NumStages-1:0] valid_q;
  order_t order_d;
  order_t order_q;
  align_t align_d;
  align_t align_q;
  add_t add_d;
  add_t add_q;
  norm_t norm_d;
  norm_t norm_q;

  // Order by magnitude. The shift is the distance between the exponents, which
  // needs no magnitude compare, and a distance past the shifter's reach leaves
  // only the sticky bit.

  logic [ExpWidth:0] in_diff_ab;
  exp_t in_diff_ba;
  exp_t distance;

  assign in_diff_ab = {1'b0, effective_exp(in_a_i[Width-2-:ExpWidth])} -
      {1'b0, effective_exp(in_b_i[Width-2-:ExpWidth])};
  assign in_diff_ba = effective_exp(in_b_i[Width-2-:ExpWidth]) -
      effective_exp(in_a_i[Width-2-:ExpWidth]);

  always_comb begin
    order_d.a_first = in_a_i[Width-2:0] >= in_b_i[Width-2:0];
    distance = in_diff_ab[ExpWidth] ? in_diff_ba : in_diff_ab[ExpWidth-1:0];
    order_d.beyond = distance[ExpWidth-1:ShiftWidth] != '0;
    order_d.shift = distance[ShiftWidth-1:0];
  end

  // Align the smaller operand

  logic sign_a;
  logic sign_b;
  exp_t exp_a;
  exp_t exp_b;
  exp_t eff_exp_a;
  exp_t eff_exp_b;
  sig_t sig_a;
  sig_t sig_b;
  logic nan_a;
  logic nan_b;
  logic inf_a;
  logic inf_b;
  logic a_first;
  sig_t sig_small;
  logic [SigWidth+1:0] wide_small;
  logic [SigWidth+1:0] lost_mask;
  ext_t aligned;

  assign sign_a = a_i[Width-1];
  assign sign_b = b_i[Width-1];
  assign exp_a = a_i[Width-2-:ExpWidth];
  assign exp_b = b_i[Width-2-:ExpWidth];
  assign eff_exp_a = effective_exp(exp_a);
  assign eff_exp_b = effective_exp(exp_b);
  assign sig_a = {exp_a != '0, a_i[ManWidth-1:0]};
  assign sig_b = {exp_b != '0, b_i[ManWidth-1:0]};
  assign nan_a = exp_a == ExpMax && a_i[ManWidth-1:0] != '0;
  assign nan_b = exp_b == ExpMax && b_i[ManWidth-1:0] != '0;
  assign inf_a = exp_a == ExpMax && a_i[ManWidth-1:0] == '0;
  assign inf_b = exp_b == ExpMax && b_i[ManWidth-1:0] == '0;
  assign a_first = order_q.a_first;
  assign sig_small = a_first ? sig_b : sig_a;

  // Bits shifted out below the round bit only set the sticky bit, and the mask
  // finds them beside the shifter rather than after it
  assign wide_small = {sig_small, 2'b00};
  assign lost_mask = ~({(SigWidth + 2) {1'b1}} << order_q.shift);

  always_comb begin
    if (order_q.beyond) begin
      aligned = {{(ExtWidth - 1) {1'b0}}, |sig_small};
    end else begin
      aligned = {wide_small >> order_q.shift, |(wide_small & lost_mask)};
    end
  end

  always_comb begin
    align_d.special.nan = nan_a || nan_b || (inf_a && inf_b && sign_a != sign_b);
    align_d.special.infinite = inf_a || inf_b;
    align_d.special.infinite_sign = inf_a ? sign_a : sign_b;
    align_d.special.zero_sign = sign_a && sign_b;
    align_d.sign = a_first ? sign_a : sign_b;
    align_d.subtract = sign_a != sign_b;
    align_d.exp = a_first ? eff_exp_a : eff_exp_b;
    align_d.sig_large = a_first ? sig_a : sig_b;
    // The smaller operand is inverted here for a subtraction, which keeps the
    // inverter off the adder's path in the next stage
    align_d.addend = (sign_a != sign_b) ? ~{1'b0, aligned} : {1'b0, aligned};
  end

  // Add or subtract, never below zero since the first operand is the larger
  // one

  sum_t larger;

  assign larger = {1'b0, align_q.sig_large, 3'b000};

  always_comb begin
    add_d.special = align_q.special;
    add_d.exp = align_q.exp;
    add_d.sign = align_q.sign;
    add_d.total = larger + align_q.addend + sum_t'(align_q.subtract);
    // A bit at the position of the smallest normal exponent stops the left
    // shift of the next stage there, which leaves a subnormal result in place
    add_d.limit = ext_t'({1'b1, {(ExtWidth - 1) {1'b0}}} >> (align_q.exp - 1'b1));
  end

  // Normalize

  count_t left_shift;

  assign left_shift = leading_zeros(add_q.total[ExtWidth-1:0] | add_q.limit);

  always_comb begin
    norm_d.special = add_q.special;
    norm_d.sign = add_q.sign;
    norm_d.zero = add_q.total == '0;
    if (add_q.total[ExtWidth]) begin
      norm_d.norm = {add_q.total[ExtWidth:2], |add_q.total[1:0]};
      norm_d.exp  = norm_exp_t'(add_q.exp) + 1'b1;
    end else begin
      norm_d.norm = add_q.total[ExtWidth-1:0] << left_shift;
      norm_d.exp  = norm_exp_t'(add_q.exp) - norm_exp_t'(left_shift);
    end
  end

  // Round and special values, after the last register

  logic hidden;
  logic round_up;
  logic overflow;
  exp_t exp_field;
  logic [ExpWidth+ManWidth-1:0] rounded;

  assign hidden = norm_q.norm[ExtWidth-1];
  assign round_up = norm_q.norm[2] && (norm_q.norm[1] || norm_q.norm[0] || norm_q.norm[3]);
  assign overflow = norm_q.exp >= norm_exp_t'(ExpMax);
  assign exp_field = hidden ? norm_q.exp[ExpWidth-1:0] : '0;
  // A carry out of the mantissa moves into the exponent, which also turns the
  // largest subnormal into the smallest normal and the largest finite into
  // infinity
  assign rounded = {exp_field, norm_q.norm[ExtWidth-2:3]} + (ExpWidth + ManWidth)'(round_up);

  always_comb begin
    if (norm_q.special.nan) begin
      result_o = QuietNan;
    end else if (norm_q.special.infinite) begin
      result_o = {norm_q.special.infinite_sign, ExpMax, {ManWidth{1'b0}}};
    end else if (norm_q.zero) begin
      result_o = {norm_q.special.zero_sign, {(Width - 1) {1'b0}}};
    end else if (overflow) begin
      result_o = {norm_q.sign, ExpMax, {ManWidth{1'b0}}};
    end else begin
      result_o = {norm_q.sign, rounded};
    end
  end

  // Pipeline registers, data loaded only with a valid operand pair
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NumStages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      order_q <= order_d;
    end
    if (valid_q[0]) begin
      align_q <= align_d;
    end
    if (valid_q[1]) begin
      add_q <= add_d;
    end
    if (valid_q[2]) begin
      norm_q <= norm_d;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_valid_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(valid_i));
  a_result_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && !$isunknown({in_a_i, in_b_i}) |-> ##NumStages !$isunknown(result_o));
  a_operands_follow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |=> a_i == $past(in_a_i) && b_i == $past(in_b_i));
  // Normalization leaves the hidden bit set unless the exponent is the smallest
  a_normalized : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[NumStages-1] && !norm_q.zero && !norm_q.special.nan && !norm_q.special.infinite
    |-> hidden || norm_q.exp == norm_exp_t'(1));
`endif

endmodule
