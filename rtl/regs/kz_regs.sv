module kz_regs
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg       = KzDefaultCfg,
  parameter type     apb_req_t = kz_apb_req_t,
  parameter type     apb_rsp_t = kz_apb_rsp_t
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  apb_req_t                         apb_req_i,
  output apb_rsp_t                         apb_rsp_o,
  output kz_node_cfg_t                     node_cfg_o,
  output kz_cfg_req_t                      cfg_req_o,
  input  kz_cfg_rsp_t                      cfg_rsp_i,
  input  kz_bank_t         [NumBanks-1:0]  bank_i,
  input  net_mask_t                        link_up_i,
  input  net_mask_t                        link_live_i,
  input  kz_port_events_t  [NumPorts-1:0]  port_events_i,
  input  kz_local_events_t                 local_events_i,
  output logic                             irq_o
);
endmodule
