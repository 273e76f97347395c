// Output register and per-lane credit counters of one port
module kz_output_port
  import kz_pkg::*;
#(
  parameter kz_cfg_t     Cfg       = KzDefaultCfg,
  parameter type         flit_t    = kz_flit_t,
  parameter type         credit_t  = kz_credit_t,
  parameter int unsigned PortIndex = 0
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  flit_t                           flit_i,
  input  kz_xbar_sel_t                    sel_i,
  output flit_t                           flit_o,
  input  credit_t                         credit_i,
  input  logic                            rx_live_i,
  input  logic                            tx_live_i,
  input  logic             [NumLanes-1:0] credit_take_i,
  output kz_credit_state_t                credit_state_o,
  output kz_resident_delta_t              count_o,
  output kz_out_events_t                  events_o
);

  typedef logic [CreditWidth-1:0] count_t;

  // Buffer depth behind this port per lane, the egress buffers for port 0
  localparam bit IsLocal = PortIndex == PortLocal;
  localparam int unsigned AdaptiveDepth = IsLocal ? Cfg.EgressAdaptiveDepth : Cfg.AdaptiveDepth;
  localparam int unsigned EscapeDepth = IsLocal ? Cfg.EgressEscapeDepth : Cfg.EscapeDepth;
  localparam int unsigned ControlDepth = IsLocal ? Cfg.EgressControlDepth : Cfg.ControlDepth;
  localparam count_t [NumLanes-1:0] LaneDepth = {
    count_t'(ControlDepth), count_t'(EscapeDepth), count_t'(AdaptiveDepth)
  };

  flit_t                 flit_q;
  count_t [NumLanes-1:0] count_q;
  flit_t                 flit_d;
  count_t [NumLanes-1:0] count_without_take;
  count_t [NumLanes-1:0] count_with_take;
  count_t [NumLanes-1:0] count_d;

  // Output register, nothing is sent while the link is down
  always_comb begin
    flit_d = flit_i;
    flit_d.valid = flit_i.valid && tx_live_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_q <= '0;
    end else begin
      flit_q <= flit_d;
    end
  end

  assign flit_o = flit_q;

  // Credit counters, held at zero while the link is down. The take arrives
  // late from the allocator, so both outcomes are formed first and the take
  // only selects between them.
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      count_t stepped_up;
      count_t stepped_down;
      stepped_up = count_q[lane] + 1'b1;
      stepped_down = count_q[lane] - 1'b1;
      count_without_take[lane] = credit_i.credit[lane] ? stepped_up : count_q[lane];
      count_with_take[lane] = credit_i.credit[lane] ? count_q[lane] : stepped_down;
      count_d[lane] = !rx_live_i ? '0 :
          credit_take_i[lane] ? count_with_take[lane] : count_without_take[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign credit_state_o.count = count_q;

  // Drain and held-head counting, not yet driven
  /* verilator lint_off UNUSEDSIGNAL */
  kz_xbar_sel_t sel_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign sel_unused = sel_i;
  assign count_o = '0;
  assign events_o = '0;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned CountLimit = 1 << CreditWidth;
  localparam bit DepthsFit = AdaptiveDepth < CountLimit && EscapeDepth < CountLimit &&
      ControlDepth < CountLimit;

  initial begin
    a_depth_fits :
    assert (DepthsFit)
    else $fatal(1, "lane depth does not fit the credit counter");
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_assert
    a_count_in_depth :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[lane] <= LaneDepth[lane]);
    a_take_with_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_take_i[lane] |-> count_q[lane] != '0);
    a_credit_in_depth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_live_i && credit_i.credit[lane] && !credit_take_i[lane]
      |-> count_q[lane] < LaneDepth[lane]);
    a_dead_link_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rx_live_i |=> count_q[lane] == '0);
  end
  a_send_while_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flit_o.valid |-> $past(tx_live_i));
`endif

endmodule
