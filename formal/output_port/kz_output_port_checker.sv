// Credit and held-head checker of an output port, bound into every port by the unit testbench
//
// We rebuild each lane's credit count from the credits received and taken
// since the receive side came up, and the held heads of each bank from the
// port's count changes.
module kz_output_port_checker
  import kz_pkg::*;
#(
  parameter kz_cfg_t     Cfg       = KzDefaultCfg,
  parameter type         flit_t    = kz_flit_t,
  parameter type         credit_t  = kz_credit_t,
  parameter int unsigned PortIndex = 0
) (
  input logic                              clk_i,
  input logic                              rst_ni,
  input credit_t                           credit_i,
  input logic                              rx_live_i,
  input logic               [NumLanes-1:0] credit_take_i,
  input kz_credit_state_t                  credit_state_o,
  input kz_resident_delta_t                count_o
);

`ifndef SYNTHESIS
  localparam bit IsLocal = PortIndex == PortLocal;
  localparam int unsigned AdaptiveDepth = IsLocal ? Cfg.EgressAdaptiveDepth : Cfg.AdaptiveDepth;
  localparam int unsigned EscapeDepth = IsLocal ? Cfg.EgressEscapeDepth : Cfg.EscapeDepth;
  localparam int unsigned ControlDepth = IsLocal ? Cfg.MailboxDepth : Cfg.ControlDepth;
  localparam int LaneDepth[NumLanes] = '{AdaptiveDepth, EscapeDepth, ControlDepth};
  localparam int NumHeld = IsLocal ? 0 : EscapeDepth + ControlDepth;

  int   credits_q[NumLanes];
  int   held_q[NumBanks];
  logic rx_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '{default: 0};
      held_q    <= '{default: 0};
      rx_live_q <= 1'b0;
    end else begin
      rx_live_q <= rx_live_i;
      for (int lane = 0; lane < NumLanes; lane++) begin
        credits_q[lane] <= !rx_live_i ? 0 :
            credits_q[lane] + int'(credit_i.credit[lane]) - int'(credit_take_i[lane]);
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        held_q[bank] <= held_q[bank] + int'(count_o.inc[bank]) - int'(count_o.dec[bank]);
      end
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    // verilog_format: off
    a_out_count_rebuilt : assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(credit_state_o.count[lane]) == credits_q[lane]);
    a_out_count_in_depth : assert property (@(posedge clk_i) disable iff (!rst_ni)
      credits_q[lane] >= 0 && credits_q[lane] <= LaneDepth[lane]);
    a_out_count_zero_after_drop : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rx_live_i |=> credit_state_o.count[lane] == '0);
    // verilog_format: on
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    // verilog_format: off
    a_out_held_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q[bank] >= 0 && held_q[bank] <= NumHeld);
    a_out_held_zero_after_drop : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rx_live_i |=> held_q[bank] == 0);
    // verilog_format: on
  end
`endif

endmodule
