module kz_input_port
  import kz_pkg::*;
#(
  parameter kz_cfg_t     Cfg       = KzDefaultCfg,
  parameter type         flit_t    = kz_flit_t,
  parameter type         credit_t  = kz_credit_t,
  parameter int unsigned PortIndex = 0
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  flit_t                          flit_i,
  output credit_t                        credit_o,
  input  logic                           rx_live_i,
  input  logic                           tx_live_i,
  input  kz_node_cfg_t                   node_cfg_i,
  input  logic                           region_i,
  output kz_lookup_req_t                 lookup_req_o,
  input  logic                           lookup_gnt_i,
  input  kz_lookup_rsp_t                 lookup_rsp_i,
  output kz_vc_front_t    [NumLanes-1:0] front_o,
  input  logic            [NumLanes-1:0] grant_i,
  input  logic            [NumLanes-1:0] recover_i,
  output flit_t                          xbar_flit_o,
  output kz_port_events_t                events_o
);
endmodule
