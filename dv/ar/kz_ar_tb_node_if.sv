// Pins of one engine as the testbench agents see them
interface kz_ar_tb_node_if
  import kz_pkg::*;
  import kz_ar_pkg::*;
(
  input logic clk_i
);
  logic             rst_n;
  kz_axis_in_req_t  host_in_req;
  kz_axis_rsp_t     host_in_rsp;
  kz_axis_out_req_t host_out_req;
  kz_axis_rsp_t     host_out_rsp;
  kz_axis_in_req_t  rtr_in_req;
  kz_axis_rsp_t     rtr_in_rsp;
  kz_axis_out_req_t rtr_out_req;
  kz_axis_rsp_t     rtr_out_rsp;
  kz_ar_axi_req_t   axi_req;
  kz_ar_axi_rsp_t   axi_rsp;
  kz_apb_req_t      apb_req;
  kz_apb_rsp_t      apb_rsp;
  logic             irq;
endinterface
