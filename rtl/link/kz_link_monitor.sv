// Link state of one network port
//
// The two ends of a link may see link_up change up to the specification's skew
// apart. We count the cycles since link_up was last low (or the router was
// disabled). The port receives once the count passes LinkHoldCycles, which
// outlasts the skew plus the link latency so that stale flits and credits from
// before a drop are ignored. It sends once the count passes a further
// LinkSettleCycles, which outlasts the skew, so the far end is always receiving
// before our first flit or credit reaches it.
module kz_link_monitor
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg = KzDefaultCfg
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic enable_i,
  input  logic link_up_i,
  output logic rx_live_o,
  output logic tx_live_o
);

  localparam int unsigned LiveCycles = Cfg.LinkHoldCycles + Cfg.LinkSettleCycles;
  localparam int unsigned CountWidth = $clog2(LiveCycles + 1);
  localparam logic [CountWidth-1:0] HoldCount = CountWidth'(Cfg.LinkHoldCycles);
  localparam logic [CountWidth-1:0] LiveCount = CountWidth'(LiveCycles);

  logic [CountWidth-1:0] up_count_q;
  logic                  rx_live_q;
  logic                  tx_live_q;

  // Cycles since link_up was low
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_count_q <= '0;
      rx_live_q  <= 1'b0;
      tx_live_q  <= 1'b0;
    end else if (!link_up_i || !enable_i) begin
      up_count_q <= '0;
      rx_live_q  <= 1'b0;
      tx_live_q  <= 1'b0;
    end else begin
      if (up_count_q != LiveCount) begin
        up_count_q <= up_count_q + 1'b1;
      end
      rx_live_q <= up_count_q >= HoldCount;
      tx_live_q <= up_count_q == LiveCount;
    end
  end

  // Registered only, so no pin reaches the allocator in the same cycle
  assign rx_live_o = rx_live_q;
  assign tx_live_o = tx_live_q;

  // Assertions
`ifndef SYNTHESIS
  a_tx_implies_rx : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_live_o |-> rx_live_o);
  a_drop_is_seen : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !link_up_i |=> !rx_live_o && !tx_live_o);
`endif

endmodule
