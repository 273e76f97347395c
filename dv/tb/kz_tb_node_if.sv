// Pins of one router as the testbench agents see them
interface kz_tb_node_if
  import kz_pkg::*;
(
  input logic clk_i
);
  logic             rst_n = 1'b0;
  kz_axis_in_req_t  ingress_req;
  kz_axis_rsp_t     ingress_rsp;
  kz_axis_out_req_t egress_req;
  kz_axis_rsp_t     egress_rsp;
  kz_apb_req_t      apb_req;
  kz_apb_rsp_t      apb_rsp;
  logic             irq;
endinterface
