// The all-reduce engine with the package's default types, so that Verilator can build it once as a block
module kz_tb_ar_engine
  import kz_pkg::*;
  import kz_ar_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  kz_axis_in_req_t  host_in_req_i,
  output kz_axis_rsp_t     host_in_rsp_o,
  output kz_axis_out_req_t host_out_req_o,
  input  kz_axis_rsp_t     host_out_rsp_i,
  output kz_axis_in_req_t  rtr_in_req_o,
  input  kz_axis_rsp_t     rtr_in_rsp_i,
  input  kz_axis_out_req_t rtr_out_req_i,
  output kz_axis_rsp_t     rtr_out_rsp_o,
  output kz_ar_axi_req_t   axi_req_o,
  input  kz_ar_axi_rsp_t   axi_rsp_i,
  input  kz_apb_req_t      apb_req_i,
  output kz_apb_rsp_t      apb_rsp_o,
  output logic             irq_o
);

  kz_ar u_ar (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .host_in_req_i (host_in_req_i),
    .host_in_rsp_o (host_in_rsp_o),
    .host_out_req_o(host_out_req_o),
    .host_out_rsp_i(host_out_rsp_i),
    .rtr_in_req_o  (rtr_in_req_o),
    .rtr_in_rsp_i  (rtr_in_rsp_i),
    .rtr_out_req_i (rtr_out_req_i),
    .rtr_out_rsp_o (rtr_out_rsp_o),
    .axi_req_o     (axi_req_o),
    .axi_rsp_i     (axi_rsp_i),
    .apb_req_i     (apb_req_i),
    .apb_rsp_o     (apb_rsp_o),
    .irq_o         (irq_o)
  );

endmodule
