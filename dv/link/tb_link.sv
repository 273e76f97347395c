// Two link layers joined by PHY models, each facing a router model

module tb_link;
  import kz_pkg::*;
  import kz_ll_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  kz_link_tb_if     tb_if (.clk_i(clk));
  kz_link_tb_end_if end_a (.clk_i(clk));
  kz_link_tb_end_if end_b (.clk_i(clk));
  kz_link_tb_phy_if phy_ab (.clk_i(clk));
  kz_link_tb_phy_if phy_ba (.clk_i(clk));

  always @(posedge clk) tb_if.cycle <= tb_if.cycle + 1;

  kz_ll_phy_t             tx_a;
  kz_ll_phy_t             tx_b;
  kz_ll_phy_t             rx_a;
  kz_ll_phy_t             rx_b;
  logic [NumPhyLanes-1:0] lane_ok_a;
  logic [NumPhyLanes-1:0] lane_ok_b;

  // The gate-level run puts the synthesized netlist at end A (dv/gate/link.f)
`ifdef KZ_TB_LINK_A_NETLIST
  kz_link_netlist u_link_a (
`else
  kz_link u_link_a (
`endif
    .clk_i          (clk),
    .rst_ni         (end_a.rst_n),
    .router_flit_i  (end_a.router_flit_i),
    .router_credit_i(end_a.router_credit_i),
    .router_ready_i (end_a.router_ready_i),
    .router_flit_o  (end_a.router_flit_o),
    .router_credit_o(end_a.router_credit_o),
    .link_up_o      (end_a.link_up),
    .phy_tx_o       (tx_a),
    .phy_rx_i       (rx_a),
    .phy_lane_ok_i  (lane_ok_a),
    .apb_req_i      (end_a.apb_req),
    .apb_rsp_o      (end_a.apb_rsp),
    .irq_o          (end_a.irq)
  );

  kz_link u_link_b (
    .clk_i          (clk),
    .rst_ni         (end_b.rst_n),
    .router_flit_i  (end_b.router_flit_i),
    .router_credit_i(end_b.router_credit_i),
    .router_ready_i (end_b.router_ready_i),
    .router_flit_o  (end_b.router_flit_o),
    .router_credit_o(end_b.router_credit_o),
    .link_up_o      (end_b.link_up),
    .phy_tx_o       (tx_b),
    .phy_rx_i       (rx_b),
    .phy_lane_ok_i  (lane_ok_b),
    .apb_req_i      (end_b.apb_req),
    .apb_rsp_o      (end_b.apb_rsp),
    .irq_o          (end_b.irq)
  );

  kz_link_tb_phy u_phy_ab (
    .clk_i    (clk),
    .cycle_i  (tb_if.cycle),
    .tx_i     (tx_a),
    .rx_o     (rx_b),
    .lane_ok_o(lane_ok_b),
    .ctl      (phy_ab)
  );

  kz_link_tb_phy u_phy_ba (
    .clk_i    (clk),
    .cycle_i  (tb_if.cycle),
    .tx_i     (tx_b),
    .rx_o     (rx_a),
    .lane_ok_o(lane_ok_a),
    .ctl      (phy_ba)
  );

  // Reset falls just after time zero, so that the asynchronous reset is taken before the first edge
  initial begin
    #0.5;
    end_a.rst_n = 1'b0;
    end_b.rst_n = 1'b0;
  end

  // Nothing leaves a link layer in reset
  function automatic void check_reset(string name, logic rst_n, kz_ll_phy_t tx,
                                      logic link_up, kz_flit_t flit, kz_credit_t credit,
                                      kz_apb_rsp_t rsp);
    if (rst_n === 1'b1) return;
    for (int lane = 0; lane < NumPhyLanes; lane++)
      if (tx[lane].valid !== 1'b0)
        kz_link_tb_pkg::tb_error($sformatf("%s in reset: lane %0d valid %b", name, lane, tx[lane].valid));
    if (link_up !== 1'b0 || flit.valid !== 1'b0 || credit.credit !== '0 || rsp.pready !== 1'b0)
      kz_link_tb_pkg::tb_error($sformatf("%s in reset: link_up %b flit valid %b credit %b PREADY %b", name,
                                         link_up, flit.valid, credit.credit, rsp.pready));
  endfunction

  always @(posedge clk) begin
    check_reset("A", end_a.rst_n, tx_a, end_a.link_up, end_a.router_flit_o,
                end_a.router_credit_o, end_a.apb_rsp);
    check_reset("B", end_b.rst_n, tx_b, end_b.link_up, end_b.router_flit_o,
                end_b.router_credit_o, end_b.apb_rsp);
  end

  function automatic void finish_test();
    if (kz_link_tb_pkg::error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", kz_link_tb_pkg::error_count);
    $finish;
  endfunction

  // Coverage samples at the falling edge, when the pins and the PHY model have settled.
  // A netlist at end A has no internal duplicate signal.
  logic duplicate_a;
`ifdef KZ_TB_LINK_A_NETLIST
  assign duplicate_a = 1'b0;
`else
  assign duplicate_a = u_link_a.duplicate;
`endif

  always @(negedge clk)
    if (kz_link_tb_pkg::coverage != null)
      kz_link_tb_pkg::coverage.step(duplicate_a, u_link_b.duplicate);

  // Watchdog: a test that hangs fails here
  int unsigned max_cycles = 200000;
  always @(posedge clk)
    if (tb_if.cycle == max_cycles) begin
      kz_link_tb_pkg::tb_error($sformatf("cycle limit of %0d reached", max_cycles));
      finish_test();
    end

  initial begin
    static string test_name = "link_smoke";
    kz_link_tb_pkg::kz_link_tb_env env;
    kz_link_tb_pkg::kz_link_tb_tests tests;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    kz_link_tb_pkg::tb_vif = tb_if;
    kz_link_tb_pkg::end_vif[0] = end_a;
    kz_link_tb_pkg::end_vif[1] = end_b;
    kz_link_tb_pkg::phy_vif[0] = phy_ab;
    kz_link_tb_pkg::phy_vif[1] = phy_ba;

    kz_link_tb_pkg::coverage = new();
    env = new();
    tests = new(env);
    fork
      env.run();
    join_none
    if (!kz_link_tb_pkg::kz_link_tb_tests::known(test_name))
      kz_link_tb_pkg::tb_error($sformatf("unknown test %s", test_name));
    else
      tests.run(test_name);
    finish_test();
  end
endmodule
