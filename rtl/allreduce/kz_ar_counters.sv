// Event counters of the all-reduce engine, one source each
//
// Each counter registers its event and adds it a cycle later, saturates at all
// ones, and on a clear loads the increment of its own cycle instead of zero.
// We keep the count as two halves and a registered flag that the low half is
// all ones, so the high half adds that flag and the event, and no carry runs
// further than a half in a cycle.
module kz_ar_counters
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

  localparam int unsigned LowWidth  = CounterWidth / 2;
  localparam int unsigned HighWidth = CounterWidth - LowWidth;

  if (NumSources != 1) begin : g_bad_sources
    $error("kz_ar_counters: each counter takes exactly one event source");
  end

  logic [NumCounters-1:0]                inc_q;
  logic [NumCounters-1:0][ LowWidth-1:0] low_q;
  logic [NumCounters-1:0][HighWidth-1:0] high_q;
  logic [NumCounters-1:0]                low_ones_q;
  logic [NumCounters-1:0]                saturated;

  always_comb begin
    foreach (saturated[c]) begin
      saturated[c] = low_ones_q[c] && high_q[c] == '1;
    end
  end

  // A saturated count holds. The flag is set when the low half steps onto all
  // ones and cleared when it wraps.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q      <= '0;
      low_q      <= '0;
      high_q     <= '0;
      low_ones_q <= '0;
    end else begin
      foreach (inc_q[c]) begin
        inc_q[c] <= events_i[c][0];
        if (clear_i[c]) begin
          low_q[c]      <= LowWidth'(inc_q[c]);
          high_q[c]     <= '0;
          low_ones_q[c] <= 1'b0;
        end else if (!saturated[c]) begin
          low_q[c]  <= low_q[c] + LowWidth'(inc_q[c]);
          high_q[c] <= high_q[c] + HighWidth'(low_ones_q[c] && inc_q[c]);
          if (inc_q[c]) begin
            low_ones_q[c] <= low_q[c] == {{(LowWidth - 1){1'b1}}, 1'b0};
          end
        end
      end
    end
  end

  always_comb begin
    foreach (count_o[c]) begin
      count_o[c] = {high_q[c], low_q[c]};
    end
  end

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  for (genvar c = 0; c < NumCounters; c++) begin : g_check
    a_low_ones_flag : assert property (@(posedge clk_i) disable iff (!rst_ni)
      low_ones_q[c] == (low_q[c] == '1));
    a_monotonic : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clear_i[c] |=> count_o[c] >= $past(count_o[c]));
    a_saturated_stays : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clear_i[c] && count_o[c] == '1 |=> count_o[c] == '1);
    a_clear_keeps_increment : assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i[c] |=> count_o[c] == CounterWidth'($past(inc_q[c])));
  end
`endif
  // verilog_format: on

endmodule
