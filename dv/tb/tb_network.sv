// Torus of routers with link models, driven by the network test environment

`ifndef KZ_TB_KX
`define KZ_TB_KX 4
`endif
`ifndef KZ_TB_KY
`define KZ_TB_KY 4
`endif
`ifndef KZ_TB_KZ
`define KZ_TB_KZ 1
`endif

// The router of each node, a prebuilt library in the Verilator build
`ifndef KZ_TB_ROUTER
`define KZ_TB_ROUTER kz_tb_router
`endif

// The all-reduce engine of each node, a prebuilt library in the Verilator build
`ifndef KZ_TB_AR_ENGINE
`define KZ_TB_AR_ENGINE kz_tb_ar_engine
`endif

module tb_network;
  import kz_pkg::*;

  localparam int RadixX = `KZ_TB_KX;
  localparam int RadixY = `KZ_TB_KY;
  localparam int RadixZ = `KZ_TB_KZ;
  localparam int Nodes = RadixX * RadixY * RadixZ;
  localparam int Ends = Nodes * NumNetPorts;

  // Index of the neighbour in the plus direction of one dimension, x fastest
  function automatic int plus_neighbour(int index, int dim);
    int x = index % RadixX;
    int y = (index / RadixX) % RadixY;
    int z = index / (RadixX * RadixY);
    case (dim)
      0: x = (x + 1) % RadixX;
      1: y = (y + 1) % RadixY;
      default: z = (z + 1) % RadixZ;
    endcase
    return x + RadixX * (y + RadixY * z);
  endfunction

  logic clk = 1'b0;
  always #1 clk = ~clk;

  kz_tb_net_if net_if (.clk_i(clk));

  initial net_if.cycle = 0;
  always @(posedge clk) net_if.cycle <= net_if.cycle + 1;

`ifdef KZ_TB_AR
  kz_ar_tb_if ar_tb_if (.clk_i(clk));

  always @(posedge clk) ar_tb_if.cycle <= ar_tb_if.cycle + 1;
`endif

  // Link ends, index * 6 + port - 1
  kz_flit_t   end_flit_out  [Ends];
  kz_flit_t   end_flit_in   [Ends];
  kz_credit_t end_credit_out[Ends];
  kz_credit_t end_credit_in [Ends];
  logic       end_link_up   [Ends];
  logic       end_ready     [Ends];

  // Routers
  for (genvar n = 0; n < Nodes; n++) begin : g_node
    kz_tb_node_if node_if (.clk_i(clk));

    kz_flit_t   [NumNetPorts-1:0] flit_in;
    kz_flit_t   [NumNetPorts-1:0] flit_out;
    kz_credit_t [NumNetPorts-1:0] credit_in;
    kz_credit_t [NumNetPorts-1:0] credit_out;
    logic       [NumNetPorts-1:0] link_up;
    logic       [NumNetPorts-1:0] ready;

    always_comb begin
      for (int p = 0; p < NumNetPorts; p++) begin
        flit_in[p] = end_flit_in[n*NumNetPorts+p];
        credit_in[p] = end_credit_in[n*NumNetPorts+p];
        link_up[p] = end_link_up[n*NumNetPorts+p];
      end
    end

    for (genvar p = 0; p < NumNetPorts; p++) begin : g_port
      assign end_flit_out[n*NumNetPorts+p] = flit_out[p];
      assign end_credit_out[n*NumNetPorts+p] = credit_out[p];
      assign end_ready[n*NumNetPorts+p] = ready[p];
      assign net_if.link_up[n*NumNetPorts+p] = end_link_up[n*NumNetPorts+p];
    end

