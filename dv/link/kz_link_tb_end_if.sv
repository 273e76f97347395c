// Pins of one link end and its router as the testbench sees them
interface kz_link_tb_end_if
  import kz_pkg::*;
(
  input logic clk_i
);
  logic        rst_n = 1'b1;
  kz_flit_t    router_flit_i = '0;
  kz_credit_t  router_credit_i = '0;
  logic        router_ready_i = 1'b1;
  kz_flit_t    router_flit_o;
  kz_credit_t  router_credit_o;
  logic        link_up;
  kz_apb_req_t apb_req = '0;
  kz_apb_rsp_t apb_rsp;
  logic        irq;
endinterface
