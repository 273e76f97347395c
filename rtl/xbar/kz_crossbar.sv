module kz_crossbar
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg    = KzDefaultCfg,
  parameter type     flit_t = kz_flit_t
) (
  input  flit_t        [NumPorts-1:0] flit_i,
  input  kz_xbar_sel_t [NumPorts-1:0] sel_i,
  output flit_t        [NumPorts-1:0] flit_o
);
endmodule
