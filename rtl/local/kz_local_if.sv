module kz_local_if
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg            = KzDefaultCfg,
  parameter type     flit_t         = kz_flit_t,
  parameter type     credit_t       = kz_credit_t,
  parameter type     axis_in_req_t  = kz_axis_in_req_t,
  parameter type     axis_out_req_t = kz_axis_out_req_t,
  parameter type     axis_rsp_t     = kz_axis_rsp_t
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  kz_node_cfg_t     node_cfg_i,
  input  epoch_t           current_epoch_i,
  input  axis_in_req_t     ingress_req_i,
  output axis_rsp_t        ingress_rsp_o,
  output axis_out_req_t    egress_req_o,
  input  axis_rsp_t        egress_rsp_i,
  output flit_t            inject_flit_o,
  input  credit_t          inject_credit_i,
  input  flit_t            eject_flit_i,
  output credit_t          eject_credit_o,
  output node_t            dead_addr_o,
  input  logic             dead_i,
  output kz_local_events_t events_o
);
endmodule
