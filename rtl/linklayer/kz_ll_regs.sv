// APB4 registers of the link layer
//
// The address is decoded in the setup phase into registered selects, and every
// register answers in the first access cycle. Settings written below their
// minimum store the minimum. Events reach the saturating counters through
// kz_counters, so a count shows an event two cycles after its pulse, and a clear
// keeps the pulses still on their way.
module kz_ll_regs
  import kz_pkg::*;
  import kz_ll_pkg::*;
#(
  parameter kz_ll_cfg_t Cfg       = KzLlDefaultCfg,
  parameter type        apb_req_t = kz_apb_req_t,
  parameter type        apb_rsp_t = kz_apb_rsp_t
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  // Byte strobes and protection are ignored, every write is a whole word
  input  apb_req_t        apb_req_i,
  // verilator lint_on UNUSEDSIGNAL
  output apb_rsp_t        apb_rsp_o,
  output kz_ll_control_t  control_o,
  output kz_ll_settings_t settings_o,
  input  kz_ll_status_t   status_i,
  input  kz_ll_events_t   events_i,
  input  kz_ll_irq_t      irq_events_i,
  output logic            irq_o
);

  // Smallest value each setting stores
  localparam int unsigned MinTestTime = 8;
  localparam int unsigned MinPhaseTimeout = 32;
  localparam int unsigned MinFlagCount = 8;
  localparam int unsigned MinTrainTimeout = 256;
  localparam int unsigned MinDownTime = 8;
  localparam int unsigned MinBackoff = 32;
  localparam int unsigned MinReplayTimeout = 32;
  localparam int unsigned MinReplayLimit = 1;
  localparam int unsigned MinNakRepeat = 16;
  localparam int unsigned MinErrorWindow = 16;
  localparam int unsigned MinErrorLimit = 1;
  localparam int unsigned MinRetrainWindow = 1024;
  localparam int unsigned MinRetrainLimit = 1;

  // Field positions
  localparam int unsigned EnableBit = 0;
  localparam int unsigned RetrainBit = 1;
  localparam int unsigned LaneMaskLsb = 4;
  localparam int unsigned StateLsb = 0;
  localparam int unsigned LinkUpBit = 3;
  localparam int unsigned TxWidthLsb = 4;
  localparam int unsigned RxWidthLsb = 6;
  localparam int unsigned TxLanesLsb = 8;
  localparam int unsigned RxLanesLsb = 12;
  localparam int unsigned PartnerReadyBit = 16;
  localparam int unsigned RouterReadyBit = 17;
  localparam int unsigned LaneOkLsb = 20;
  localparam int unsigned LastDownLsb = 0;
  localparam int unsigned LastRetrainLsb = 4;
  localparam int unsigned TxNextLsb = 0;
  localparam int unsigned TxAckLsb = 8;
  localparam int unsigned RxExpectLsb = 16;

  localparam int unsigned NumIrqCauses = $bits(kz_ll_irq_t);

  localparam kz_ll_settings_t SettingsReset = '{
      test_time: TestTimeWidth'(Cfg.TestTime),
      phase_timeout: PhaseTimeoutWidth'(Cfg.PhaseTimeout),
      flag_count: FlagCountWidth'(Cfg.FlagCount),
      train_timeout: TrainTimeoutWidth'(Cfg.TrainTimeout),
      down_time: DownTimeWidth'(Cfg.DownTime),
      backoff: BackoffWidth'(Cfg.Backoff),
      replay_timeout: ReplayTimeoutWidth'(Cfg.ReplayTimeout),
      replay_limit: ReplayLimitWidth'(Cfg.ReplayLimit),
      nak_repeat: NakRepeatWidth'(Cfg.NakRepeat),
      error_window: ErrorWindowWidth'(Cfg.ErrorWindow),
      error_limit: ErrorLimitWidth'(Cfg.ErrorLimit),
      retrain_window: RetrainWindowWidth'(Cfg.RetrainWindow),
      retrain_limit: RetrainLimitWidth'(Cfg.RetrainLimit)
  };

  // Registers written by the access phase
  typedef struct packed {
    logic                   ctrl;
    logic                   irq_status;
    logic                   irq_enable;
    logic                   test_time;
    logic                   phase_timeout;
    logic                   flag_count;
    logic                   train_timeout;
    logic                   down_time;
    logic                   backoff;
    logic                   replay_timeout;
    logic                   replay_limit;
    logic                   nak_repeat;
    logic                   error_window;
    logic                   error_limit;
    logic                   retrain_window;
    logic                   retrain_limit;
    logic [NumCounters-1:0] counter;
  } select_t;

  // A setting in range of its field and at least its minimum
  function automatic logic in_range(input int unsigned value, input int unsigned width,
                                    input int unsigned minimum);
    return value >= minimum && 64'(value) < (64'd1 << width);
  endfunction

  // The field of a written word, raised to the minimum
  function automatic logic [ApbDataWidth-1:0] at_least(
      input logic [ApbDataWidth-1:0] data, input int unsigned width, input int unsigned minimum);
    logic [ApbDataWidth-1:0] field;
    field = data & ApbDataWidth'((64'd1 << width) - 1);
    return (field < ApbDataWidth'(minimum)) ? ApbDataWidth'(minimum) : field;
  endfunction

  // Reset values of Cfg, each within its field and at least its minimum
  function automatic logic cfg_legal();
    logic legal;
    legal = in_range(Cfg.TestTime, TestTimeWidth, MinTestTime);
    legal &= in_range(Cfg.PhaseTimeout, PhaseTimeoutWidth, MinPhaseTimeout);
    legal &= in_range(Cfg.FlagCount, FlagCountWidth, MinFlagCount);
    legal &= in_range(Cfg.TrainTimeout, TrainTimeoutWidth, MinTrainTimeout);
    legal &= in_range(Cfg.DownTime, DownTimeWidth, MinDownTime);
    legal &= in_range(Cfg.Backoff, BackoffWidth, MinBackoff);
    legal &= in_range(Cfg.ReplayTimeout, ReplayTimeoutWidth, MinReplayTimeout);
    legal &= in_range(Cfg.ReplayLimit, ReplayLimitWidth, MinReplayLimit);
    legal &= in_range(Cfg.NakRepeat, NakRepeatWidth, MinNakRepeat);
    legal &= in_range(Cfg.ErrorWindow, ErrorWindowWidth, MinErrorWindow);
    legal &= in_range(Cfg.ErrorLimit, ErrorLimitWidth, MinErrorLimit);
    legal &= in_range(Cfg.RetrainWindow, RetrainWindowWidth, MinRetrainWindow);
    legal &= in_range(Cfg.RetrainLimit, RetrainLimitWidth, MinRetrainLimit);
    return legal;
  endfunction

  if (!cfg_legal()) begin : g_bad_cfg
    $error("kz_ll_regs: a reset value of Cfg is below its minimum or too wide for its field");
  end

  // APB decode
  logic                                                 access;
  logic                                                 write;
  logic                                                 mapped;
  logic                                                 decode_load;
  select_t                                              select;
  select_t                                              select_q;
  logic                                                 refused_q;
  logic                                                 pready;
  logic                                                 write_done;
  logic            [ApbDataWidth-1:0]                   wdata;
  logic            [ApbDataWidth-1:0]                   rdata;

  // Control and settings
  logic                                                 ready_q;
  logic                                                 enable_q;
  logic                                                 retrain_q;
  phy_mask_t                                            lane_mask_q;
  kz_ll_settings_t                                      settings_q;
  kz_ll_settings_t                                      settings_next;

  // Counters and interrupt
  logic            [ NumCounters-1:0][             0:0] events;
  logic            [ NumCounters-1:0]                   clear;
  logic            [ NumCounters-1:0][CounterWidth-1:0] count;
  kz_ll_irq_t                                           irq_status_q;
  kz_ll_irq_t                                           irq_clear;
  kz_ll_irq_t                                           irq_enable_q;
  logic                                                 irq_q;

  assign access = apb_req_i.psel && apb_req_i.penable;
  assign write  = access && apb_req_i.pwrite;
  assign wdata  = apb_req_i.pwdata;

  // Address decode
  always_comb begin
    select                = '0;
    select.ctrl           = apb_req_i.paddr == LlRegCtrl;
    select.irq_status     = apb_req_i.paddr == LlRegIrqStatus;
    select.irq_enable     = apb_req_i.paddr == LlRegIrqEnable;
    select.test_time      = apb_req_i.paddr == LlRegTestTime;
    select.phase_timeout  = apb_req_i.paddr == LlRegPhaseTimeout;
    select.flag_count     = apb_req_i.paddr == LlRegFlagCount;
    select.train_timeout  = apb_req_i.paddr == LlRegTrainTimeout;
    select.down_time      = apb_req_i.paddr == LlRegDownTime;
    select.backoff        = apb_req_i.paddr == LlRegBackoff;
    select.replay_timeout = apb_req_i.paddr == LlRegReplayTimeout;
    select.replay_limit   = apb_req_i.paddr == LlRegReplayLimit;
    select.nak_repeat     = apb_req_i.paddr == LlRegNakRepeat;
    select.error_window   = apb_req_i.paddr == LlRegErrorWindow;
    select.error_limit    = apb_req_i.paddr == LlRegErrorLimit;
    select.retrain_window = apb_req_i.paddr == LlRegRetrainWindow;
    select.retrain_limit  = apb_req_i.paddr == LlRegRetrainLimit;
    foreach (select.counter[c]) begin
      select.counter[c] = apb_req_i.paddr == LlRegCounterBase + ApbAddrWidth'(4 * c);
    end
  end

  assign mapped = (|select) || apb_req_i.paddr inside {LlRegId, LlRegStatus, LlRegCause,
                                                        LlRegSequence};

  // APB holds the address, direction and data from the setup phase to the end of
  // the access. The first cycle after reset also loads, which covers an access
  // whose setup phase fell in the reset.
  assign decode_load = !ready_q || (apb_req_i.psel && !apb_req_i.penable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q  <= '0;
      refused_q <= 1'b0;
    end else if (decode_load) begin
      select_q  <= select;
      refused_q <= !mapped;
    end
  end

  // Completion and error
  assign pready     = ready_q;
  assign write_done = write && ready_q && !refused_q;

  // Read data
  always_comb begin
    rdata = '0;
    unique case (apb_req_i.paddr)
      LlRegId:            rdata = LinkId;
      LlRegCtrl: begin
        rdata[EnableBit]                      = enable_q;
        rdata[LaneMaskLsb+:$bits(phy_mask_t)] = lane_mask_q;
      end
      LlRegStatus: begin
        rdata[StateLsb+:$bits(link_state_e)] = status_i.state;
        rdata[LinkUpBit]                     = status_i.link_up;
        rdata[TxWidthLsb+:$bits(width_e)]    = status_i.tx_width;
        rdata[RxWidthLsb+:$bits(width_e)]    = status_i.rx_width;
        rdata[TxLanesLsb+:$bits(phy_mask_t)] = status_i.tx_lanes;
        rdata[RxLanesLsb+:$bits(phy_mask_t)] = status_i.rx_lanes;
        rdata[PartnerReadyBit]               = status_i.partner_ready;
        rdata[RouterReadyBit]                = status_i.router_ready;
        rdata[LaneOkLsb+:$bits(phy_mask_t)]  = status_i.lane_ok;
      end
      LlRegCause: begin
        rdata[LastDownLsb+:$bits(down_cause_e)]       = status_i.last_down;
        rdata[LastRetrainLsb+:$bits(retrain_cause_e)] = status_i.last_retrain;
      end
      LlRegSequence: begin
        rdata[TxNextLsb+:SeqWidth]   = status_i.tx_next;
        rdata[TxAckLsb+:SeqWidth]    = status_i.tx_ack;
        rdata[RxExpectLsb+:SeqWidth] = status_i.rx_expect;
      end
      LlRegIrqStatus:     rdata[NumIrqCauses-1:0] = irq_status_q;
      LlRegIrqEnable:     rdata[NumIrqCauses-1:0] = irq_enable_q;
      LlRegTestTime:      rdata[TestTimeWidth-1:0] = settings_q.test_time;
      LlRegPhaseTimeout:  rdata[PhaseTimeoutWidth-1:0] = settings_q.phase_timeout;
      LlRegFlagCount:     rdata[FlagCountWidth-1:0] = settings_q.flag_count;
      LlRegTrainTimeout:  rdata[TrainTimeoutWidth-1:0] = settings_q.train_timeout;
      LlRegDownTime:      rdata[DownTimeWidth-1:0] = settings_q.down_time;
      LlRegBackoff:       rdata[BackoffWidth-1:0] = settings_q.backoff;
      LlRegReplayTimeout: rdata[ReplayTimeoutWidth-1:0] = settings_q.replay_timeout;
      LlRegReplayLimit:   rdata[ReplayLimitWidth-1:0] = settings_q.replay_limit;
      LlRegNakRepeat:     rdata[NakRepeatWidth-1:0] = settings_q.nak_repeat;
      LlRegErrorWindow:   rdata[ErrorWindowWidth-1:0] = settings_q.error_window;
      LlRegErrorLimit:    rdata[ErrorLimitWidth-1:0] = settings_q.error_limit;
      LlRegRetrainWindow: rdata[RetrainWindowWidth-1:0] = settings_q.retrain_window;
      LlRegRetrainLimit:  rdata[RetrainLimitWidth-1:0] = settings_q.retrain_limit;
      default: begin
        foreach (select.counter[c]) begin
          if (select.counter[c]) begin
            rdata = count[c];
          end
        end
      end
    endcase
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready;
    apb_rsp_o.prdata  = rdata;
    apb_rsp_o.pslverr = access && ready_q && refused_q;
  end

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      enable_q    <= 1'b0;
      retrain_q   <= 1'b0;
      lane_mask_q <= '1;
    end else begin
      ready_q   <= 1'b1;
      retrain_q <= write_done && select_q.ctrl && wdata[RetrainBit];
      if (write_done && select_q.ctrl) begin
        enable_q    <= wdata[EnableBit];
        lane_mask_q <= wdata[LaneMaskLsb+:$bits(phy_mask_t)];
      end
    end
  end

  always_comb begin
    control_o                 = '0;
    control_o.enable          = enable_q;
    control_o.retrain_request = retrain_q;
    control_o.lane_mask       = lane_mask_q;
  end

  // Settings
  always_comb begin
    settings_next = settings_q;
    if (write_done) begin
      if (select_q.test_time) begin
        settings_next.test_time = TestTimeWidth'(at_least(wdata, TestTimeWidth, MinTestTime));
      end
      if (select_q.phase_timeout) begin
        settings_next.phase_timeout =
            PhaseTimeoutWidth'(at_least(wdata, PhaseTimeoutWidth, MinPhaseTimeout));
      end
      if (select_q.flag_count) begin
        settings_next.flag_count = FlagCountWidth'(at_least(wdata, FlagCountWidth, MinFlagCount));
      end
      if (select_q.train_timeout) begin
        settings_next.train_timeout =
            TrainTimeoutWidth'(at_least(wdata, TrainTimeoutWidth, MinTrainTimeout));
      end
      if (select_q.down_time) begin
        settings_next.down_time = DownTimeWidth'(at_least(wdata, DownTimeWidth, MinDownTime));
      end
      if (select_q.backoff) begin
        settings_next.backoff = BackoffWidth'(at_least(wdata, BackoffWidth, MinBackoff));
      end
      if (select_q.replay_timeout) begin
        settings_next.replay_timeout =
            ReplayTimeoutWidth'(at_least(wdata, ReplayTimeoutWidth, MinReplayTimeout));
      end
      if (select_q.replay_limit) begin
        settings_next.replay_limit =
            ReplayLimitWidth'(at_least(wdata, ReplayLimitWidth, MinReplayLimit));
      end
      if (select_q.nak_repeat) begin
        settings_next.nak_repeat = NakRepeatWidth'(at_least(wdata, NakRepeatWidth, MinNakRepeat));
      end
      if (select_q.error_window) begin
        settings_next.error_window =
            ErrorWindowWidth'(at_least(wdata, ErrorWindowWidth, MinErrorWindow));
      end
      if (select_q.error_limit) begin
        settings_next.error_limit =
            ErrorLimitWidth'(at_least(wdata, ErrorLimitWidth, MinErrorLimit));
      end
      if (select_q.retrain_window) begin
        settings_next.retrain_window =
            RetrainWindowWidth'(at_least(wdata, RetrainWindowWidth, MinRetrainWindow));
      end
      if (select_q.retrain_limit) begin
        settings_next.retrain_limit =
            RetrainLimitWidth'(at_least(wdata, RetrainLimitWidth, MinRetrainLimit));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_q <= SettingsReset;
    end else begin
      settings_q <= settings_next;
    end
  end

  assign settings_o = settings_q;

  // Counters, counter i counting bit i of the events
  always_comb begin
    foreach (clear[c]) begin
      events[c][0] = events_i[c];
      clear[c]     = write_done && select_q.counter[c];
    end
  end

  kz_counters #(
    .NumCounters(NumCounters),
    .NumSources (1)
  ) u_counters (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .events_i(events),
    .clear_i (clear),
    .count_o (count)
  );

  // Interrupt. A new cause wins over its clear in the same cycle.
  assign irq_clear = (write_done && select_q.irq_status) ? wdata[NumIrqCauses-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_events_i | (irq_status_q & ~irq_clear);
      if (write_done && select_q.irq_enable) begin
        irq_enable_q <= wdata[NumIrqCauses-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  a_ready_low_in_reset : assert property (@(posedge clk_i)
    !rst_ni |-> apb_rsp_o.pready !== 1'b1);
  a_apb_enable_selected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.penable |-> apb_req_i.psel);
  a_apb_setup_then_access : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);
  a_apb_held_while_waiting : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && !pready |=> access && $stable(apb_req_i.paddr) && $stable(apb_req_i.pwrite) &&
      $stable(apb_req_i.pwdata));
  a_apb_access_ends : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && pready |=> !apb_req_i.penable);
  a_no_wait_after_reset : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ready_q |=> pready);
  a_apb_error_on_completion : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pslverr |-> access && apb_rsp_o.pready);
  a_error_reads_zero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pslverr |-> apb_rsp_o.prdata == '0);
  a_decode_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && ready_q |-> select_q == select && refused_q == !mapped);
  a_one_select : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(select_q));
  a_retrain_pulse : assert property (@(posedge clk_i) disable iff (!rst_ni)
    control_o.retrain_request |=> !control_o.retrain_request);
  a_settings_minimum : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(settings_q.test_time) >= MinTestTime && 32'(settings_q.phase_timeout) >= MinPhaseTimeout &&
      32'(settings_q.flag_count) >= MinFlagCount && 32'(settings_q.train_timeout) >= MinTrainTimeout &&
      32'(settings_q.down_time) >= MinDownTime && 32'(settings_q.backoff) >= MinBackoff &&
      32'(settings_q.replay_timeout) >= MinReplayTimeout &&
      32'(settings_q.replay_limit) >= MinReplayLimit && 32'(settings_q.nak_repeat) >= MinNakRepeat &&
      32'(settings_q.error_window) >= MinErrorWindow && 32'(settings_q.error_limit) >= MinErrorLimit &&
      32'(settings_q.retrain_window) >= MinRetrainWindow &&
      32'(settings_q.retrain_limit) >= MinRetrainLimit);
  a_settings_written_only : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !write_done |=> $stable(settings_q));
  a_irq_set : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> (irq_status_q & $past(irq_events_i)) == $past(irq_events_i));
  a_irq_sticky : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> (irq_status_q & $past(irq_status_q & ~irq_clear)) ==
      $past(irq_status_q & ~irq_clear));
  a_irq_registered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> irq_o == $past(|(irq_status_q & irq_enable_q)));
`endif
  // verilog_format: on

endmodule
