// Reset, register port and interrupt of one link layer in the network testbench
interface kz_tb_link_end_if
  import kz_pkg::*;
(
  input logic clk_i
);
  logic        rst_n = 1'b1;
  kz_apb_req_t apb_req = '0;
  kz_apb_rsp_t apb_rsp;
  logic        irq;
  logic        link_up;

  // Reset falls just after time zero, so that the asynchronous reset is taken before the first
  // clock edge
  initial #0.5 rst_n = 1'b0;
endinterface
