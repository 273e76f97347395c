// Local interface: AXI4-Stream ingress into port 0 and egress from it, with the
// mailbox on port 0's control lane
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
  input  logic             epoch_change_i,
  input  flit_t            mbox_flit_i,
  output logic             mbox_ready_o,
  output flit_t            mbox_rx_flit_o,
  input  logic             mbox_rx_credit_i,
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

  logic    bad_inject;
  logic    dead_dest;
  logic    poison_drop;
  logic    reinject;
  logic    to_mailbox;
  flit_t   egress_flit;
  credit_t egress_credit;

  kz_local_ingress #(
    .Cfg          (Cfg),
    .flit_t       (flit_t),
    .credit_t     (credit_t),
    .axis_in_req_t(axis_in_req_t),
    .axis_rsp_t   (axis_rsp_t)
  ) u_ingress (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .node_cfg_i     (node_cfg_i),
    .current_epoch_i(current_epoch_i),
    .epoch_change_i (epoch_change_i),
    .req_i          (ingress_req_i),
    .rsp_o          (ingress_rsp_o),
    .mbox_flit_i    (mbox_flit_i),
    .mbox_ready_o   (mbox_ready_o),
    .flit_o         (inject_flit_o),
    .credit_i       (inject_credit_i),
    .dead_addr_o    (dead_addr_o),
    .dead_i         (dead_i),
    .bad_inject_o   (bad_inject),
    .dead_dest_o    (dead_dest),
    .reinject_o     (reinject)
  );

  // Control-lane flits of port 0 go to the mailbox, whose free slots are that lane's credits
  assign to_mailbox = eject_flit_i.lane == LaneControl;

  always_comb begin
    egress_flit          = eject_flit_i;
    egress_flit.valid    = eject_flit_i.valid && !to_mailbox;
    mbox_rx_flit_o       = eject_flit_i;
    mbox_rx_flit_o.valid = eject_flit_i.valid && to_mailbox;
  end

  always_comb begin
    eject_credit_o                     = egress_credit;
    eject_credit_o.credit[LaneControl] = mbox_rx_credit_i;
  end

  kz_local_egress #(
    .Cfg           (Cfg),
    .flit_t        (flit_t),
    .credit_t      (credit_t),
    .axis_out_req_t(axis_out_req_t),
    .axis_rsp_t    (axis_rsp_t)
  ) u_egress (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .node_cfg_i   (node_cfg_i),
    .flit_i       (egress_flit),
    .credit_o     (egress_credit),
    .req_o        (egress_req_o),
    .rsp_i        (egress_rsp_i),
    .poison_drop_o(poison_drop)
  );

  always_comb begin
    events_o             = '0;
    events_o.bad_inject  = bad_inject;
    events_o.dead_dest   = dead_dest;
    events_o.poison_drop = poison_drop;
    events_o.reinject    = reinject;
  end

endmodule
