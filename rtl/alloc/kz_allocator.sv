module kz_allocator
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg = KzDefaultCfg
) (
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
  input  threshold_t                                      threshold_i,
  input  kz_vc_front_t     [NumPorts-1:0][NumLanes-1:0]   front_i,
  output logic             [NumPorts-1:0][NumLanes-1:0]   grant_o,
  output logic             [NumPorts-1:0][NumLanes-1:0]   recover_o,
  input  port_mask_t                                      out_live_i,
  input  kz_credit_state_t [NumPorts-1:0]                 credit_i,
  output logic             [NumPorts-1:0][NumLanes-1:0]   credit_take_o,
  output kz_xbar_sel_t     [NumPorts-1:0]                 xbar_sel_o
);
endmodule
