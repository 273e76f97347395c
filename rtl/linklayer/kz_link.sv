// Kolwezi-RTR link layer top level
//
// One instance sits at each end of a cable and faces one router network port.
// The transmitter keeps every router flit in its replay buffer until the far end
// acknowledges it and hands one link flit per slot to the transmit lanes, which
// steer its chunks onto the lanes in use. The receive lanes reassemble link
// flits for the receiver, which checks, orders and passes them to the router.
// The controller trains the lanes, chooses the widths and owns link_up.
module kz_link
  import kz_pkg::*;
  import kz_ll_pkg::*;
#(
  parameter kz_ll_cfg_t Cfg       = KzLlDefaultCfg,
  parameter type        flit_t    = kz_flit_t,
  parameter type        credit_t  = kz_credit_t,
  parameter type        apb_req_t = kz_apb_req_t,
  parameter type        apb_rsp_t = kz_apb_rsp_t,
  parameter type        phy_t     = kz_ll_phy_t
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  // Router side
  input  flit_t     router_flit_i,
  input  credit_t   router_credit_i,
  input  logic      router_ready_i,
  output flit_t     router_flit_o,
  output credit_t   router_credit_o,
  output logic      link_up_o,
  // PHY side
  output phy_t      phy_tx_o,
  input  phy_t      phy_rx_i,
  input  phy_mask_t phy_lane_ok_i,
  // Management
  input  apb_req_t  apb_req_i,
  output apb_rsp_t  apb_rsp_o,
  output logic      irq_o
);

  // Registers
  kz_ll_control_t control;
  kz_ll_settings_t settings;
  kz_ll_status_t status;
  kz_ll_status_t ctrl_status;
  kz_ll_events_t events;
  kz_ll_events_t ctrl_events;
  kz_ll_irq_t irq_events;

  // Link state
  logic active;
  logic link_up;
  logic link_reset;
  logic resume;
  seq_t resume_seq;
  logic resume_error;
  logic replay_limit;

  // Transmitter
  kz_ll_flit_t tx_flit;
  logic flit_take;
  logic flit_done;
  logic nak_sent;
  logic nak_received;
  logic replay_nak;
  logic replay_timer;
  logic flit_sent;
  seq_t tx_next;
  seq_t tx_ack;
  logic [$clog2(Cfg.ReplayDepth+1)-1:0] occupancy;

  // Receiver
  kz_ll_flit_t rx_flit;
  logic rx_flit_valid;
  kz_ll_peer_t peer;
  seq_t rx_expect;
  kz_ll_nak_t nak_req;
  logic flit_good;
  logic crc_error;
  logic slot;
  logic flit_received;
  // Read by the testbench's coverage only
  /* verilator lint_off UNUSEDSIGNAL */
  logic duplicate;
  /* verilator lint_on UNUSEDSIGNAL */

  // Transmit lanes
  logic send_flits;
  logic send_sets;
  logic send_down;
  kz_ll_set_fields_t set_fields;
  width_e tx_width;
  phy_mask_t tx_lanes;

  // Receive lanes
  logic testing;
  logic retraining;
  logic realign;
  width_e rx_width;
  phy_mask_t rx_lanes;
  phy_mask_t lane_ok;
  phy_mask_t lane_valid;
  phy_mask_t set_good;
  kz_ll_set_fields_t [NumPhyLanes-1:0] rx_set_fields;
  phy_mask_t lane_passed;
  logic test_done;

  kz_ll_tx #(
    .Cfg     (Cfg),
    .flit_t  (flit_t),
    .credit_t(credit_t)
  ) u_tx (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .router_flit_i  (router_flit_i),
    .router_credit_i(router_credit_i),
    .link_up_i      (link_up),
    .link_reset_i   (link_reset),
    .active_i       (active),
    .resume_i       (resume),
    .resume_seq_i   (resume_seq),
    .peer_i         (peer),
    .rx_expect_i    (rx_expect),
    .nak_req_i      (nak_req),
    .flit_take_i    (flit_take),
    .flit_done_i    (flit_done),
    .settings_i     (settings),
    .flit_o         (tx_flit),
    .resume_error_o (resume_error),
    .replay_limit_o (replay_limit),
    .nak_sent_o     (nak_sent),
    .nak_received_o (nak_received),
    .replay_nak_o   (replay_nak),
    .replay_timer_o (replay_timer),
    .flit_sent_o    (flit_sent),
    .tx_next_o      (tx_next),
    .tx_ack_o       (tx_ack),
    .occupancy_o    (occupancy)
  );

  kz_ll_lane_tx #(
    .Cfg   (Cfg),
    .flit_t(kz_ll_flit_t),
    .phy_t (phy_t)
  ) u_lane_tx (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flit_i      (tx_flit),
    .flit_take_o (flit_take),
    .flit_done_o (flit_done),
    .flits_i     (send_flits),
    .sets_i      (send_sets),
    .down_i      (send_down),
    .set_fields_i(set_fields),
    .tx_width_i  (tx_width),
    .tx_lanes_i  (tx_lanes),
    .phy_tx_o    (phy_tx_o)
  );

  kz_ll_lane_rx #(
    .Cfg   (Cfg),
    .flit_t(kz_ll_flit_t),
    .phy_t (phy_t)
  ) u_lane_rx (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .phy_rx_i       (phy_rx_i),
    .phy_lane_ok_i  (phy_lane_ok_i),
    .flit_o         (rx_flit),
    .flit_valid_o   (rx_flit_valid),
    .active_i       (active),
    .realign_i      (realign),
    .rx_width_i     (rx_width),
    .rx_lanes_i     (rx_lanes),
    .testing_i      (testing),
    .retrain_i      (retraining),
    .test_time_i    (settings.test_time),
    .phase_timeout_i(settings.phase_timeout),
    .lane_ok_o      (lane_ok),
    .lane_valid_o   (lane_valid),
    .set_good_o     (set_good),
    .set_fields_o   (rx_set_fields),
    .lane_passed_o  (lane_passed),
    .test_done_o    (test_done)
  );

  kz_ll_rx #(
    .Cfg     (Cfg),
    .flit_t  (flit_t),
    .credit_t(credit_t)
  ) u_rx (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flit_i         (rx_flit),
    .flit_valid_i   (rx_flit_valid),
    .active_i       (active),
    .link_up_i      (link_up),
    .link_reset_i   (link_reset),
    .settings_i     (settings),
    .router_flit_o  (router_flit_o),
    .router_credit_o(router_credit_o),
    .peer_o         (peer),
    .rx_expect_o    (rx_expect),
    .nak_req_o      (nak_req),
    .flit_good_o    (flit_good),
    .crc_error_o    (crc_error),
    .slot_o         (slot),
    .flit_received_o(flit_received),
    .duplicate_o    (duplicate)
  );

  kz_ll_ctrl #(
    .Cfg(Cfg)
  ) u_ctrl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .router_ready_i(router_ready_i),
    .link_up_o     (link_up),
    .control_i     (control),
    .settings_i    (settings),
    .status_o      (ctrl_status),
    .events_o      (ctrl_events),
    .irq_o         (irq_events),
    .active_o      (active),
    .link_reset_o  (link_reset),
    .resume_o      (resume),
    .resume_seq_o  (resume_seq),
    .replay_limit_i(replay_limit),
    .resume_error_i(resume_error),
    .rx_expect_i   (rx_expect),
    .flit_good_i   (flit_good),
    .crc_error_i   (crc_error),
    .slot_i        (slot),
    .flits_o       (send_flits),
    .sets_o        (send_sets),
    .down_o        (send_down),
    .set_fields_o  (set_fields),
    .tx_width_o    (tx_width),
    .tx_lanes_o    (tx_lanes),
    .testing_o     (testing),
    .retrain_o     (retraining),
    .realign_o     (realign),
    .rx_width_o    (rx_width),
    .rx_lanes_o    (rx_lanes),
    .lane_ok_i     (lane_ok),
    .lane_valid_i  (lane_valid),
    .set_good_i    (set_good),
    .set_fields_i  (rx_set_fields),
    .lane_passed_i (lane_passed),
    .test_done_i   (test_done)
  );

  // Status and counter events of the three units
  always_comb begin
    status           = ctrl_status;
    status.tx_next   = tx_next;
    status.tx_ack    = tx_ack;
    status.rx_expect = rx_expect;

    events               = ctrl_events;
    events.crc_error     = crc_error;
    events.nak_sent      = nak_sent;
    events.nak_received  = nak_received;
    events.replay_nak    = replay_nak;
    events.replay_timer  = replay_timer;
    events.flit_sent     = flit_sent;
    events.flit_received = flit_received;
  end

  kz_ll_regs #(
    .Cfg      (Cfg),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_regs (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .apb_req_i   (apb_req_i),
    .apb_rsp_o   (apb_rsp_o),
    .control_o   (control),
    .settings_o  (settings),
    .status_i    (status),
    .events_i    (events),
    .irq_events_i(irq_events),
    .irq_o       (irq_o)
  );

  assign link_up_o = link_up;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned MaxOutstanding = Cfg.AdaptiveCredits + Cfg.EscapeCredits
                                         + Cfg.ControlCredits;

  // The credits of the far router bound the replay buffer
  a_window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(occupancy) <= MaxOutstanding);
  a_no_flit_while_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !link_up_o |=> !router_flit_o.valid);
  a_no_credit_while_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !link_up_o |=> router_credit_o == '0);
`endif

endmodule
