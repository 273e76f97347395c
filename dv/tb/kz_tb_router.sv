// The router with the package's default types, so that Verilator can build it once as a block
module kz_tb_router
  import kz_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  kz_flit_t         [NumNetPorts-1:0] net_flit_i,
  output kz_credit_t       [NumNetPorts-1:0] net_credit_o,
  output kz_flit_t         [NumNetPorts-1:0] net_flit_o,
  input  kz_credit_t       [NumNetPorts-1:0] net_credit_i,
  input  logic             [NumNetPorts-1:0] net_link_up_i,
  output logic             [NumNetPorts-1:0] net_ready_o,
  input  kz_axis_in_req_t                    ingress_req_i,
  output kz_axis_rsp_t                       ingress_rsp_o,
  output kz_axis_out_req_t                   egress_req_o,
  input  kz_axis_rsp_t                       egress_rsp_i,
  input  kz_apb_req_t                        apb_req_i,
  output kz_apb_rsp_t                        apb_rsp_o,
  output logic                               irq_o
);

  kz_router u_router (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .net_flit_i   (net_flit_i),
    .net_credit_o (net_credit_o),
    .net_flit_o   (net_flit_o),
    .net_credit_i (net_credit_i),
    .net_link_up_i(net_link_up_i),
    .net_ready_o  (net_ready_o),
    .ingress_req_i(ingress_req_i),
    .ingress_rsp_o(ingress_rsp_o),
    .egress_req_o (egress_req_o),
    .egress_rsp_i (egress_rsp_i),
    .apb_req_i    (apb_req_i),
    .apb_rsp_o    (apb_rsp_o),
    .irq_o        (irq_o)
  );

endmodule
