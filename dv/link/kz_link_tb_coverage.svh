// Cover points of the link testbench, sampled from the APB buses, the PHY model's decode and
// the receivers' duplicate pulse

class kz_link_tb_coverage;
  localparam int ReplayByNak = 0;
  localparam int ReplayByTimer = 1;

  localparam int SequenceDuplicate = 0;
  localparam int SequenceWrap = 1;

  // What each end last showed
  width_e      receive_width [2];
  width_e      retrain_width [2];
  bit          retraining    [2];
  bit          lanes_known   [2];
  phy_mask_t   last_rx_lanes [2];

  // Per direction, from the PHY model's decode
  bit          nak_known     [2];
  kz_ll_nak_t  last_nak      [2];
  bit          data_known    [2];
  seq_t        last_data_seq [2];
  kz_ll_credits_t last_credits [2];

  covergroup cg_retrain with function sample(int cause, int width, int side);
    cp_cause: coverpoint cause {
      bins lane = {RetrainLane};
      bins error = {RetrainError};
      bins replay = {RetrainReplay};
      bins firmware = {RetrainFirmware};
      bins partner = {RetrainPartner};
    }
    cp_width: coverpoint width {
      bins x1 = {WidthX1};
      bins x2 = {WidthX2};
      bins x4 = {WidthX4};
    }
    cp_end: coverpoint side {
      bins a = {EndA};
      bins b = {EndB};
    }
    x_cause_width_end: cross cp_cause, cp_width, cp_end;
  endgroup

  covergroup cg_down with function sample(int cause);
    cp_cause: coverpoint cause {
      bins lanes = {DownLanes};
      bins train_failed = {DownTrainFailed};
      bins retrain_limit = {DownRetrainLimit};
      bins not_ready = {DownNotReady};
      bins firmware = {DownFirmware};
      bins partner = {DownPartner};
    }
  endgroup

  covergroup cg_nak with function sample(int count, bit repeated);
    cp_range: coverpoint count {
      bins one = {1};
      bins more = {[2:MaxNakCount]};
    }
    cp_repeat: coverpoint repeated {
      bins first = {0};
      bins repeated = {1};
    }
    x_range_repeat: cross cp_range, cp_repeat;
  endgroup

  covergroup cg_replay with function sample(int kind);
    cp_kind: coverpoint kind {
      bins nak = {ReplayByNak};
      bins timer = {ReplayByTimer};
    }
  endgroup

  covergroup cg_sequence with function sample(int kind);
    cp_kind: coverpoint kind {
      bins duplicate = {SequenceDuplicate};
      bins wrap = {SequenceWrap};
    }
  endgroup

  // Difference of a received count to the last one, per lane of the router
  covergroup cg_credit with function sample(int lane, int difference);
    cp_lane: coverpoint lane {
      bins adaptive = {0};
      bins escape = {1};
      bins control = {2};
    }
    cp_difference: coverpoint difference {
      bins one = {1};
      bins more = {[2:31]};
    }
    x_lane_difference: cross cp_lane, cp_difference;
  endgroup

  covergroup cg_lane_back with function sample(int side);
    cp_end: coverpoint side {
      bins a = {EndA};
      bins b = {EndB};
    }
  endgroup

  covergroup cg_irq with function sample(int cause);
    cp_cause: coverpoint cause {
      bins link_down = {0};
      bins link_up = {1};
      bins width_change = {2};
      bins retrain = {3};
    }
  endgroup

  function new();
    cg_retrain = new();
    cg_down = new();
    cg_nak = new();
    cg_replay = new();
    cg_sequence = new();
    cg_credit = new();
    cg_lane_back = new();
    cg_irq = new();
    for (int side = 0; side < 2; side++) begin
      receive_width[side] = WidthNone;
      retrain_width[side] = WidthNone;
      retraining[side] = 0;
      lanes_known[side] = 0;
      last_rx_lanes[side] = '0;
      nak_known[side] = 0;
      last_nak[side] = '0;
      data_known[side] = 0;
      last_data_seq[side] = '0;
      last_credits[side] = '0;
    end
  endfunction

  // Called once a cycle away from the clock edge, when the pins and the PHY model have settled
  function void step(bit duplicate_a, bit duplicate_b);
    if (duplicate_a === 1'b1 || duplicate_b === 1'b1) cg_sequence.sample(SequenceDuplicate);
    for (int side = 0; side < 2; side++) begin
      apb_cycle(side);
      if (end_vif[side].rst_n !== 1'b1 || end_vif[side].link_up !== 1'b1) lanes_known[side] = 0;
    end
    for (int from = 0; from < 2; from++) phy_cycle(from);
  endfunction

  // Completed APB transfers
  function void apb_cycle(int side);
    virtual kz_link_tb_end_if pins = end_vif[side];
    if (pins.rst_n !== 1'b1 || pins.apb_req.psel !== 1'b1 || pins.apb_req.penable !== 1'b1 ||
        pins.apb_rsp.pready !== 1'b1 || pins.apb_req.pwrite !== 1'b0)
      return;
    apb_read(side, pins.apb_req.paddr, pins.apb_rsp.prdata);
  endfunction

  function void apb_read(int side, bit [11:0] addr, bit [31:0] data);
    int index;
    case (addr)
      LlRegStatus: status_read(side, data);
      LlRegCause: begin
        if (data[2:0] != 3'(DownNone)) cg_down.sample(int'(data[2:0]));
        if (data[6:4] != 3'(RetrainNone) && retrain_width[side] != WidthNone)
          cg_retrain.sample(int'(data[6:4]), int'(retrain_width[side]), side);
      end
      LlRegIrqStatus:
        for (int cause = 0; cause < $bits(kz_ll_irq_t); cause++)
          if (data[cause]) cg_irq.sample(cause);
      default:
        if (addr >= LlRegCounterBase && addr < LlRegCounterBase + 12'(4 * NumCounters) && data != 0) begin
          index = int'(addr - LlRegCounterBase) / 4;
          case (index)
            CntReplayNak: cg_replay.sample(ReplayByNak);
            CntReplayTimer: cg_replay.sample(ReplayByTimer);
            CntDownLanes: cg_down.sample(int'(DownLanes));
            CntDownTrainFailed: cg_down.sample(int'(DownTrainFailed));
            CntDownRetrainLimit: cg_down.sample(int'(DownRetrainLimit));
            CntDownNotReady: cg_down.sample(int'(DownNotReady));
            CntDownFirmware: cg_down.sample(int'(DownFirmware));
            CntDownPartner: cg_down.sample(int'(DownPartner));
            default: ;
          endcase
        end
    endcase
  endfunction

  // A lane missing from the receive lanes of one Active read and back in the next, with
  // link_up high in between
  function void status_read(int side, bit [31:0] data);
    phy_mask_t rx_lanes = data[15:12];
    if (link_state_e'(data[2:0]) != StateActive) return;
    if (lanes_known[side] && (rx_lanes & ~last_rx_lanes[side]) != '0) cg_lane_back.sample(side);
    lanes_known[side] = 1;
    last_rx_lanes[side] = rx_lanes;
  endfunction

  // Link flits and sets of one direction as the PHY model decoded them
  function void phy_cycle(int from);
    virtual kz_link_tb_phy_if phy = phy_vif[from];
    int to = 1 - from;

    // Width the far end receives at, from the lanes that carry link flit chunks
    case (phy.flit_lanes)
      0: ;
      1: receive_width[to] = WidthX1;
      2, 3: receive_width[to] = WidthX2;
      default: receive_width[to] = WidthX4;
    endcase

    // The first retrain set after link flits starts a retrain at the sending end
    if (phy.set_seen && phy.set.kind == SetTest && phy.set.retrain && !retraining[from]) begin
      retraining[from] = 1;
      retrain_width[from] = receive_width[from];
    end
    if (phy.flit_lanes > 0) retraining[from] = 0;

    // A link reset clears the numbers and the credit counts
    if (phy.set_seen && phy.set.kind == SetTest && !phy.set.retrain) begin
      nak_known[from] = 0;
      data_known[from] = 0;
      last_credits[from] = '0;
    end

    if (phy.sent_good) begin
      if (phy.sent.nak.valid) begin
        cg_nak.sample(int'(phy.sent.nak.count_minus_one) + 1,
                      nak_known[from] && phy.sent.nak == last_nak[from]);
        nak_known[from] = 1;
        last_nak[from] = phy.sent.nak;
      end
      if (phy.sent.kind == FlitData) begin
        if (data_known[from] && last_data_seq[from] == seq_t'(SeqSpace - 1) && phy.sent.seq == '0)
          cg_sequence.sample(SequenceWrap);
        data_known[from] = 1;
        last_data_seq[from] = phy.sent.seq;
      end
    end

    if (phy.received_good) begin
      credit_step(0, int'(phy.received.credits.adaptive) - int'(last_credits[from].adaptive), 32);
      credit_step(1, int'(phy.received.credits.escape) - int'(last_credits[from].escape), 16);
      credit_step(2, int'(phy.received.credits.control) - int'(last_credits[from].control), 2);
      last_credits[from] = phy.received.credits;
    end
  endfunction

  function void credit_step(int lane, int difference, int modulus);
    if (difference < 0) difference += modulus;
    if (difference > 0) cg_credit.sample(lane, difference);
  endfunction
endclass