`ifdef KZ_TB_AR
    // The engine sits between the host agents and the router's local port, and shares the
    // router's reset, so a node that dies takes its engine along. Its reset falls just after
    // time zero, because the engine's assertions check its RAM controls from the first edge
    // on and the routers' reset has no falling edge.
    kz_ar_tb_node_if  ar_if (.clk_i(clk));
    kz_axis_in_req_t  local_in_req;
    kz_axis_rsp_t     local_in_rsp;
    kz_axis_out_req_t local_out_req;
    kz_axis_rsp_t     local_out_rsp;
    logic             power_on = 1'b1;

    initial #0.5 power_on = 1'b0;
    assign ar_if.rst_n = power_on || node_if.rst_n;

    `KZ_TB_AR_ENGINE u_engine (
      .clk_i         (clk),
      .rst_ni        (ar_if.rst_n),
      .host_in_req_i (node_if.ingress_req),
      .host_in_rsp_o (node_if.ingress_rsp),
      .host_out_req_o(node_if.egress_req),
      .host_out_rsp_i(node_if.egress_rsp),
      .rtr_in_req_o  (ar_if.rtr_in_req),
      .rtr_in_rsp_i  (ar_if.rtr_in_rsp),
      .rtr_out_req_i (ar_if.rtr_out_req),
      .rtr_out_rsp_o (ar_if.rtr_out_rsp),
      .axi_req_o     (ar_if.axi_req),
      .axi_rsp_i     (ar_if.axi_rsp),
      .apb_req_i     (ar_if.apb_req),
      .apb_rsp_o     (ar_if.apb_rsp),
      .irq_o         (ar_if.irq)
    );

    kz_tb_ar_tunnel #(
      .Index(n)
    ) u_tunnel (
      .clk_i        (clk),
      .rst_ni       (ar_if.rst_n),
      .eng_in_req_i (ar_if.rtr_in_req),
      .eng_in_rsp_o (ar_if.rtr_in_rsp),
      .eng_out_req_o(ar_if.rtr_out_req),
      .eng_out_rsp_i(ar_if.rtr_out_rsp),
      .rtr_in_req_o (local_in_req),
      .rtr_in_rsp_i (local_in_rsp),
      .rtr_out_req_i(local_out_req),
      .rtr_out_rsp_o(local_out_rsp)
    );

    initial kz_tb_ar_pkg::ar_vif[n] = ar_if;
`endif

`ifdef KZ_TB_GATE_NODE
    // One node runs the synthesized netlist
    kz_gate_node #(.Netlist(n == `KZ_TB_GATE_NODE)) u_router (
