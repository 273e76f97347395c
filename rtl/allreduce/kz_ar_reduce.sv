// Reduction unit: combines a received flit with the operand flit
//
// Every cycle the unit takes one 128-bit flit pair, as four int32 or fp32 lanes
// or eight bf16 lanes, and returns the sum, maximum or minimum (or the received
// flit alone) ReduceLatency cycles later, without a stall. The operands are
// registered first. Floating-point sums then go through adder lanes of their own
// (four fp32, eight bf16), while integer operations, maximum, minimum and pass
// are formed in two cycles and delayed to meet them at the output register.
module kz_ar_reduce
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  // Every unit of the engine takes the configuration, this one needs none of it
  /* verilator lint_off UNUSEDPARAM */
  parameter kz_ar_cfg_t Cfg = KzArDefaultCfg
  /* verilator lint_on UNUSEDPARAM */
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 valid_i,
  input  dtype_e               dtype_i,
  input  op_e                  op_i,
  input  logic                 pass_i,
  input  logic [DataWidth-1:0] a_i,
  input  logic [DataWidth-1:0] b_i,
  output logic                 valid_o,
  output logic [DataWidth-1:0] result_o
);

  // Cycles from valid_i to valid_o: the input register, three more in the
  // adder lanes and the output register
  localparam int unsigned Latency = ReduceLatency;
  localparam int unsigned Words = DataWidth / 32;
  localparam int unsigned Halves = DataWidth / 16;
  localparam int unsigned DelayStages = Latency - 2;

  localparam logic [31:0] Fp32QuietNan = 32'h7FC0_0000;
  localparam logic [15:0] Bf16QuietNan = 16'h7FC0;

  typedef logic [DataWidth-1:0] flit_t;

  // Result source at the output register
  typedef enum logic [1:0] {
    SourceDirect = 2'd0,
    SourceFp32   = 2'd1,
    SourceBf16   = 2'd2
  } source_e;

  // Direct results after their first cycle: each 16-bit half of the result is
  // either the half of a or the half of the second choice, which holds the
  // operand b or the quiet NaN. An integer sum adds the two instead, the
  // halves apart, and the carry into the upper half follows a cycle later.
  typedef struct packed {
    logic              add;
    logic [Halves-1:0] take_a;
    flit_t             a;
    flit_t             second;
  } pick_t;

  // Order of two values from their signs and the order of their magnitudes.
  // Between floats of one sign the larger magnitude is the larger value when
  // positive and the smaller when negative, while integers of one sign order
  // like their low 31 bits. Different signs put -0 below +0.
  function automatic logic is_greater(input logic sign_a, input logic sign_b,
                                      input logic floating, input logic magnitude_greater,
                                      input logic magnitude_less);
    if (sign_a != sign_b) begin
      return !sign_a;
    end
    return (sign_a && floating) ? magnitude_less : magnitude_greater;
  endfunction

  function automatic logic fp32_nan(input logic [30:0] magnitude);
    return magnitude[30:23] == 8'hFF && magnitude[22:0] != '0;
  endfunction

  function automatic logic bf16_nan(input logic [14:0] magnitude);
    return magnitude[14:7] == 8'hFF && magnitude[6:0] != '0;
  endfunction

  logic sum_op;
  logic fp32_valid;
  logic bf16_valid;
  source_e source;
  pick_t pick;
  flit_t direct;
  logic [Words-1:0] carry;
  flit_t fp32_result;
  flit_t bf16_result;

  logic [Latency-1:0] valid_q;
  dtype_e dtype_q;
  op_e op_q;
  logic pass_q;
  flit_t a_q;
  flit_t b_q;
  pick_t pick_q;
  source_e [DelayStages-1:0] source_q;
  flit_t [DelayStages-2:0] direct_q;
  logic [Words-1:0] carry_q;
  flit_t result_q;

  // Input register
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      dtype_q <= dtype_i;
      op_q <= op_i;
      pass_q <= pass_i;
      a_q <= a_i;
      b_q <= b_i;
    end
  end

  // The adder lanes order their operands beside the input register
  assign fp32_valid = valid_i && op_i == OpSum && !pass_i && dtype_i == TypeFp32;
  assign bf16_valid = valid_i && op_i == OpSum && !pass_i && dtype_i == TypeBf16;

  assign sum_op = op_q == OpSum && !pass_q;

  always_comb begin
    source = SourceDirect;
    if (sum_op && dtype_q == TypeFp32) begin
      source = SourceFp32;
    end else if (sum_op && dtype_q == TypeBf16) begin
      source = SourceBf16;
    end
  end

  // Integer sum, maximum and minimum. One magnitude compare per 16-bit half
  // serves every type, with the sign of a bf16 element left out of the lower
  // half. The compare takes one cycle, and the pick or the sum the next.

  always_comb begin
    pick.add = !pass_q && dtype_q == TypeInt32 && op_q == OpSum;
    pick.a = a_q;
    pick.second = b_q;
    pick.take_a = '1;
    for (int w = 0; w < Words; w++) begin
      logic [31:0] a;
      logic [31:0] b;
      logic [15:0] low_a;
      logic [15:0] low_b;
      logic high_greater;
      logic high_equal;
      logic high_less;
      logic low_greater;
      logic low_equal;
      logic low_less;
      logic word_take_a;
      logic high_take_a;
      logic low_take_a;
      logic high_nan;
      logic low_nan;

      a = a_q[32*w+:32];
      b = b_q[32*w+:32];
      low_a = {a[15] && dtype_q != TypeBf16, a[14:0]};
      low_b = {b[15] && dtype_q != TypeBf16, b[14:0]};

      high_greater = a[30:16] > b[30:16];
      high_equal = a[30:16] == b[30:16];
      high_less = !high_greater && !high_equal;
      low_greater = low_a > low_b;
      low_equal = low_a == low_b;
      low_less = !low_greater && !low_equal;

      // The maximum takes a when it is greater, the minimum when it is not
      word_take_a = (op_q == OpMin) ^ is_greater(a[31], b[31], dtype_q != TypeInt32,
          high_greater || (high_equal && low_greater), high_less || (high_equal && low_less));
      high_take_a = (op_q == OpMin) ^ is_greater(a[31], b[31], 1'b1, high_greater, high_less);
      low_take_a = (op_q == OpMin) ^ is_greater(a[15], b[15], 1'b1, low_greater, low_less);
      high_nan = bf16_nan(a[30:16]) || bf16_nan(b[30:16]);
      low_nan = bf16_nan(a[14:0]) || bf16_nan(b[14:0]);

      if (!pass_q) begin
        unique case (dtype_q)
          TypeFp32: begin
            if (fp32_nan(a[30:0]) || fp32_nan(b[30:0])) begin
              pick.second[32*w+:32] = Fp32QuietNan;
              pick.take_a[2*w+:2] = 2'b00;
            end else begin
              pick.take_a[2*w+:2] = {2{word_take_a}};
            end
          end
          TypeBf16: begin
            if (high_nan) begin
              pick.second[32*w+16+:16] = Bf16QuietNan;
            end
            if (low_nan) begin
              pick.second[32*w+:16] = Bf16QuietNan;
            end
            pick.take_a[2*w+:2] = {high_take_a && !high_nan, low_take_a && !low_nan};
          end
          default: begin
            pick.take_a[2*w+:2] = {2{word_take_a}};
          end
        endcase
      end
    end
  end

  // The integer sum adds each 16-bit half on its own and keeps the carry out of
  // the lower half for the next delay stage, because a 32-bit carry chain after
  // the pick register does not meet the clock in the engine
  always_comb begin
    carry = '0;
    for (int h = 0; h < Halves; h++) begin
      direct[16*h+:16] = pick_q.take_a[h] ? pick_q.a[16*h+:16] : pick_q.second[16*h+:16];
    end
    if (pick_q.add) begin
      for (int w = 0; w < Words; w++) begin
        {carry[w], direct[32*w+:16]} = 17'(pick_q.a[32*w+:16]) + 17'(pick_q.second[32*w+:16]);
        direct[32*w+16+:16] = pick_q.a[32*w+16+:16] + pick_q.second[32*w+16+:16];
      end
    end
  end

  // Adder lanes. bf16 element 2w + 1 is the upper half of word w.

  for (genvar w = 0; w < Words; w++) begin : g_fp32
    kz_ar_reduce_fp #(
      .ExpWidth(8),
      .ManWidth(23)
    ) u_lane (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (fp32_valid),
      .in_a_i  (a_i[32*w+:32]),
      .in_b_i  (b_i[32*w+:32]),
      .a_i     (a_q[32*w+:32]),
      .b_i     (b_q[32*w+:32]),
      .result_o(fp32_result[32*w+:32])
    );
  end

  for (genvar h = 0; h < Halves; h++) begin : g_bf16
    kz_ar_reduce_fp #(
      .ExpWidth(8),
      .ManWidth(7)
    ) u_lane (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (bf16_valid),
      .in_a_i  (a_i[16*h+:16]),
      .in_b_i  (b_i[16*h+:16]),
      .a_i     (a_q[16*h+:16]),
      .b_i     (b_q[16*h+:16]),
      .result_o(bf16_result[16*h+:16])
    );
  end

  // Valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // Delay of the direct results and the source select
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      source_q[0] <= source;
      pick_q <= pick;
    end
    if (valid_q[1]) begin
      source_q[1] <= source_q[0];
      direct_q[0] <= direct;
      carry_q <= carry;
    end
    if (valid_q[2]) begin
      source_q[2] <= source_q[1];
      direct_q[1] <= direct_q[0];
      for (int w = 0; w < Words; w++) begin
        direct_q[1][32*w+16+:16] <= direct_q[0][32*w+16+:16] + 16'(carry_q[w]);
      end
    end
    for (int s = 3; s < DelayStages; s++) begin
      if (valid_q[s]) begin
        source_q[s] <= source_q[s-1];
        direct_q[s-1] <= direct_q[s-2];
      end
    end
  end

  // Output register
  always_ff @(posedge clk_i) begin
    if (valid_q[DelayStages]) begin
      unique case (source_q[DelayStages-1])
        SourceFp32: result_q <= fp32_result;
        SourceBf16: result_q <= bf16_result;
        default: result_q <= direct_q[DelayStages-2];
      endcase
    end
  end

  assign valid_o  = valid_q[Latency-1];
  assign result_o = result_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    a_carry_stage :
    assert (DelayStages >= 3)
    else $fatal(1, "the integer carry needs a third delay stage");
  end

  a_valid_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(valid_i));
  a_controls_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> !$isunknown({dtype_i, op_i, pass_i}));
  a_type_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> dtype_i inside {TypeInt32, TypeFp32, TypeBf16});
  a_op_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && !pass_i |-> op_i inside {OpSum, OpMax, OpMin});
  a_fixed_latency : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> ##Latency valid_o);
  a_no_extra_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> $past(valid_i, Latency));
  a_result_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && !$isunknown({a_i, b_i}) |-> ##Latency !$isunknown(result_o));
`endif

endmodule
