// Synthesized link layer from unknown state: every control output must be known once reset is asserted

module tb_gate_link_reset;
  import kz_pkg::*;
  import kz_ll_pkg::*;

  localparam int ResetCycles = 8;
  localparam int RunCycles = 200;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  kz_flit_t router_flit_in;
  kz_credit_t router_credit_in;
  logic router_ready;
  kz_flit_t router_flit_out;
  kz_credit_t router_credit_out;
  logic link_up;
  kz_ll_phy_t phy_tx;
  kz_ll_phy_t phy_rx;
  phy_mask_t lane_ok;
  kz_apb_req_t apb_req;
  kz_apb_rsp_t apb_rsp;
  logic irq;

  kz_link_netlist u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .router_flit_i  (router_flit_in),
    .router_credit_i(router_credit_in),
    .router_ready_i (router_ready),
    .router_flit_o  (router_flit_out),
    .router_credit_o(router_credit_out),
    .link_up_o      (link_up),
    .phy_tx_o       (phy_tx),
    .phy_rx_i       (phy_rx),
    .phy_lane_ok_i  (lane_ok),
    .apb_req_i      (apb_req),
    .apb_rsp_o      (apb_rsp),
    .irq_o          (irq)
  );

  // Control outputs, in one word for the X check
  phy_mask_t tx_valid;
  always_comb begin
    for (int lane = 0; lane < NumPhyLanes; lane++) tx_valid[lane] = phy_tx[lane].valid;
  end
  localparam int ControlWidth = NumPhyLanes + NumLanes + 5;
  wire [ControlWidth-1:0] control = {
    tx_valid, router_flit_out.valid, router_credit_out.credit, link_up, irq,
    apb_rsp.pready, apb_rsp.pslverr
  };

  int errors = 0;
  int cycle = 0;

  // From the first edge in reset on, nothing may be unknown
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 0 && $isunknown(control)) begin
      errors++;
      if (errors <= 10)
        $display("cycle %0d reset %b: unknown control output tx valid %b flit valid %b credit %b link_up %b irq %b pready %b pslverr %b",
                 cycle, rst_n, tx_valid, router_flit_out.valid, router_credit_out.credit, link_up,
                 irq, apb_rsp.pready, apb_rsp.pslverr);
    end
  end

  task automatic apb_write(logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data);
    apb_req <= '{psel: 1'b1, penable: 1'b0, pwrite: 1'b1, paddr: addr, pwdata: data,
                 pstrb: '1, pprot: '0};
    @(posedge clk);
    apb_req.penable <= 1'b1;
    @(posedge clk);
    apb_req <= '0;
  endtask

  // Reset asserted from time 0, lanes good, router ready and nothing received. The link
  // is enabled after reset, so that the controller starts training from unknown data state.
  initial begin
    rst_n = 1'b0;
    router_flit_in = '0;
    router_credit_in = '0;
    router_ready = 1'b1;
    phy_rx = '0;
    lane_ok = '1;
    apb_req = '0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    apb_write(LlRegCtrl, 1);
    repeat (RunCycles) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d cycles with an unknown control output", errors);
    end
    $finish;
  end
endmodule