`else
    `KZ_TB_ROUTER u_router (
`endif
      .clk_i        (clk),
      .rst_ni       (node_if.rst_n),
      .net_flit_i   (flit_in),
      .net_credit_o (credit_out),
      .net_flit_o   (flit_out),
      .net_credit_i (credit_in),
      .net_link_up_i(link_up),
      .net_ready_o  (ready),
`ifdef KZ_TB_AR
      .ingress_req_i(local_in_req),
      .ingress_rsp_o(local_in_rsp),
      .egress_req_o (local_out_req),
      .egress_rsp_i (local_out_rsp),
`else
      .ingress_req_i(node_if.ingress_req),
      .ingress_rsp_o(node_if.ingress_rsp),
      .egress_req_o (node_if.egress_req),
      .egress_rsp_i (node_if.egress_rsp),
`endif
      .apb_req_i    (node_if.apb_req),
      .apb_rsp_o    (node_if.apb_rsp),
      .irq_o        (node_if.irq)
    );

    initial kz_tb_pkg::node_vif[n] = node_if;

    // Nothing leaves a router, and no transfer completes, while it is in reset
    int unsigned reset_cycles = 0;
    always @(posedge clk) begin
      reset_cycles <= node_if.rst_n === 1'b1 ? 0 : reset_cycles + 1;
      if (reset_cycles > 0 && node_if.rst_n !== 1'b1) begin
        if (node_if.ingress_rsp.tready !== 1'b0 || node_if.egress_req.tvalid !== 1'b0 ||
            node_if.apb_rsp.pready !== 1'b0 || ready !== '0)
          kz_tb_pkg::tb_error($sformatf("node index %0d in reset: TREADY %b TVALID %b PREADY %b ready %b",
                                        n, node_if.ingress_rsp.tready, node_if.egress_req.tvalid,
                                        node_if.apb_rsp.pready, ready));
        for (int p = 0; p < NumNetPorts; p++)
          if (flit_out[p].valid !== 1'b0 || credit_out[p].credit !== '0)
            kz_tb_pkg::tb_error($sformatf("node index %0d port %0d sends in reset", n, p + 1));
      end
    end
  end

  // Links, each built from the plus port of its lower node
  for (genvar n = 0; n < Nodes; n++) begin : g_link
    for (genvar dim = 0; dim < 3; dim++) begin : g_dim
      localparam int Radix = dim == 0 ? RadixX : (dim == 1 ? RadixY : RadixZ);
      localparam int PlusPort = 2 * dim + 1;
      localparam int PlusEnd = n * NumNetPorts + PlusPort - 1;
      localparam int MinusEnd = n * NumNetPorts + PlusPort;

      if (Radix > 1) begin : g_built
        localparam int Peer = plus_neighbour(n, dim);
        localparam int PeerEnd = Peer * NumNetPorts + PlusPort;

`ifdef KZ_TB_LINK_LAYER
        kz_tb_link_layer #(
          .NodeA(n),
          .PortA(PlusPort),
          .NodeB(Peer),
          .PortB(PlusPort + 1),
          .EndA (PlusEnd),
          .EndB (PeerEnd)
        ) u_link (
          .clk_i       (clk),
          .cycle_i     (net_if.cycle),
          .fail_i      (net_if.fail[PlusEnd] || net_if.fail[PeerEnd]),
          .latency_ab_i(net_if.latency[PlusEnd]),
          .latency_ba_i(net_if.latency[PeerEnd]),
          .ready_a_i   (end_ready[PlusEnd]),
          .flit_a_i    (end_flit_out[PlusEnd]),
          .credit_a_i  (end_credit_out[PlusEnd]),
          .flit_a_o    (end_flit_in[PlusEnd]),
          .credit_a_o  (end_credit_in[PlusEnd]),
          .link_up_a_o (end_link_up[PlusEnd]),
          .credits_a_o (net_if.credits[PlusEnd]),
          .flits_a_o   (net_if.flits[PlusEnd]),
          .ready_b_i   (end_ready[PeerEnd]),
          .flit_b_i    (end_flit_out[PeerEnd]),
          .credit_b_i  (end_credit_out[PeerEnd]),
          .flit_b_o    (end_flit_in[PeerEnd]),
          .credit_b_o  (end_credit_in[PeerEnd]),
          .link_up_b_o (end_link_up[PeerEnd]),
          .credits_b_o (net_if.credits[PeerEnd]),
          .flits_b_o   (net_if.flits[PeerEnd])
        );
`else
        kz_tb_link #(
          .NodeA(n),
          .PortA(PlusPort),
          .NodeB(Peer),
          .PortB(PlusPort + 1)
        ) u_link (
          .clk_i            (clk),
          .fail_i           (net_if.fail[PlusEnd] || net_if.fail[PeerEnd]),
          .ready_a_i        (end_ready[PlusEnd]),
          .ready_b_i        (end_ready[PeerEnd]),
          .skew_a_i         (net_if.skew[PlusEnd]),
          .skew_b_i         (net_if.skew[PeerEnd]),
          .drop_skew_a_i    (net_if.drop_skew[PlusEnd]),
          .drop_skew_b_i    (net_if.drop_skew[PeerEnd]),
          .latency_ab_i     (net_if.latency[PlusEnd]),
          .latency_ba_i     (net_if.latency[PeerEnd]),
          .trip_lane_a_i    (net_if.trip_lane[PlusEnd]),
          .trip_beat_a_i    (net_if.trip_beat[PlusEnd]),
          .trip_id_a_i      (net_if.trip_id[PlusEnd]),
          .trip_hold_a_i    (net_if.trip_hold[PlusEnd]),
          .trip_lane_b_i    (net_if.trip_lane[PeerEnd]),
          .trip_beat_b_i    (net_if.trip_beat[PeerEnd]),
          .trip_id_b_i      (net_if.trip_id[PeerEnd]),
          .trip_hold_b_i    (net_if.trip_hold[PeerEnd]),
          .stray_flit_a_i   (net_if.stray_flit[PlusEnd]),
          .stray_credit_a_i (net_if.stray_credit[PlusEnd]),
          .stray_flit_b_i   (net_if.stray_flit[PeerEnd]),
          .stray_credit_b_i (net_if.stray_credit[PeerEnd]),
          .flit_a_i         (end_flit_out[PlusEnd]),
          .credit_a_i       (end_credit_out[PlusEnd]),
          .flit_a_o         (end_flit_in[PlusEnd]),
          .credit_a_o       (end_credit_in[PlusEnd]),
          .link_up_a_o      (end_link_up[PlusEnd]),
          .credits_a_o      (net_if.credits[PlusEnd]),
          .flits_a_o        (net_if.flits[PlusEnd]),
          .flit_b_i         (end_flit_out[PeerEnd]),
          .credit_b_i       (end_credit_out[PeerEnd]),
          .flit_b_o         (end_flit_in[PeerEnd]),
          .credit_b_o       (end_credit_in[PeerEnd]),
          .link_up_b_o      (end_link_up[PeerEnd]),
          .credits_b_o      (net_if.credits[PeerEnd]),
          .flits_b_o        (net_if.flits[PeerEnd])
        );
