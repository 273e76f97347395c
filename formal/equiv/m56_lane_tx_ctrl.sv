// Proof top for M56: the controller and the transmit lanes, joined as in kz_link
module m56_lane_tx_ctrl
  import kz_ll_pkg::*;
#(
  parameter kz_ll_cfg_t Cfg = KzLlDefaultCfg
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // Controller inputs, from the router, the registers and the other units
  input  logic                                router_ready_i,
  input  kz_ll_control_t                      control_i,
  input  kz_ll_settings_t                     settings_i,
  input  logic                                replay_limit_i,
  input  logic                                resume_error_i,
  input  seq_t                                rx_expect_i,
  input  logic                                flit_good_i,
  input  logic                                crc_error_i,
  input  logic                                slot_i,
  input  phy_mask_t                           lane_ok_i,
  input  phy_mask_t                           lane_valid_i,
  input  phy_mask_t                           set_good_i,
  input  kz_ll_set_fields_t [NumPhyLanes-1:0] set_fields_i,
  input  phy_mask_t                           lane_passed_i,
  input  logic                                test_done_i,
  // Transmitter's flit register
  input  kz_ll_flit_t                         tx_flit_i,
  // Transmit lanes
  output logic                                flit_take_o,
  output logic                                flit_done_o,
  output kz_ll_phy_t                          phy_tx_o
);

  logic              send_flits;
  logic              send_sets;
  logic              send_down;
  kz_ll_set_fields_t set_fields;
  width_e            tx_width;
  phy_mask_t         tx_lanes;

  kz_ll_ctrl #(
    .Cfg(Cfg)
  ) u_ctrl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .router_ready_i(router_ready_i),
    .link_up_o     (),
    .control_i     (control_i),
    .settings_i    (settings_i),
    .status_o      (),
    .events_o      (),
    .irq_o         (),
    .active_o      (),
    .link_reset_o  (),
    .resume_o      (),
    .resume_seq_o  (),
    .replay_limit_i(replay_limit_i),
    .resume_error_i(resume_error_i),
    .rx_expect_i   (rx_expect_i),
    .flit_good_i   (flit_good_i),
    .crc_error_i   (crc_error_i),
    .slot_i        (slot_i),
    .flits_o       (send_flits),
    .sets_o        (send_sets),
    .down_o        (send_down),
    .set_fields_o  (set_fields),
    .tx_width_o    (tx_width),
    .tx_lanes_o    (tx_lanes),
    .testing_o     (),
    .retrain_o     (),
    .realign_o     (),
    .rx_width_o    (),
    .rx_lanes_o    (),
    .lane_ok_i     (lane_ok_i),
    .lane_valid_i  (lane_valid_i),
    .set_good_i    (set_good_i),
    .set_fields_i  (set_fields_i),
    .lane_passed_i (lane_passed_i),
    .test_done_i   (test_done_i)
  );

  kz_ll_lane_tx #(
    .Cfg   (Cfg),
    .flit_t(kz_ll_flit_t),
    .phy_t (kz_ll_phy_t)
  ) u_lane_tx (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flit_i      (tx_flit_i),
    .flit_take_o (flit_take_o),
    .flit_done_o (flit_done_o),
    .flits_i     (send_flits),
    .sets_i      (send_sets),
    .down_i      (send_down),
    .set_fields_i(set_fields),
    .tx_width_i  (tx_width),
    .tx_lanes_i  (tx_lanes),
    .phy_tx_o    (phy_tx_o)
  );

endmodule
