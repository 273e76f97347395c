// PHY model of one direction: four lanes with latency, bit errors and lane deaths
module kz_link_tb_phy
  import kz_ll_pkg::*;
  import kz_link_tb_defs_pkg::*;
(
  input  logic                   clk_i,
  input  int unsigned            cycle_i,
  input  kz_ll_phy_t             tx_i,
  output kz_ll_phy_t             rx_o,
  output logic [NumPhyLanes-1:0] lane_ok_o,
  kz_link_tb_phy_if              ctl
);
  localparam int unsigned MaxLatency = 3;

  kz_ll_phy_t             line    [MaxLatency];
  logic [NumPhyLanes-1:0] ok_line [MaxLatency];

  int unsigned tap;
  assign tap = ctl.latency < 1 ? 0 : (ctl.latency > MaxLatency ? MaxLatency - 1 : ctl.latency - 1);
  assign rx_o = line[tap];
  assign lane_ok_o = ok_line[tap];

  // Sender's next in-order number, as its idle and in-order data flits show it
  seq_t next_seq = '0;
  logic seq_known = 1'b0;
  logic flagged_q = 1'b0;

  // Every instance of a module starts from the same random seed, so the PHYs of a network
  // would corrupt the same cycles. Each model draws from its own generator instead, seeded
  // from the run's seed and its instance path.
  longint unsigned stream = 0;

  initial begin
    string           path;
    longint unsigned hash;
    path = $sformatf("%m");
    hash = 64'hCBF29CE484222325;
    foreach (path[i]) hash = (hash ^ longint'(path[i])) * 64'h100000001B3;
    stream = hash ^ {32'h0, $urandom};
    for (int i = 0; i < MaxLatency; i++) begin
      line[i] = '0;
      ok_line[i] = '0;
    end
  end

  // SplitMix64
  function automatic longint unsigned draw();
    longint unsigned mixed;
    stream += 64'h9E3779B97F4A7C15;
    mixed = stream;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58476D1CE4E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D049BB133111EB;
    return mixed ^ (mixed >> 31);
  endfunction

  function automatic int unsigned draw_below(int unsigned limit);
    return int'(draw() % longint'(limit));
  endfunction

  function automatic chunk_t random_chunk();
    return chunk_t'(draw());
  endfunction

  function automatic chunk_t one_bit();
    return chunk_t'(1) << draw_below(ChunkWidth);
  endfunction

  always @(posedge clk_i) begin
    kz_ll_phy_t             word;
    logic [NumPhyLanes-1:0] ok;
    kz_ll_flit_t            flit;
    kz_ll_set_t             set;
    logic                   all_valid;
    logic                   good_flit;
    logic                   set_seen;
    logic                   hit;
    logic                   touched;
    logic                   training;
    logic                   flagged;
    logic                   any_valid;
    logic                   put_nak;
    kz_ll_flit_t            rewritten;
    int                     lane;

    word = tx_i;
    ok = '1;
    all_valid = 1'b1;
    for (int i = 0; i < NumPhyLanes; i++) all_valid &= tx_i[i].valid === 1'b1;

    // What the sender put on the lanes
    flit = kz_ll_flit_t'({tx_i[3].data, tx_i[2].data, tx_i[1].data, tx_i[0].data});
    good_flit = all_valid && crc24(flit[CheckedBits-1:0]) == flit.crc &&
        (flit.kind == FlitData || flit.kind == FlitIdle);
    set_seen = 1'b0;
    set = '0;
    for (int i = 0; i < NumPhyLanes; i++)
      if (!set_seen && tx_i[i].valid === 1'b1 && set_is_good(tx_i[i].data, phy_index_t'(i))) begin
        set_seen = 1'b1;
        set = kz_ll_set_t'(tx_i[i].data);
      end

    // Statistics
    if (good_flit && flit.kind == FlitData) ctl.data_flits++;
    if (good_flit && flit.nak.valid) ctl.nak_flits++;
    if (set_seen) begin
      case (set.kind)
        SetTest: begin
          ctl.test_sets++;
          if (set.retrain) ctl.retrain_sets++;
        end
        SetConfig: ctl.config_sets++;
        SetDown: begin
          ctl.down_sets++;
          if (ctl.first_down_cycle == 0) ctl.first_down_cycle = cycle_i;
        end
        default: ;
      endcase
      if (set.kind != SetSpare) ctl.last_set_cycle = cycle_i;
    end

    // Down and spare sets on every lane
    for (int i = 0; i < NumPhyLanes; i++)
      if (tx_i[i].valid === 1'b1 && set_is_good(tx_i[i].data, phy_index_t'(i)) &&
          tx_i[i].data[1:0] inside {SetDown, SetSpare}) begin
        if (tx_i[i].data[1:0] == SetSpare) ctl.spare_sets[i]++;
        else ctl.lane_down_sets[i]++;
        if (tx_i[i].data != bare_set(tx_i[i].data[1:0], i)) begin
          if (ctl.bad_sets == 0) begin
            ctl.first_bad_set = tx_i[i].data;
            ctl.first_bad_lane = i;
            ctl.first_bad_cycle = cycle_i;
          end
          ctl.bad_sets++;
        end
      end

    // Flagged config sets in a row, up to the first cycle of link flits
    training = set_seen && set.kind != SetSpare;
    flagged = set_seen && set.kind == SetConfig && set.flag;
    any_valid = 1'b0;
    for (int i = 0; i < NumPhyLanes; i++) any_valid |= tx_i[i].valid === 1'b1;
    if (flagged) begin
      ctl.flag_run++;
    end else begin
      if (flagged_q && !training && any_valid) begin
        ctl.active_entries++;
        ctl.entry_flag_run = ctl.flag_run;
        ctl.entry_cycle = cycle_i;
      end
      ctl.flag_run = 0;
    end
    flagged_q = flagged;

    // Replays: a data flit whose number is not the next in order
    if (training) seq_known = 1'b0;
    if (good_flit && flit.kind == FlitIdle) begin
      next_seq = flit.seq;
      seq_known = 1'b1;
    end else if (good_flit && flit.kind == FlitData) begin
      if (seq_known && flit.seq != next_seq) begin
        ctl.replayed_flits++;
        ctl.replays_of[flit.seq]++;
        ctl.last_replay_cycle = cycle_i;
      end else begin
        ctl.sent_cycle[flit.seq] = cycle_i;
        next_seq = flit.seq + 1'b1;
        seq_known = 1'b1;
      end
    end

    // Ack and NAK in the sender's place
    put_nak = good_flit && ctl.nak_pending && cycle_i >= ctl.nak_cycle;
    if (good_flit && (ctl.hold_ack || put_nak)) begin
      rewritten = flit;
      if (put_nak) begin
        rewritten.nak = ctl.nak_value;
        ctl.held_ack = ctl.nak_ack;
        ctl.nak_pending = 1'b0;
        rewritten.ack = ctl.nak_ack;
      end else begin
        rewritten.ack = ctl.held_ack;
      end
      rewritten.crc = crc24(rewritten[CheckedBits-1:0]);
      for (int i = 0; i < NumPhyLanes; i++) word[i].data = rewritten[ChunkWidth*i+:ChunkWidth];
    end

    // Targeted corruption of one link flit or one flagged set
    touched = 1'b0;
    if (ctl.corrupt_left > 0) begin
      case (ctl.corrupt_match)
        MatchData: hit = good_flit && flit.kind == FlitData;
        MatchNak: hit = good_flit && flit.nak.valid;
        MatchSeq: hit = good_flit && flit.kind == FlitData && flit.seq == seq_t'(ctl.corrupt_value);
        MatchTag:
          hit = good_flit && flit.kind == FlitData && flit.payload[31:0] == ctl.corrupt_value[31:0];
        MatchFlagSet: hit = set_seen && set.kind == SetConfig && set.flag;
        default: hit = good_flit;
      endcase
      if (hit) begin
        ctl.corrupt_left--;
        if (ctl.corrupt_match == MatchFlagSet) begin
          for (int i = 0; i < NumPhyLanes; i++) word[i].data ^= one_bit();
          ctl.corrupted_sets++;
        end else begin
          lane = draw_below(NumPhyLanes);
          word[lane].data ^= one_bit();
          touched = 1'b1;
        end
      end
    end

    // Random errors per link flit and per chunk
    if (good_flit && ctl.flit_error_ppm > 0 && draw_below(1000000) < ctl.flit_error_ppm) begin
      lane = draw_below(NumPhyLanes);
      word[lane].data ^= one_bit();
      touched = 1'b1;
    end
    if (ctl.chunk_error_ppm > 0)
      for (int i = 0; i < NumPhyLanes; i++)
        if (tx_i[i].valid === 1'b1 && draw_below(1000000) < ctl.chunk_error_ppm) begin
          word[i].data ^= one_bit();
          ctl.corrupted_chunks++;
          touched = 1'b1;
        end

    // Burst: every chunk of the chosen lanes is overwritten
    if (ctl.burst_left > 0) begin
      ctl.burst_left--;
      for (int i = 0; i < NumPhyLanes; i++)
        if (ctl.burst_lanes[i] && tx_i[i].valid === 1'b1) begin
          word[i].data ^= random_chunk() | one_bit();
          ctl.corrupted_chunks++;
          touched = 1'b1;
        end
    end

    if (touched && good_flit) begin
      ctl.corrupted_flits++;
      ctl.last_corrupt_cycle = cycle_i;
    end

    // Dead lanes
    for (int i = 0; i < NumPhyLanes; i++)
      case (ctl.lane_mode[i])
        LaneSilent: begin
          word[i].valid = 1'b1;
          word[i].data = random_chunk();
        end
        LaneLoud: begin
          word[i].valid = 1'b0;
          word[i].data = random_chunk();
          ok[i] = 1'b0;
        end
        default: ;
      endcase

    for (int i = 0; i < NumPhyLanes; i++)
      if (word[i].valid !== 1'b1) word[i].valid = 1'b0;

    // Decode for the coverage
    ctl.sent_good = good_flit;
    ctl.sent = flit;
    ctl.set_seen = set_seen;
    ctl.set = set;
    ctl.flit_lanes = 0;
    for (int i = 0; i < NumPhyLanes; i++)
      if (tx_i[i].valid === 1'b1 && !set_is_good(tx_i[i].data, phy_index_t'(i))) ctl.flit_lanes++;
    ctl.received = kz_ll_flit_t'({word[3].data, word[2].data, word[1].data, word[0].data});
    ctl.received_good = word[0].valid && word[1].valid && word[2].valid && word[3].valid &&
        crc24(ctl.received[CheckedBits-1:0]) == ctl.received.crc &&
        (ctl.received.kind == FlitData || ctl.received.kind == FlitIdle);

    line[0] <= word;
    ok_line[0] <= ok;
    for (int i = 1; i < MaxLatency; i++) begin
      line[i] <= line[i-1];
      ok_line[i] <= ok_line[i-1];
    end
  end
endmodule
