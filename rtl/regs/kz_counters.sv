// Event counters
//
// Each counter adds the pulses of its sources in one cycle through a population
// count register and a saturating add, so a pulse at events_i shows two cycles
// later. A clear loads the increment of its own cycle instead of zero, so a
// pulse that is still in the pipeline when the counter is cleared is kept.
module kz_counters
  import kz_pkg::*;
#(
  parameter int unsigned NumCounters = 1,
  parameter int unsigned NumSources  = 1
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  logic [NumCounters-1:0][  NumSources-1:0] events_i,
  input  logic [NumCounters-1:0]                   clear_i,
  output logic [NumCounters-1:0][CounterWidth-1:0] count_o
);

  localparam int unsigned IncWidth = $clog2(NumSources + 1);

  logic [NumCounters-1:0][    IncWidth-1:0] inc_q;
  logic [NumCounters-1:0][CounterWidth-1:0] count_q;
  logic [NumCounters-1:0][  CounterWidth:0] sum;

  always_comb begin
    foreach (count_q[c]) begin
      sum[c] = {1'b0, count_q[c]} + (CounterWidth + 1)'(inc_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q   <= '0;
      count_q <= '0;
    end else begin
      foreach (count_q[c]) begin
        inc_q[c] <= IncWidth'($countones(events_i[c]));
        if (clear_i[c]) begin
          count_q[c] <= CounterWidth'(inc_q[c]);
        end else if (sum[c][CounterWidth]) begin
          count_q[c] <= '1;
        end else begin
          count_q[c] <= sum[c][CounterWidth-1:0];
        end
      end
    end
  end

  assign count_o = count_q;

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  for (genvar c = 0; c < NumCounters; c++) begin : g_check
    a_monotonic : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clear_i[c] |=> count_q[c] >= $past(count_q[c]));
    a_saturated_stays : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clear_i[c] && count_q[c] == '1 |=> count_q[c] == '1);
    a_clear_keeps_increment : assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i[c] |=> count_q[c] == CounterWidth'($past(inc_q[c])));
  end
`endif
  // verilog_format: on

endmodule
