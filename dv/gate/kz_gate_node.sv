// One router of the network testbench, the RTL or the synthesized netlist

module kz_gate_node
  import kz_pkg::*;
#(
  parameter bit Netlist = 1'b0
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  kz_flit_t      [NumNetPorts-1:0] net_flit_i,
  output kz_credit_t    [NumNetPorts-1:0] net_credit_o,
  output kz_flit_t      [NumNetPorts-1:0] net_flit_o,
  input  kz_credit_t    [NumNetPorts-1:0] net_credit_i,
  input  logic          [NumNetPorts-1:0] net_link_up_i,
  output logic          [NumNetPorts-1:0] net_ready_o,
  input  kz_axis_in_req_t                 ingress_req_i,
  output kz_axis_rsp_t                    ingress_rsp_o,
  output kz_axis_out_req_t                egress_req_o,
  input  kz_axis_rsp_t                    egress_rsp_i,
  input  kz_apb_req_t                     apb_req_i,
  output kz_apb_rsp_t                     apb_rsp_o,
  output logic                            irq_o
);

  // The netlist has the same ports, each struct flattened to a vector of its width
  if (Netlist) begin : g_netlist
    kz_router_netlist u_netlist (.*);
  end else begin : g_rtl
    kz_router u_rtl (.*);
  end

endmodule
