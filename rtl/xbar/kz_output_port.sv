module kz_output_port
  import kz_pkg::*;
#(
  parameter kz_cfg_t     Cfg       = KzDefaultCfg,
  parameter type         flit_t    = kz_flit_t,
  parameter type         credit_t  = kz_credit_t,
  parameter int unsigned PortIndex = 0
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  flit_t                           flit_i,
  output flit_t                           flit_o,
  input  credit_t                         credit_i,
  input  logic                            rx_live_i,
  input  logic                            tx_live_i,
  input  logic             [NumLanes-1:0] credit_take_i,
  output kz_credit_state_t                credit_state_o
);
endmodule
