// Cycle count of the all-reduce testbench
interface kz_ar_tb_if (
  input logic clk_i
);
  int unsigned cycle = 0;
endinterface
