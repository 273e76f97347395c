// Reduction unit against the reference arithmetic

interface kz_ar_reduce_tb_if (
  input logic clk_i
);
  import kz_pkg::*;
  import kz_ar_pkg::*;

  logic                 rst_ni;
  logic                 valid_i;
  dtype_e               dtype_i;
  op_e                  op_i;
  logic                 pass_i;
  logic [DataWidth-1:0] a_i;
  logic [DataWidth-1:0] b_i;
  logic                 valid_o;
  logic [DataWidth-1:0] result_o;
endinterface

module tb_ar_reduce;
  import kz_pkg::*;
  import kz_ar_pkg::*;
  import kz_ar_ref_pkg::*;

  // The coverage build in Verilator is over ten times slower than the team simulator, so it
  // gets a third of the flits
`ifdef VERILATOR
  localparam int unsigned NumFlits = 1_000_000;
`else
  localparam int unsigned NumFlits = 3_000_000;
`endif
  localparam int unsigned NumResets = 40;
  localparam int unsigned LatencySlack = 16;
  localparam longint unsigned WatchdogCycles = 4 * longint'(NumFlits) + 100_000;

  typedef struct {
    dtype_e          dtype;
    op_e             op;
    bit              pass;
    logic [127:0]    a;
    logic [127:0]    b;
    logic [127:0]    expected;
    longint unsigned cycle;
  } item_t;

  // Operand lanes with the special values of each type
  class kz_ar_operands;
    logic [31:0] fp32_specials[$] = '{
        32'h0000_0000, 32'h8000_0000, 32'h0000_0001, 32'h8000_0001, 32'h007F_FFFF, 32'h807F_FFFF,
        32'h0080_0000, 32'h8080_0000, 32'h7F7F_FFFF, 32'hFF7F_FFFF, 32'h7F80_0000, 32'hFF80_0000,
        32'h7FC0_0000, 32'hFFC0_0000, 32'h7FC0_1234, 32'hFFFF_FFFF, 32'h7F80_0001, 32'hFFA0_5A5A,
        32'h3F80_0000, 32'hBF80_0000, 32'h3F80_0001, 32'h3FFF_FFFF, 32'h3380_0000, 32'h4B7F_FFFF
    };
    logic [31:0] bf16_specials[$] = '{
        32'h0000, 32'h8000, 32'h0001, 32'h8001, 32'h007F, 32'h807F, 32'h0080, 32'h8080, 32'h7F7F,
        32'hFF7F, 32'h7F80, 32'hFF80, 32'h7FC0, 32'hFFC0, 32'h7FC5, 32'hFFFF, 32'h7F81, 32'hFFA5,
        32'h3F80, 32'hBF80, 32'h3F81, 32'h3FFF, 32'h3B80, 32'h4B7F
    };
    int unsigned float_kinds[2][12];
    string       kind_names[12] = '{
        "special pair", "special a", "special b", "random", "close exponents", "cancellation",
        "tie", "subnormal", "near overflow", "exponent carry", "cancellation to subnormal",
        "special and its negation"
    };

    logic [31:0] int32_specials[$] = '{
        32'h8000_0000, 32'h8000_0001, 32'h7FFF_FFFF, 32'h7FFF_FFFE, 32'h0000_0000, 32'h0000_0001,
        32'hFFFF_FFFF
    };

    function logic [31:0] special(input int unsigned man_bits);
      if (man_bits == Bf16ManBits) return bf16_specials[$urandom_range(bf16_specials.size() - 1)];
      return fp32_specials[$urandom_range(fp32_specials.size() - 1)];
    endfunction

    function logic [31:0] with_exponent(input logic [31:0] value, input int unsigned man_bits,
                                        input int exponent);
      logic [31:0] field = 32'hFF << man_bits;
      if (exponent < 0) exponent = 0;
      if (exponent > 254) exponent = 254;
      return (value & ~field) | (32'(exponent) << man_bits);
    endfunction

    function int exponent_of(input logic [31:0] value, input int unsigned man_bits);
      return int'((value >> man_bits) & 32'hFF);
    endfunction

    function int between(input int low, input int high);
      return low + int'($urandom_range(32'(high - low)));
    endfunction

    // One lane pair {a, b} of a float format with an 8-bit exponent
    function logic [63:0] float_pair(input int unsigned man_bits);
      int unsigned sign_pos = ExpBits + man_bits;
      logic [31:0] sign_bit = 32'd1 << sign_pos;
      logic [31:0] mask = (sign_bit << 1) - 1;
      logic [31:0] man_mask = (32'd1 << man_bits) - 1;
      logic [31:0] a = $urandom & mask;
      logic [31:0] b = $urandom & mask;
      int          exponent;
      int unsigned kind = $urandom_range(11);

      float_kinds[man_bits == Bf16ManBits][kind]++;
      unique case (kind)
        0: begin
          a = special(man_bits);
          b = special(man_bits);
        end
        1: a = special(man_bits);
        2: b = special(man_bits);
        3: ;
        // close exponents
        4: b = with_exponent(b, man_bits, exponent_of(a, man_bits) + between(-int'(man_bits) - 3,
                                                                           int'(man_bits) + 3));
        // cancellation to zero and near it
        5: begin
          b = a ^ sign_bit;
          if ($urandom_range(1) != 0) b = (b + 32'($urandom_range(2)) - 32'd1) & mask;
        end
        // ties, rounding either way with the parity of a, and just above a tie
        6: begin
          exponent = between(int'(man_bits) + 2, 254);
          a = with_exponent(a, man_bits, exponent);
          b = (32'($urandom_range(1)) << sign_pos) |
              (32'(exponent - int'(man_bits) - 1) << man_bits);
          if ($urandom_range(3) == 0) b |= 32'd1 << (man_bits - 1);
        end
        // subnormals and the smallest normals
        7: begin
          a = with_exponent(a, man_bits, 0);
          b = with_exponent(b, man_bits, between(0, 1));
        end
        // near overflow
        8: begin
          a = with_exponent(a, man_bits, between(250, 254));
          b = with_exponent(b, man_bits, between(250, 254));
          if ($urandom_range(1) != 0) b = (b & ~sign_bit) | (a & sign_bit);
        end
        // carries into the exponent
        9: begin
          a = (a & ~man_mask) | (man_mask ^ 32'($urandom_range(3)));
          exponent = exponent_of(a, man_bits) - int'(man_bits) + between(-2, 1);
          b = (a & sign_bit) | (32'(exponent < 0 ? 0 : exponent) << man_bits);
          if ($urandom_range(1) != 0) b |= $urandom & man_mask;
        end
        // cancellation to subnormals
        10: begin
          a = with_exponent(a, man_bits, between(1, 3));
          b = ((a ^ sign_bit) + 32'($urandom_range(15)) - 32'd7) & mask;
        end
        default: begin
          a = special(man_bits);
          b = a ^ sign_bit;
        end
      endcase
      return {a, b};
    endfunction

    function logic [63:0] int32_pair();
      logic [31:0] a = $urandom;
      logic [31:0] b = $urandom;
      unique case ($urandom_range(5))
        0: begin
          a = int32_specials[$urandom_range(int32_specials.size() - 1)];
          b = int32_specials[$urandom_range(int32_specials.size() - 1)];
        end
        1: a = int32_specials[$urandom_range(int32_specials.size() - 1)];
        2: b = -a;
        3: b = a;
        default: ;
      endcase
      return {a, b};
    endfunction

    function void flit(input dtype_e dtype, output logic [127:0] a, output logic [127:0] b);
      logic [63:0] pair;
      if (dtype == TypeBf16) begin
        for (int lane = 0; lane < 8; lane++) begin
          pair = float_pair(Bf16ManBits);
          a[16*lane+:16] = pair[47:32];
          b[16*lane+:16] = pair[15:0];
        end
      end else begin
        for (int lane = 0; lane < 4; lane++) begin
          pair = (dtype == TypeFp32) ? float_pair(Fp32ManBits) : int32_pair();
          a[32*lane+:32] = pair[63:32];
          b[32*lane+:32] = pair[31:0];
        end
      end
    endfunction
  endclass

  // Expected results in input order, checked as the unit delivers them
  class kz_ar_reduce_scoreboard;
    virtual kz_ar_reduce_tb_if vif;
    item_t                     pending[$];
    longint unsigned           cycle;
    int unsigned               errors;
    int unsigned               checked;
    int unsigned               flushed;
    int unsigned               checked_by_kind[3][3][2];
    int unsigned               result_kinds[3][5];
    longint unsigned           min_latency = '1;
    longint unsigned           max_latency = 0;

    function new(virtual kz_ar_reduce_tb_if vif);
      this.vif = vif;
    endfunction

    function void error(input string text);
      errors++;
      if (errors <= 30) $error("cycle %0d: %s", cycle, text);
    endfunction

    function void flush();
      flushed += pending.size();
      pending.delete();
    endfunction

    // Zero, subnormal, infinity, NaN, negative zero
    function void count_kinds(input item_t item);
      int unsigned lanes = (item.dtype == TypeBf16) ? 8 : 4;
      int unsigned width = 128 / lanes;
      int unsigned man_bits = (item.dtype == TypeBf16) ? Bf16ManBits : Fp32ManBits;
      logic [31:0] value;
      logic [31:0] magnitude;
      if (item.dtype == TypeInt32 || item.pass) return;
      for (int lane = 0; lane < int'(lanes); lane++) begin
        value = 32'(item.expected >> (width * lane)) & ((32'd1 << (man_bits + ExpBits + 1)) - 1);
        magnitude = value & ((32'd1 << (man_bits + ExpBits)) - 1);
        if (value == (32'd1 << (man_bits + ExpBits))) result_kinds[item.dtype][4]++;
        else if (magnitude == 0) result_kinds[item.dtype][0]++;
        else if (magnitude < (32'd1 << man_bits)) result_kinds[item.dtype][1]++;
        else if (magnitude == (32'hFF << man_bits)) result_kinds[item.dtype][2]++;
        else if (float_is_nan(value, man_bits)) result_kinds[item.dtype][3]++;
      end
    endfunction

    function logic [31:0] lane_of(input logic [127:0] flit, input int lane, input int width);
      return 32'(flit >> (width * lane)) & ((width == 16) ? 32'hFFFF : 32'hFFFF_FFFF);
    endfunction

    function void report_lanes(input item_t item, input logic [127:0] seen);
      int width = (item.dtype == TypeBf16) ? 16 : 32;
      for (int lane = 0; lane < 128 / width; lane++) begin
        if (lane_of(seen, lane, width) !== lane_of(item.expected, lane, width))
          $display("  %s %s pass %0d lane %0d: a %h b %h expected %h seen %h", item.dtype.name(),
                   item.op.name(), item.pass, lane, lane_of(item.a, lane, width),
                   lane_of(item.b, lane, width), lane_of(item.expected, lane, width),
                   lane_of(seen, lane, width));
      end
    endfunction

    // Called at every falling edge, where the outputs are stable. Results are matched in order,
    // so a wrong latency shows as such and not as a stream of wrong data.
    function void sample();
      item_t           item;
      longint unsigned latency;
      if (vif.rst_ni !== 1'b1) begin
        if (vif.valid_o !== 1'b0) error($sformatf("valid_o %b in reset", vif.valid_o));
        return;
      end
      while (pending.size() != 0 &&
             pending[0].cycle + longint'(ReduceLatency) + longint'(LatencySlack) < cycle) begin
        error($sformatf("no result for the input of cycle %0d", pending[0].cycle));
        void'(pending.pop_front());
      end
      if (vif.valid_o === 1'b0) return;
      if (vif.valid_o !== 1'b1) begin
        error($sformatf("valid_o %b", vif.valid_o));
        return;
      end
      if (pending.size() == 0) begin
        error("valid_o with no input pending");
        return;
      end

      item = pending.pop_front();
      checked++;
      checked_by_kind[item.dtype][item.op][item.pass]++;
      count_kinds(item);
      latency = cycle - item.cycle;
      if (latency < min_latency) min_latency = latency;
      if (latency > max_latency) max_latency = latency;
      if (latency != longint'(ReduceLatency))
        error($sformatf("latency %0d cycles, ReduceLatency is %0d", latency, ReduceLatency));
      if (vif.result_o !== item.expected) begin
        error($sformatf("%s %s pass %0d: result %h, expected %h", item.dtype.name(),
                        item.op.name(), item.pass, vif.result_o, item.expected));
        if (errors <= 30) report_lanes(item, vif.result_o);
      end
    endfunction
  endclass

  // Inputs in bursts, back to back or with random gaps, with resets in mid-stream
  class kz_ar_reduce_driver;
    virtual kz_ar_reduce_tb_if vif;
    kz_ar_operands             operands;
    kz_ar_reduce_scoreboard       scoreboard;
    int unsigned               driven;
    int unsigned               resets;

    function new(virtual kz_ar_reduce_tb_if vif, kz_ar_reduce_scoreboard scoreboard);
      this.vif = vif;
      this.scoreboard = scoreboard;
      operands = new();
    endfunction

    // Inputs that must be ignored
    function void idle();
      vif.valid_i = 1'b0;
      vif.dtype_i = dtype_e'($urandom_range(2));
      vif.op_i    = op_e'($urandom_range(2));
      vif.pass_i  = 1'($urandom);
      vif.a_i     = {$urandom, $urandom, $urandom, $urandom};
      vif.b_i     = {$urandom, $urandom, $urandom, $urandom};
    endfunction

    function void drive();
      item_t item;
      item.dtype = dtype_e'($urandom_range(2));
      item.op    = op_e'($urandom_range(2));
      item.pass  = $urandom_range(7) == 0;
      operands.flit(item.dtype, item.a, item.b);
      item.expected = reduce_flit(item.dtype, item.op, item.pass, item.a, item.b);
      item.cycle = scoreboard.cycle;
      scoreboard.pending.push_back(item);
      vif.valid_i = 1'b1;
      vif.dtype_i = item.dtype;
      vif.op_i    = item.op;
      vif.pass_i  = item.pass;
      vif.a_i     = item.a;
      vif.b_i     = item.b;
      driven++;
    endfunction

    // Reset lands after a rising edge, with inputs in flight
    task reset_now();
      @(posedge vif.clk_i);
      #0.3;
      vif.rst_ni = 1'b0;
      scoreboard.flush();
      resets++;
      repeat ($urandom_range(3, 1)) begin
        @(negedge vif.clk_i);
        idle();
      end
      @(negedge vif.clk_i);
      vif.rst_ni = 1'b1;
      idle();
    endtask

    task run();
      int unsigned length;
      int unsigned busy;
      int unsigned reset_at[$];

      for (int n = 0; n < NumResets; n++) reset_at.push_back($urandom_range(NumFlits - 1, 100));
      reset_at.sort();

      idle();
      vif.rst_ni = 1'b0;
      repeat (3) @(negedge vif.clk_i);
      vif.rst_ni = 1'b1;

      while (driven < NumFlits) begin
        length = $urandom_range(3000, 1);
        busy = ($urandom_range(2) == 0) ? 100 : $urandom_range(95, 20);
        for (int unsigned n = 0; n < length && driven < NumFlits; n++) begin
          @(negedge vif.clk_i);
          if ($urandom_range(99) < busy) drive();
          else idle();
          if (reset_at.size() != 0 && driven >= reset_at[0]) begin
            void'(reset_at.pop_front());
            reset_now();
          end
        end
        if ($urandom_range(9) == 0) begin
          @(negedge vif.clk_i);
          idle();
          repeat ($urandom_range(40)) @(negedge vif.clk_i);
        end
      end

      @(negedge vif.clk_i);
      idle();
      repeat (ReduceLatency + LatencySlack + 2) @(negedge vif.clk_i);
    endtask
  endclass

  logic clk = 1'b0;
  always #1 clk = ~clk;

  kz_ar_reduce_tb_if bus (.clk_i(clk));

  kz_ar_reduce u_dut (
    .clk_i   (clk),
    .rst_ni  (bus.rst_ni),
    .valid_i (bus.valid_i),
    .dtype_i (bus.dtype_i),
    .op_i    (bus.op_i),
    .pass_i  (bus.pass_i),
    .a_i     (bus.a_i),
    .b_i     (bus.b_i),
    .valid_o (bus.valid_o),
    .result_o(bus.result_o)
  );

  kz_ar_reduce_scoreboard scoreboard;
  kz_ar_reduce_driver     driver;

  function automatic string type_name(input int dtype);
    dtype_e kind = dtype_e'(dtype);
    return kind.name();
  endfunction

  initial begin
    scoreboard = new(bus);
    driver = new(bus, scoreboard);
  end

  always @(posedge clk) if (scoreboard != null) scoreboard.cycle++;

  always @(negedge clk) if (scoreboard != null) scoreboard.sample();

  // Cycle watchdog
  always @(posedge clk) begin
    if (scoreboard != null && scoreboard.cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", scoreboard.cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    #0.1;
    driver.run();

    $display("%0d flits driven, %0d checked, %0d dropped by %0d resets, %0d cycles, %0d errors",
             driver.driven, scoreboard.checked, scoreboard.flushed, driver.resets, scoreboard.cycle,
             scoreboard.errors);
    $display("latency %0d to %0d cycles, ReduceLatency %0d", scoreboard.min_latency,
             scoreboard.max_latency, ReduceLatency);
    for (int dtype = 0; dtype < 3; dtype++)
      $display("%s: sum %0d max %0d min %0d pass %0d", type_name(dtype),
               scoreboard.checked_by_kind[dtype][0][0], scoreboard.checked_by_kind[dtype][1][0],
               scoreboard.checked_by_kind[dtype][2][0],
               scoreboard.checked_by_kind[dtype][0][1] + scoreboard.checked_by_kind[dtype][1][1] +
               scoreboard.checked_by_kind[dtype][2][1]);
    for (int kind = 0; kind < 12; kind++)
      $display("%s lane pairs: fp32 %0d, bf16 %0d", driver.operands.kind_names[kind],
               driver.operands.float_kinds[0][kind], driver.operands.float_kinds[1][kind]);
    for (int dtype = 1; dtype < 3; dtype++)
      $display("%s result lanes: +0 %0d, -0 %0d, subnormal %0d, infinity %0d, NaN %0d",
               type_name(dtype), scoreboard.result_kinds[dtype][0],
               scoreboard.result_kinds[dtype][4], scoreboard.result_kinds[dtype][1],
               scoreboard.result_kinds[dtype][2], scoreboard.result_kinds[dtype][3]);

    if (scoreboard.errors == 0 && scoreboard.pending.size() == 0 &&
        scoreboard.checked + scoreboard.flushed == driver.driven)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