`endif
        assign net_if.built[PlusEnd] = 1'b1;
        assign net_if.built[MinusEnd] = 1'b1;
      end else begin : g_absent
        // Absent dimension: its ports never come up
        assign end_flit_in[PlusEnd] = '0;
        assign end_flit_in[MinusEnd] = '0;
        assign end_credit_in[PlusEnd] = '0;
        assign end_credit_in[MinusEnd] = '0;
        assign end_link_up[PlusEnd] = 1'b0;
        assign end_link_up[MinusEnd] = 1'b0;
        assign net_if.built[PlusEnd] = 1'b0;
        assign net_if.built[MinusEnd] = 1'b0;
      end
    end
  end

  function automatic void finish_test();
    int unsigned errors = kz_tb_pkg::error_count;
`ifdef KZ_TB_AR
    errors += kz_ar_tb_pkg::error_count;
`endif
    if (kz_tb_pkg::scoreboard != null) kz_tb_pkg::scoreboard.summary();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endfunction

  // The testbench's own cycle limit
  int unsigned max_cycles = 400000;
  always @(posedge clk)
    if (net_if.cycle == max_cycles) begin
      kz_tb_pkg::tb_error($sformatf("cycle limit of %0d reached", max_cycles));
      finish_test();
    end

  initial begin
    static string test_name = "smoke";
    kz_tb_pkg::kz_tb_env env;
    kz_tb_pkg::kz_tb_tests tests;
    kz_tb_pkg::kz_tb_tests_fault fault_tests;
`ifdef KZ_TB_LINK_LAYER
    kz_tb_link_pkg::kz_tb_tests_link link_tests;
`endif
`ifdef KZ_TB_AR
    kz_tb_ar_pkg::kz_tb_tests_ar ar_tests;
    kz_ar_tb_pkg::tb_vif = ar_tb_if;
`endif

    kz_tb_pkg::net_vif = net_if;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));

    // The generated blocks hand over their interfaces at time 0
    #0.1;
    env = new(RadixX, RadixY, RadixZ);
    tests = new(env);
    fork
      env.run_agents();
    join_none
    $display("test %s on a %0dx%0dx%0d network, detour table %0d, control relay %0d", test_name,
             RadixX, RadixY, RadixZ, KzDefaultCfg.DetourTable, KzDefaultCfg.ControlRelay);
    // The fault tests are built only when run, so the other tests keep their random streams
`ifdef KZ_TB_AR
    if (kz_tb_ar_pkg::kz_tb_tests_ar::has(test_name)) begin
      ar_tests = new(env);
      ar_tests.run_ar(test_name);
    end else
`endif
`ifdef KZ_TB_LINK_LAYER
    if (kz_tb_link_pkg::kz_tb_tests_link::has(test_name)) begin
      link_tests = new(env);
      link_tests.run_link(test_name);
    end else
`endif
    if (kz_tb_pkg::kz_tb_tests_fault::has(test_name)) begin
      fault_tests = new(env);
      fault_tests.run_fault(test_name);
    end else begin
      tests.run(test_name);
    end
    finish_test();
  end
endmodule
