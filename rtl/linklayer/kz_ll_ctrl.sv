// Link state controller
//
// The controller walks the link through training, the active state, retrains
// and down, and picks the widths from the good masks of both ends. Every input
// it decides on is a register, either in the receive lanes or at its own
// inputs, so the next state is a shallow function of flops. The decision to go
// down reaches the transmit lane registers in the same cycle, which puts the
// first down set on the lanes one cycle after it. link_up follows the next
// state through one register and is low whenever the router is not ready.
module kz_ll_ctrl
  import kz_ll_pkg::*;
#(
  // Cfg is part of every unit's parameter list, the settings arrive as ports
  /* verilator lint_off UNUSEDPARAM */
  parameter kz_ll_cfg_t Cfg        = KzLlDefaultCfg,
  /* verilator lint_on UNUSEDPARAM */
  parameter type        control_t  = kz_ll_control_t,
  parameter type        settings_t = kz_ll_settings_t,
  parameter type        status_t   = kz_ll_status_t,
  parameter type        events_t   = kz_ll_events_t,
  parameter type        irq_t      = kz_ll_irq_t
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // Router
  input  logic                                router_ready_i,
  output logic                                link_up_o,
  // Registers
  input  control_t                            control_i,
  // Replay, NAK and lane test settings are used by the other units
  /* verilator lint_off UNUSEDSIGNAL */
  input  settings_t                           settings_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output status_t                             status_o,
  output events_t                             events_o,
  output irq_t                                irq_o,
  // Transmitter
  output logic                                active_o,
  output logic                                link_reset_o,
  output logic                                resume_o,
  output seq_t                                resume_seq_o,
  input  logic                                replay_limit_i,
  input  logic                                resume_error_i,
  // Receiver
  input  seq_t                                rx_expect_i,
  input  logic                                flit_good_i,
  input  logic                                crc_error_i,
  input  logic                                slot_i,
  // Transmit lanes
  output logic                                flits_o,
  output logic                                sets_o,
  output logic                                down_o,
  output kz_ll_set_fields_t                   set_fields_o,
  output width_e                              tx_width_o,
  output phy_mask_t                           tx_lanes_o,
  // Receive lanes
  output logic                                testing_o,
  output logic                                retrain_o,
  output logic                                realign_o,
  output width_e                              rx_width_o,
  output phy_mask_t                           rx_lanes_o,
  input  phy_mask_t                           lane_ok_i,
  input  phy_mask_t                           lane_valid_i,
  input  phy_mask_t                           set_good_i,
  input  kz_ll_set_fields_t [NumPhyLanes-1:0] set_fields_i,
  input  phy_mask_t                           lane_passed_i,
  input  logic                                test_done_i
);

  localparam int unsigned RunWidth = 2;
  localparam logic [RunWidth-1:0] RunFull = '1;

  typedef logic [TrainTimeoutWidth-1:0] train_count_t;
  typedef logic [BackoffWidth-1:0] down_count_t;
  typedef logic [ErrorWindowWidth-1:0] slot_count_t;
  typedef logic [ErrorLimitWidth-1:0] error_count_t;
  typedef logic [RetrainWindowWidth-1:0] window_count_t;
  typedef logic [RetrainLimitWidth-1:0] retrain_count_t;
  typedef logic [FlagCountWidth-1:0] flag_count_t;

  // All four lanes give x4, two or three the two lowest at x2, one x1
  function automatic phy_mask_t lanes_of(input phy_mask_t mask);
    phy_mask_t lowest;
    phy_mask_t rest;
    lowest = mask & (~mask + 1'b1);
    rest   = mask & ~lowest;
    if (mask == '1) begin
      return mask;
    end
    return lowest | (rest & (~rest + 1'b1));
  endfunction

  function automatic width_e width_of(input phy_mask_t mask);
    unique case ($countones(
        mask
    ))
      0:       return WidthNone;
      1:       return WidthX1;
      4:       return WidthX4;
      default: return WidthX2;
    endcase
  endfunction

  function automatic logic is_up(input link_state_e state);
    return state == StateActive || state == StateRetrainTest || state == StateRetrainConfig;
  endfunction

  function automatic logic is_test(input link_state_e state);
    return state == StateTrainTest || state == StateRetrainTest;
  endfunction

  function automatic logic is_config(input link_state_e state);
    return state == StateTrainConfig || state == StateRetrainConfig;
  endfunction

  function automatic logic is_retrain(input link_state_e state);
    return state == StateRetrainTest || state == StateRetrainConfig;
  endfunction

  link_state_e    state_q;
  link_state_e    state_d;
  down_cause_e    down_cause;
  retrain_cause_e retrain_cause;

  // Registered inputs
  logic crc_error_q;
  logic slot_q;
  logic replay_limit_q;
  logic resume_error_q;
  logic router_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_error_q    <= 1'b0;
      slot_q         <= 1'b0;
      replay_limit_q <= 1'b0;
      resume_error_q <= 1'b0;
      router_ready_q <= 1'b0;
    end else begin
      crc_error_q    <= crc_error_i;
      slot_q         <= slot_i;
      replay_limit_q <= replay_limit_i;
      resume_error_q <= resume_error_i;
      router_ready_q <= router_ready_i;
    end
  end

  // Sets seen by the receive lanes
  phy_mask_t                live;
  phy_mask_t                good_test;
  phy_mask_t                good_config;
  phy_mask_t                good_down;
  phy_mask_t                set_retrain;
  phy_mask_t                down_last_q;
  logic      [RunWidth-1:0] test_run_q         [NumPhyLanes];
  phy_mask_t                four_tests;
  logic                     any_live;
  logic                     partner_down;
  logic                     partner_retrain;
  logic                     partner_lost_state;
  logic                     stale_sets;
  logic                     count_runs;

  assign live = lane_ok_i & lane_valid_i;
  assign any_live = |live;

  for (genvar lane = 0; lane < NumPhyLanes; lane++) begin : g_sets
    assign good_test[lane]   = set_good_i[lane] && set_fields_i[lane].kind == SetTest;
    assign good_config[lane] = set_good_i[lane] && set_fields_i[lane].kind == SetConfig;
    assign good_down[lane]   = set_good_i[lane] && set_fields_i[lane].kind == SetDown;
    assign set_retrain[lane] = set_fields_i[lane].retrain;
    assign four_tests[lane]  = good_test[lane] && test_run_q[lane] == RunFull;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        test_run_q[lane] <= '0;
      end else if (!count_runs || !good_test[lane]) begin
        test_run_q[lane] <= '0;
      end else if (test_run_q[lane] != RunFull) begin
        test_run_q[lane] <= test_run_q[lane] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_last_q <= '0;
    end else begin
      down_last_q <= good_down;
    end
  end

  assign partner_down       = |(good_down & down_last_q);
  assign partner_retrain    = |(four_tests & set_retrain);
  assign partner_lost_state = |(four_tests & ~set_retrain);
  // Config sets are left out because the partner's last ones can still arrive
  // after a retrain has begun right behind its entry to the active state
  assign stale_sets         = |(good_test & ~set_retrain);

  // Latest good config set, lowest lane first
  /* verilator lint_off UNUSEDSIGNAL */
  kz_ll_set_fields_t config_set;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              config_seen;

  always_comb begin
    config_set = '0;
    for (int lane = NumPhyLanes - 1; lane >= 0; lane--) begin
      if (good_config[lane]) begin
        config_set = set_fields_i[lane];
      end
    end
  end

  assign config_seen = |good_config;

  // Config phase handshake
  logic        flag_q;
  flag_count_t flag_count_q;
  phy_mask_t   partner_mask_q;
  seq_t        partner_expect_q;
  logic        partner_ready_q;
  logic        partner_flag_q;
  logic        config_start;

  assign config_start = is_config(state_d) && !is_config(state_q);
  assign count_runs   = state_q == StateActive || (is_config(state_q) && flag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q           <= 1'b0;
      flag_count_q     <= '0;
      partner_mask_q   <= '0;
      partner_expect_q <= '0;
      partner_ready_q  <= 1'b0;
      partner_flag_q   <= 1'b0;
    end else if (config_start || !is_config(state_q)) begin
      flag_q         <= 1'b0;
      flag_count_q   <= '0;
      partner_flag_q <= 1'b0;
      if (state_q == StateDown) begin
        partner_ready_q <= 1'b0;
      end
    end else begin
      if (config_seen) begin
        flag_q           <= 1'b1;
        partner_mask_q   <= config_set.good;
        partner_expect_q <= config_set.expect_seq;
        partner_ready_q  <= config_set.ready;
        partner_flag_q   <= config_set.flag;
      end
      if (flag_q && flag_count_q != '1) begin
        flag_count_q <= flag_count_q + 1'b1;
      end
    end
  end

  // Own good mask and receive lanes, fixed at the end of a test phase
  phy_mask_t own_mask;
  phy_mask_t own_mask_q;
  phy_mask_t own_lanes_q;
  width_e    own_width_q;

  assign own_mask = lane_passed_i & control_i.lane_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_mask_q  <= '0;
      own_lanes_q <= '0;
      own_width_q <= WidthNone;
    end else if (is_test(state_q) && is_config(state_d)) begin
      own_mask_q  <= own_mask;
      own_lanes_q <= lanes_of(own_mask);
      own_width_q <= width_of(own_mask);
    end
  end

  // Training timer, not restarted by a return from config to test
  train_count_t train_count_q;
  logic         train_timeout;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_count_q <= '0;
    end else if (!is_test(state_q) && !is_config(state_q)) begin
      train_count_q <= '0;
    end else if (!train_timeout) begin
      train_count_q <= train_count_q + 1'b1;
    end
  end

  assign train_timeout = train_count_q >= settings_i.train_timeout;

  // Down and back-off timer
  down_count_t down_count_q;
  logic        down_sending;
  logic        backoff_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_count_q <= '0;
    end else if (state_q != StateDown) begin
      down_count_q <= '0;
    end else if (down_count_q != '1) begin
      down_count_q <= down_count_q + 1'b1;
    end
  end

  assign down_sending = (BackoffWidth + 1)'(down_count_q) + 1'b1
      < (BackoffWidth + 1)'(settings_i.down_time);
  assign backoff_done = down_count_q >= settings_i.backoff;

  // Error rate window
  slot_count_t  slot_count_q;
  error_count_t error_count_q;
  logic         window_end;
  logic         error_rate;

  logic         error_limit_hit;
  logic         error_rate_q;

  assign window_end = slot_q && slot_count_q + 1'b1 >= settings_i.error_window;
  assign error_limit_hit = crc_error_q && (ErrorLimitWidth + 1)'(error_count_q) + 1'b1
      >= (ErrorLimitWidth + 1)'(settings_i.error_limit);

  // The error-rate cause acts one cycle after the error that reaches the limit,
  // which keeps the count and compare off the path into the lane registers
  assign error_rate = error_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_rate_q <= 1'b0;
    end else begin
      error_rate_q <= state_q == StateActive && state_d == StateActive && error_limit_hit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q  <= '0;
      error_count_q <= '0;
    end else if (state_q != StateActive || window_end) begin
      slot_count_q  <= '0;
      error_count_q <= '0;
    end else begin
      if (slot_q) begin
        slot_count_q <= slot_count_q + 1'b1;
      end
      if (crc_error_q && error_count_q != '1) begin
        error_count_q <= error_count_q + 1'b1;
      end
    end
  end

  // Retrain limit window
  window_count_t  window_count_q;
  retrain_count_t retrain_count_q;
  logic           retrain_window_end;
  logic           first_active;
  logic           retrain_start;

  assign retrain_window_end = window_count_q + 1'b1 >= settings_i.retrain_window;
  assign first_active = state_q == StateTrainConfig && state_d == StateActive;
  assign retrain_start = state_q == StateActive && state_d == StateRetrainTest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q  <= '0;
      retrain_count_q <= '0;
    end else if (first_active || retrain_window_end) begin
      window_count_q  <= '0;
      retrain_count_q <= '0;
    end else begin
      window_count_q <= window_count_q + 1'b1;
      if (retrain_start) begin
        retrain_count_q <= retrain_count_q + 1'b1;
      end
    end
  end

  // Retrain causes in the active state, first match wins
  phy_mask_t rx_lanes_q;
  logic      lane_loss;

  assign lane_loss = |(rx_lanes_q & ~live);

  always_comb begin
    if (lane_loss) begin
      retrain_cause = RetrainLane;
    end else if (error_rate) begin
      retrain_cause = RetrainError;
    end else if (replay_limit_q) begin
      retrain_cause = RetrainReplay;
    end else if (control_i.retrain_request) begin
      retrain_cause = RetrainFirmware;
    end else if (partner_retrain || partner_lost_state) begin
      retrain_cause = RetrainPartner;
    end else begin
      retrain_cause = RetrainNone;
    end
  end

  // Next state
  logic config_back;
  logic config_done;
  logic lanes_lost;

  assign lanes_lost = !any_live;
  assign config_back = (own_mask_q & ~lane_ok_i) != '0 || four_tests != '0;
  assign config_done = partner_flag_q && flag_count_q >= settings_i.flag_count
      && router_ready_i && partner_ready_q;

  always_comb begin
    state_d    = state_q;
    down_cause = DownNone;
    unique case (state_q)
      StateDisabled: begin
        if (control_i.enable && router_ready_i) begin
          state_d = StateTrainTest;
        end
      end

      StateTrainTest, StateTrainConfig, StateRetrainTest, StateRetrainConfig: begin
        if (!control_i.enable) begin
          down_cause = DownFirmware;
        end else if (is_retrain(state_q) && !router_ready_i) begin
          down_cause = DownNotReady;
        end else if (partner_down) begin
          down_cause = DownPartner;
        end else if (is_retrain(state_q) && lanes_lost) begin
          down_cause = DownLanes;
        end else if (is_retrain(state_q) && stale_sets) begin
          down_cause = DownPartner;
        end else if (train_timeout) begin
          down_cause = DownTrainFailed;
        end else if (is_test(state_q)) begin
          if (test_done_i && own_mask == '0) begin
            down_cause = DownTrainFailed;
          end else if (test_done_i) begin
            state_d = is_retrain(state_q) ? StateRetrainConfig : StateTrainConfig;
          end
        end else if (config_seen && config_set.good == '0) begin
          down_cause = DownTrainFailed;
        end else if (config_back) begin
          state_d = is_retrain(state_q) ? StateRetrainTest : StateTrainTest;
        end else if (config_done) begin
          state_d = StateActive;
        end
      end

      StateActive: begin
        if (!control_i.enable) begin
          down_cause = DownFirmware;
        end else if (!router_ready_i) begin
          down_cause = DownNotReady;
        end else if (partner_down) begin
          down_cause = DownPartner;
        end else if (lanes_lost) begin
          down_cause = DownLanes;
        end else if (resume_error_q) begin
          down_cause = DownTrainFailed;
        end else if (retrain_cause == RetrainPartner && !partner_retrain) begin
          down_cause = DownPartner;
        end else if (retrain_cause != RetrainNone) begin
          if (retrain_count_q >= settings_i.retrain_limit) begin
            down_cause = DownRetrainLimit;
          end else begin
            state_d = StateRetrainTest;
          end
        end
      end

      StateDown: begin
        if (backoff_done && !down_sending && control_i.enable && router_ready_i) begin
          state_d = StateTrainTest;
        end else if (!control_i.enable && !down_sending) begin
          state_d = StateDisabled;
        end
      end

      default: state_d = StateDisabled;
    endcase

    if (down_cause != DownNone) begin
      state_d = StateDown;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateDisabled;
    end else begin
      state_q <= state_d;
    end
  end

  // Widths in use, fixed at each entry to the active state
  logic      enter_active;
  logic      enter_down;
  phy_mask_t tx_lanes_q;
  width_e    tx_width_q;
  width_e    rx_width_q;
  logic      width_change;

  assign enter_active = state_d == StateActive && state_q != StateActive;
  assign enter_down = state_d == StateDown && state_q != StateDown;
  assign width_change = state_q == StateRetrainConfig && enter_active && (tx_width_q != width_of(
      partner_mask_q
  ) || rx_width_q != own_width_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_lanes_q <= '0;
      tx_width_q <= WidthNone;
      rx_lanes_q <= '0;
      rx_width_q <= WidthNone;
    end else if (enter_active) begin
      tx_lanes_q <= lanes_of(partner_mask_q);
      tx_width_q <= width_of(partner_mask_q);
      rx_lanes_q <= own_lanes_q;
      rx_width_q <= own_width_q;
    end else if (enter_down) begin
      tx_lanes_q <= '0;
      tx_width_q <= WidthNone;
      rx_lanes_q <= '0;
      rx_width_q <= WidthNone;
    end
  end

  // Flit boundary follows sets until the first good flit
  logic aligned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aligned_q <= 1'b0;
    end else if (state_q != StateActive) begin
      aligned_q <= 1'b0;
    end else if (flit_good_i) begin
      aligned_q <= 1'b1;
    end
  end

  // Link up, reset, resume
  logic link_up_q;
  logic link_reset_q;
  logic resume_q;
  logic resumed_retrain_q;
  seq_t resume_seq_q;
  logic link_up_d;

  assign link_up_d = is_up(state_d) && router_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q    <= 1'b0;
      link_reset_q <= 1'b0;
      resume_q     <= 1'b0;
      resumed_retrain_q <= 1'b0;
      resume_seq_q <= '0;
    end else begin
      link_up_q    <= link_up_d;
      link_reset_q <= enter_down;
      resume_q     <= enter_active;
      resumed_retrain_q <= state_q == StateRetrainConfig;
      if (enter_active) begin
        resume_seq_q <= (state_q == StateRetrainConfig) ? partner_expect_q : '0;
      end
    end
  end

  // Causes, events and interrupts
  down_cause_e    last_down_q;
  retrain_cause_e last_retrain_q;
  events_t        events_q;
  irq_t           irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_down_q    <= DownNone;
      last_retrain_q <= RetrainNone;
      events_q       <= '0;
      irq_q          <= '0;
    end else begin
      if (enter_down) begin
        last_down_q <= down_cause;
      end
      if (retrain_start) begin
        last_retrain_q <= retrain_cause;
      end

      events_q                    <= '0;
      events_q.retrain_lane       <= retrain_start && retrain_cause == RetrainLane;
      events_q.retrain_error      <= retrain_start && retrain_cause == RetrainError;
      events_q.retrain_replay     <= retrain_start && retrain_cause == RetrainReplay;
      events_q.retrain_firmware   <= retrain_start && retrain_cause == RetrainFirmware;
      events_q.retrain_partner    <= retrain_start && retrain_cause == RetrainPartner;
      events_q.down_lanes         <= enter_down && down_cause == DownLanes;
      events_q.down_train_failed  <= enter_down && down_cause == DownTrainFailed;
      events_q.down_retrain_limit <= enter_down && down_cause == DownRetrainLimit;
      events_q.down_not_ready     <= enter_down && down_cause == DownNotReady;
      events_q.down_firmware      <= enter_down && down_cause == DownFirmware;
      events_q.down_partner       <= enter_down && down_cause == DownPartner;
      events_q.width_change       <= width_change;

      irq_q.link_down             <= link_up_q && !link_up_d;
      irq_q.link_up               <= !link_up_q && link_up_d;
      irq_q.width_change          <= width_change;
      irq_q.retrain               <= retrain_start;
    end
  end

  // Outputs
  assign link_up_o    = link_up_q;
  assign active_o     = state_q == StateActive;
  assign link_reset_o = link_reset_q;
  assign resume_o     = resume_q;
  assign resume_seq_o = resume_seq_q;
  assign events_o     = events_q;
  assign irq_o        = irq_q;

  // The first Active cycle sends one more config set, so that the transmitter
  // takes its resume before the first slot
  assign flits_o      = state_q == StateActive && !resume_q;
  assign sets_o       = is_test(state_q) || is_config(state_q) || state_q == StateActive;
  assign down_o       = enter_down || (state_q == StateDown && down_sending);
  assign tx_width_o   = tx_width_q;
  assign tx_lanes_o   = tx_lanes_q;

  // Training sets. Spare sets carry only their kind and lane.
  logic sending_test;
  logic sending_config;

  assign sending_test   = is_test(state_q);
  assign sending_config = is_config(state_q) || resume_q;

  always_comb begin
    set_fields_o      = '0;
    set_fields_o.kind = sending_test ? SetTest : sending_config ? SetConfig : SetSpare;
    if (sending_test || sending_config) begin
      set_fields_o.retrain    = is_retrain(state_q) || (resume_q && resumed_retrain_q);
      set_fields_o.ready      = router_ready_i;
      set_fields_o.expect_seq = rx_expect_i;
    end
    if (sending_config) begin
      set_fields_o.flag = flag_q || resume_q;
      set_fields_o.good = own_mask_q;
    end
  end

  assign testing_o  = is_test(state_q);
  assign retrain_o  = is_retrain(state_q);
  assign realign_o  = !aligned_q;
  assign rx_width_o = own_width_q;
  assign rx_lanes_o = own_lanes_q;

  always_comb begin
    status_o               = '0;
    status_o.state         = state_q;
    status_o.link_up       = link_up_q;
    status_o.tx_width      = tx_width_q;
    status_o.rx_width      = rx_width_q;
    status_o.tx_lanes      = tx_lanes_q;
    status_o.rx_lanes      = rx_lanes_q;
    status_o.partner_ready = partner_ready_q;
    status_o.router_ready  = router_ready_q;
    status_o.lane_ok       = lane_ok_i;
    status_o.last_down     = last_down_q;
    status_o.last_retrain  = last_retrain_q;
  end

  // Assertions
`ifndef SYNTHESIS
  function automatic logic legal_arc(input link_state_e from, input link_state_e to);
    unique case (from)
      StateDisabled:      return to == StateTrainTest;
      StateTrainTest:     return to == StateTrainConfig || to == StateDown;
      StateTrainConfig:   return to == StateTrainTest || to == StateActive || to == StateDown;
      StateActive:        return to == StateRetrainTest || to == StateDown;
      StateRetrainTest:   return to == StateRetrainConfig || to == StateDown;
      StateRetrainConfig: return to == StateRetrainTest || to == StateActive || to == StateDown;
      StateDown:          return to == StateTrainTest || to == StateDisabled;
      default:            return 1'b0;
    endcase
  endfunction

  localparam kz_ll_set_fields_t SpareFields = '{kind: SetSpare, default: '0};

  a_legal_arc : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q != state_d |-> legal_arc(state_q, state_d));
  a_link_up_states : assert property (@(posedge clk_i) disable iff (!rst_ni)
    link_up_o |-> is_up(state_q));
  a_link_up_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !router_ready_i |=> !link_up_o);
  a_quiet_disabled : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateDisabled |-> !sets_o && !flits_o && !down_o);
  a_quiet_after_down_sets : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateDown && !down_sending |-> !sets_o && !flits_o && !down_o);
  a_reset_at_down : assert property (@(posedge clk_i) disable iff (!rst_ni)
    link_reset_o |-> state_q == StateDown && $past(state_q) != StateDown);
  a_resume_at_active : assert property (@(posedge clk_i) disable iff (!rst_ni)
    resume_o |-> state_q == StateActive && $past(state_q) != StateActive);
  a_tx_lanes_match : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateActive |-> tx_width_q != WidthNone
      && tx_lanes_q == lanes_of(tx_lanes_q) && tx_width_q == width_of(tx_lanes_q));
  a_rx_lanes_match : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateActive |-> rx_width_q != WidthNone && rx_lanes_q == own_lanes_q
      && (rx_lanes_q & ~own_mask_q) == '0 && rx_width_q == width_of(rx_lanes_q));
  a_config_has_lanes : assert property (@(posedge clk_i) disable iff (!rst_ni)
    is_config(state_q) |-> own_mask_q != '0);
  a_test_fields : assert property (@(posedge clk_i) disable iff (!rst_ni)
    set_fields_o.kind == SetTest |-> set_fields_o.good == '0 && !set_fields_o.flag);
  a_spare_fields : assert property (@(posedge clk_i) disable iff (!rst_ni)
    set_fields_o.kind == SetSpare |-> set_fields_o == SpareFields);
`endif

endmodule
