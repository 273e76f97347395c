// Cycle count of the link testbench
interface kz_link_tb_if (
  input logic clk_i
);
  int unsigned cycle = 0;
endinterface
