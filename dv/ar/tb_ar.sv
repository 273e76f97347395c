// All-reduce engines around a network model, each with its memory, host and firmware agents

`ifndef KZ_AR_TB_ENGINES
`define KZ_AR_TB_ENGINES 16
`endif

module tb_ar;
  import kz_pkg::*;
  import kz_ar_pkg::*;

  localparam int Engines = `KZ_AR_TB_ENGINES;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  kz_ar_tb_if tb_if (.clk_i(clk));

  always @(posedge clk) tb_if.cycle <= tb_if.cycle + 1;

  for (genvar e = 0; e < Engines; e++) begin : g_engine
    kz_ar_tb_node_if node_if (.clk_i(clk));

    kz_ar u_ar (
      .clk_i         (clk),
      .rst_ni        (node_if.rst_n),
      .host_in_req_i (node_if.host_in_req),
      .host_in_rsp_o (node_if.host_in_rsp),
      .host_out_req_o(node_if.host_out_req),
      .host_out_rsp_i(node_if.host_out_rsp),
      .rtr_in_req_o  (node_if.rtr_in_req),
      .rtr_in_rsp_i  (node_if.rtr_in_rsp),
      .rtr_out_req_i (node_if.rtr_out_req),
      .rtr_out_rsp_o (node_if.rtr_out_rsp),
      .axi_req_o     (node_if.axi_req),
      .axi_rsp_i     (node_if.axi_rsp),
      .apb_req_i     (node_if.apb_req),
      .apb_rsp_o     (node_if.apb_rsp),
      .irq_o         (node_if.irq)
    );

    initial kz_ar_tb_pkg::node_vif[e] = node_if;

    // Streams, the memory bus and APB are quiet in every cycle of a reset
    int unsigned reset_cycles = 0;
    always @(posedge clk) begin
      reset_cycles <= node_if.rst_n === 1'b1 ? 0 : reset_cycles + 1;
      if (node_if.rst_n === 1'b0) begin
        if (node_if.host_in_rsp.tready !== 1'b0 || node_if.rtr_out_rsp.tready !== 1'b0 ||
            node_if.host_out_req.tvalid !== 1'b0 || node_if.rtr_in_req.tvalid !== 1'b0)
          kz_ar_tb_pkg::tb_error($sformatf("engine %0d in reset: host TREADY %b TVALID %b, router TREADY %b TVALID %b",
                                           e, node_if.host_in_rsp.tready, node_if.host_out_req.tvalid,
                                           node_if.rtr_out_rsp.tready, node_if.rtr_in_req.tvalid));
        if (node_if.axi_req.aw_valid !== 1'b0 || node_if.axi_req.w_valid !== 1'b0 ||
            node_if.axi_req.ar_valid !== 1'b0 || node_if.axi_req.r_ready !== 1'b0 ||
            node_if.axi_req.b_ready !== 1'b0)
          kz_ar_tb_pkg::tb_error($sformatf("engine %0d in reset: AWVALID %b WVALID %b ARVALID %b RREADY %b BREADY %b",
                                           e, node_if.axi_req.aw_valid, node_if.axi_req.w_valid,
                                           node_if.axi_req.ar_valid, node_if.axi_req.r_ready,
                                           node_if.axi_req.b_ready));
        if (node_if.apb_rsp.pready !== 1'b0)
          kz_ar_tb_pkg::tb_error($sformatf("engine %0d in reset: PREADY %b", e, node_if.apb_rsp.pready));
      end
    end

    // Valid held until taken on every stream out of the engine
    kz_axis_in_req_t  host_q;
    kz_axis_out_req_t host_out_q;
    kz_axis_in_req_t  rtr_q;
    kz_ar_axi_req_t   axi_q;
    kz_ar_axi_rsp_t   axi_rsp_q;
    kz_axis_rsp_t     host_out_rsp_q;
    kz_axis_rsp_t     rtr_in_rsp_q;
    always @(posedge clk) begin
      if (node_if.rst_n === 1'b1 && reset_cycles == 0) begin
        if (host_out_q.tvalid === 1'b1 && host_out_rsp_q.tready !== 1'b1 &&
            (node_if.host_out_req.tvalid !== 1'b1 || node_if.host_out_req !== host_out_q))
          kz_ar_tb_pkg::tb_error($sformatf("engine %0d: host egress beat changed or dropped before it was taken", e));
        if (rtr_q.tvalid === 1'b1 && rtr_in_rsp_q.tready !== 1'b1 &&
            (node_if.rtr_in_req.tvalid !== 1'b1 || node_if.rtr_in_req !== rtr_q))
          kz_ar_tb_pkg::tb_error($sformatf("engine %0d: router ingress beat changed or dropped before it was taken", e));
        if (axi_q.ar_valid === 1'b1 && axi_rsp_q.ar_ready !== 1'b1 &&
            (node_if.axi_req.ar_valid !== 1'b1 || node_if.axi_req.ar !== axi_q.ar))
          kz_ar_tb_pkg::tb_error($sformatf("engine %0d: AR changed or dropped before it was taken", e));
        if (axi_q.aw_valid === 1'b1 && axi_rsp_q.aw_ready !== 1'b1 &&
            (node_if.axi_req.aw_valid !== 1'b1 || node_if.axi_req.aw !== axi_q.aw))
          kz_ar_tb_pkg::tb_error($sformatf("engine %0d: AW changed or dropped before it was taken", e));
        if (axi_q.w_valid === 1'b1 && axi_rsp_q.w_ready !== 1'b1 &&
            (node_if.axi_req.w_valid !== 1'b1 || node_if.axi_req.w !== axi_q.w))
          kz_ar_tb_pkg::tb_error($sformatf("engine %0d: W changed or dropped before it was taken", e));
      end
      host_out_q <= node_if.host_out_req;
      host_out_rsp_q <= node_if.host_out_rsp;
      rtr_q <= node_if.rtr_in_req;
      rtr_in_rsp_q <= node_if.rtr_in_rsp;
      axi_q <= node_if.axi_req;
      axi_rsp_q <= node_if.axi_rsp;
    end
  end

  // Reset falls just after time zero, so that the asynchronous reset is taken before the first edge
  initial begin
    #0.5;
    for (int e = 0; e < Engines; e++) kz_ar_tb_pkg::node_vif[e].rst_n = 1'b0;
  end

  function automatic void finish_test();
    if (kz_ar_tb_pkg::error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", kz_ar_tb_pkg::error_count);
    $finish;
  endfunction

  // Watchdog: a test that hangs fails here
  int unsigned max_cycles = 2000000;
  always @(posedge clk)
    if (tb_if.cycle == max_cycles) begin
      kz_ar_tb_pkg::tb_error($sformatf("cycle limit of %0d reached", max_cycles));
      if (kz_ar_tb_pkg::env != null) kz_ar_tb_pkg::env.hang_report();
      finish_test();
    end

  initial begin
    static string test_name = "ar_smoke";
    kz_ar_tb_pkg::kz_ar_tb_tests tests;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    kz_ar_tb_pkg::tb_vif = tb_if;
    #0.1;

    kz_ar_tb_pkg::env = new(Engines);
    tests = new(kz_ar_tb_pkg::env);
    fork
      kz_ar_tb_pkg::env.run();
    join_none
    if (!kz_ar_tb_pkg::kz_ar_tb_tests::known(test_name))
      kz_ar_tb_pkg::tb_error($sformatf("unknown test %s", test_name));
    else
      tests.run(test_name);
    finish_test();
  end
endmodule
