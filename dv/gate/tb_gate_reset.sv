// Synthesized router from unknown state: every control output must be known once reset is asserted

module tb_gate_reset;
  import kz_pkg::*;

  localparam int ResetCycles = 8;
  localparam int RunCycles = 200;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  kz_flit_t [NumNetPorts-1:0] net_flit_in;
  kz_credit_t [NumNetPorts-1:0] net_credit_out;
  kz_flit_t [NumNetPorts-1:0] net_flit_out;
  kz_credit_t [NumNetPorts-1:0] net_credit_in;
  logic [NumNetPorts-1:0] net_link_up;
  logic [NumNetPorts-1:0] net_ready;
  kz_axis_in_req_t ingress_req;
  kz_axis_rsp_t ingress_rsp;
  kz_axis_out_req_t egress_req;
  kz_axis_rsp_t egress_rsp;
  kz_apb_req_t apb_req;
  kz_apb_rsp_t apb_rsp;
  logic irq;

  kz_gate_node #(.Netlist(1'b1)) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .net_flit_i   (net_flit_in),
    .net_credit_o (net_credit_out),
    .net_flit_o   (net_flit_out),
    .net_credit_i (net_credit_in),
    .net_link_up_i(net_link_up),
    .net_ready_o  (net_ready),
    .ingress_req_i(ingress_req),
    .ingress_rsp_o(ingress_rsp),
    .egress_req_o (egress_req),
    .egress_rsp_i (egress_rsp),
    .apb_req_i    (apb_req),
    .apb_rsp_o    (apb_rsp),
    .irq_o        (irq)
  );

  // Control outputs, in one word for the X check
  logic [NumNetPorts-1:0] flit_valid;
  logic [NumNetPorts*NumLanes-1:0] credit;
  always_comb begin
    for (int p = 0; p < NumNetPorts; p++) begin
      flit_valid[p] = net_flit_out[p].valid;
      credit[p*NumLanes+:NumLanes] = net_credit_out[p].credit;
    end
  end
  localparam int ControlWidth = 2 * NumNetPorts + NumNetPorts * NumLanes + 5;
  wire [ControlWidth-1:0] control = {
    flit_valid, credit, net_ready, ingress_rsp.tready, egress_req.tvalid, irq,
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
        $display("cycle %0d reset %b: unknown control output valid %b credit %b ready %b tready %b tvalid %b irq %b pready %b pslverr %b",
                 cycle, rst_n, flit_valid, credit, net_ready, ingress_rsp.tready, egress_req.tvalid,
                 irq, apb_rsp.pready, apb_rsp.pslverr);
    end
  end

  // Idle inputs, links down, reset asserted from time 0
  initial begin
    rst_n = 1'b0;
    net_flit_in = '0;
    net_credit_in = '0;
    net_link_up = '0;
    ingress_req = '0;
    egress_rsp = '0;
    apb_req = '0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (RunCycles) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d cycles with an unknown control output", errors);
    end
    $finish;
  end
endmodule
