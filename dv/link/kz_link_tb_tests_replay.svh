// Directed tests of NAK ranges, of a NAK against a timer replay, of a retrain amid replays and of a
// gap held across a retrain

class kz_link_tb_replay;
  kz_link_tb_env   env;
  kz_link_tb_tests tests;

  // NAK ranges of nak_wrap, against the three flits f, f + 1 and f + 2 just sent
  localparam int RangeSent = 0;
  localparam int RangeAfterAck = 1;
  localparam int RangePastSend = 2;
  localparam int RangeLost = 3;

  // REPLAY_TIMEOUT of nak_timer_race
  localparam int unsigned RaceTimeout = 64;

  function new(kz_link_tb_tests tests, kz_link_tb_env env);
    this.tests = tests;
    this.env = env;
  endfunction

  // A's tx_next from the flits its router handed over since the link came up
  function seq_t tx_next_a();
    return seq_t'(env.router[EndA].taken - env.router[EndA].taken_at_rise);
  endfunction

  // Until A has every flit acknowledged, with SEQUENCE against the router model's count
  task wait_acked(int unsigned limit, string what);
    bit [31:0] value;
    int unsigned start = now();
    forever begin
      env.apb[EndA].read(LlRegSequence, value);
      if (env.router[EndA].singles == 0 && value[5:0] == tx_next_a() && value[13:8] == tx_next_a()) return;
      if (now() - start > limit) begin
        tb_error($sformatf("%s: A SEQUENCE TX_NEXT %0d TX_ACK %0d, expected both %0d", what, value[5:0],
                           value[13:8], tx_next_a()));
        return;
      end
    end
  endtask

  // Single-flit packets from A's router, until all of them are on A's lanes
  task send_singles(int unsigned count, string what);
    int unsigned base = env.phy[EndA].data_flits;
    int unsigned start = now();
    env.router[EndA].singles += count;
    while (env.phy[EndA].data_flits - base < count) begin
      if (now() - start > 20 * count + 100) begin
        tb_error($sformatf("%s: %0d of %0d flits from A sent", what, env.phy[EndA].data_flits - base, count));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // A's next number brought to a given buffer slot, with everything acknowledged
  task pad_to_slot(int unsigned slot);
    int unsigned count = (slot - tx_next_a()) % KzLlDefaultCfg.ReplayDepth;
    if (count > 0) send_singles(count, "padding");
    wait_acked(500, "padding");
  endtask

  task clear_counter(int side, int index);
    env.apb[side].write(LlRegCounterBase + 12'(4 * index), 32'h0);
  endtask

  task check_counter(int side, int index, int unsigned expected, string what);
    int unsigned value;
    env.read_counter(side, index, value);
    if (value != expected)
      tb_error($sformatf("%s: %s %s is %0d, expected %0d", what, end_name(side), counter_name(index), value,
                         expected));
  endtask

  task clear_replay_counters();
    fork
      begin
        clear_counter(EndA, CntReplayNak);
        clear_counter(EndA, CntReplayTimer);
        clear_counter(EndA, CntNakReceived);
      end
      clear_counter(EndB, CntNakSent);
    join
  endtask

  // Every first number of the 64 for each range. Three flits go out per round, and 3 is coprime
  // to 64, so the rounds of one range start once at every number.
  task nak_wrap();
    env.min_flits = 300;
    tests.bring_up();
    env.apb[EndA].write(LlRegReplayTimeout, 200);
    env.apb[EndB].write(LlRegErrorLimit, 255);
    wait_acked(500, "after bring-up");
    for (int range = RangeSent; range <= RangeLost; range++)
      for (int round = 0; round < SeqSpace; round++) nak_range(range);
    env.traffic(50);
    env.wait_cycles(1500);
  endtask

  // Three new flits from A, then one NAK from B. B's acks are held at the first flit and the NAK
  // is put in B's place, except for RangeLost, where the three flits are lost and B's own NAK
  // names them.
  task nak_range(int range);
    seq_t        first = tx_next_a();
    seq_t        send_end = first + 3;
    seq_t        ack;
    seq_t        nak_first;
    int unsigned nak_count;
    int unsigned base [SeqSpace];
    bit          named [SeqSpace];
    int unsigned replays;
    int unsigned start;
    string       what;

    case (range)
      RangeAfterAck: begin
        ack = first + 2;
        nak_first = first + 1;
        nak_count = 3;
      end
      RangePastSend: begin
        ack = first;
        nak_first = first + 2;
        nak_count = 4;
      end
      default: begin
        ack = first;
        nak_first = first;
        nak_count = 3;
      end
    endcase
    what = $sformatf("flits %0d to %0d, ack %0d, NAK of %0d to %0d%s", first, seq_t'(first + 2), ack, nak_first,
                     seq_t'(nak_first + nak_count - 1), range == RangeLost ? " after their loss" : "");

    // The numbers of the range that lie in [ack, tx_send)
    replays = 0;
    for (int seq = 0; seq < SeqSpace; seq++) named[seq] = 0;
    for (int i = 0; i < nak_count; i++)
      if (seq_t'(nak_first + i - ack) < seq_t'(send_end - ack)) begin
        named[seq_t'(nak_first + i)] = 1;
        replays++;
      end

    clear_replay_counters();
    for (int seq = 0; seq < SeqSpace; seq++) base[seq] = env.phy[EndA].replays_of[seq];

    if (range == RangeLost) begin
      env.phy[EndA].corrupt_match = MatchData;
      env.phy[EndA].corrupt_left = 3;
      send_singles(3, what);
      env.wait_cycles(40);
    end else begin
      env.phy[EndB].held_ack = first;
      env.phy[EndB].hold_ack = 1'b1;
      send_singles(3, what);
      env.phy[EndB].nak_value = '{valid: 1'b1, first: nak_first, count_minus_one: NakCountWidth'(nak_count - 1)};
      env.phy[EndB].nak_ack = ack;
      env.phy[EndB].nak_cycle = now() + 1;
      env.phy[EndB].nak_pending = 1'b1;
      start = now();
      while (env.phy[EndB].nak_pending && now() - start < 20) env.wait_cycles(1);
      if (env.phy[EndB].nak_pending) tb_error($sformatf("%s: no link flit from B took the NAK", what));
      env.phy[EndB].nak_pending = 1'b0;
      env.wait_cycles(30);
      env.phy[EndB].hold_ack = 1'b0;
      env.wait_cycles(10);
    end

    for (int seq = 0; seq < SeqSpace; seq++)
      if (env.phy[EndA].replays_of[seq] - base[seq] != named[seq])
        tb_error($sformatf("%s: flit %0d replayed %0d times, expected %0d", what, seq,
                           env.phy[EndA].replays_of[seq] - base[seq], named[seq]));
    check_counter(EndA, CntReplayNak, replays, what);
    check_counter(EndA, CntNakReceived, 1, what);
    check_counter(EndA, CntReplayTimer, 0, what);
    if (range == RangeLost) check_counter(EndB, CntNakSent, 1, what);
    wait_acked(200, what);
  endtask

  // A NAK of flit a0 alone, put in B's place at cycles swept across the timer's replay of a0.
  // A first round without the NAK finds when the timer's replay shows on the lanes.
  task nak_timer_race();
    localparam int EarliestOffset = -20;
    localparam int LatestOffset = 4;
    int unsigned replay_delay;
    int unsigned sends;
    int unsigned unused;
    int unsigned merged = 0;
    env.min_flits = 300;
    tests.bring_up();
    env.apb[EndA].write(LlRegReplayTimeout, RaceTimeout);
    wait_acked(500, "after bring-up");

    race_round(0, 0, 0, sends, replay_delay);
    $display("timer replay on A's lanes %0d cycles after the flit", replay_delay);

    for (int offset = EarliestOffset; offset <= LatestOffset; offset++) begin
      race_round(1, offset, replay_delay, sends, unused);
      if (sends == 1) merged++;
      if (offset == LatestOffset && sends != 2)
        tb_error($sformatf("NAK placed %0d cycles after the timer replay went out: %0d sends, expected 2", offset,
                           sends));
    end
    if (merged == 0) tb_error("no NAK offset merged with the timer's mark into one replay");
    env.traffic(50);
    env.wait_cycles(1500);
  endtask

  // Three new flits a0 to a0 + 2 from slot 10, B's ack held at a0 until 30 cycles after the
  // timer's replay. Either a0 goes out once, counted by the timer and by the NAK, or the NAK
  // comes after the timer's replay and a0 goes out twice, once for each.
  task race_round(bit with_nak, int offset, int unsigned replay_delay, output int unsigned sends,
                  output int unsigned delay);
    seq_t        first;
    int unsigned base [3];
    int unsigned sent;
    int unsigned release_at;
    int unsigned start;
    string       what;

    pad_to_slot(10);
    first = tx_next_a();
    what = with_nak ? $sformatf("flit %0d, NAK %0d cycles from the timer replay", first, offset) :
        $sformatf("flit %0d, timer alone", first);
    clear_replay_counters();
    for (int i = 0; i < 3; i++) base[i] = env.phy[EndA].replays_of[seq_t'(first + i)];
    env.phy[EndB].held_ack = first;
    env.phy[EndB].hold_ack = 1'b1;
    send_singles(3, what);
    sent = env.phy[EndA].sent_cycle[first];

    if (with_nak) begin
      env.phy[EndB].nak_value = '{valid: 1'b1, first: first, count_minus_one: '0};
      env.phy[EndB].nak_ack = first;
      env.phy[EndB].nak_cycle = sent + replay_delay + offset;
      env.phy[EndB].nak_pending = 1'b1;
      if (env.phy[EndB].nak_cycle <= now()) tb_error($sformatf("%s: NAK cycle already past", what));
      release_at = sent + replay_delay + 30;
    end else begin
      start = now();
      while (env.phy[EndA].replays_of[first] == base[0] && now() - start < 2 * RaceTimeout)
        env.wait_cycles(1);
      release_at = env.phy[EndA].last_replay_cycle + 30;
    end
    delay = env.phy[EndA].last_replay_cycle - sent;
    while (now() < release_at) env.wait_cycles(1);
    if (env.phy[EndB].nak_pending) tb_error($sformatf("%s: no link flit from B took the NAK", what));
    env.phy[EndB].nak_pending = 1'b0;
    env.phy[EndB].hold_ack = 1'b0;
    env.wait_cycles(10);

    sends = env.phy[EndA].replays_of[first] - base[0];
    $display("cycle %0d: %s, %0d sends", now(), what, sends);
    for (int i = 1; i < 3; i++)
      if (env.phy[EndA].replays_of[seq_t'(first + i)] != base[i])
        tb_error($sformatf("%s: flit %0d replayed, though only %0d was named", what, seq_t'(first + i), first));
    if (sends < 1 || sends > 1 + with_nak)
      tb_error($sformatf("%s: %0d sends, expected %s", what, sends, with_nak ? "one or two" : "one"));
    check_counter(EndA, CntReplayTimer, 1, what);
    check_counter(EndA, CntReplayNak, with_nak, what);
    check_counter(EndA, CntNakReceived, with_nak, what);
    wait_acked(200, what);
  endtask

  // Eight link flits from A lost in a row under a steady stream, and B's retrain requested at
  // cycles swept from before A's first replay to after its last. A first round without the
  // retrain finds where the replays fall.
  task retrain_replay_count();
    localparam int unsigned Lost = 8;
    int unsigned last_offset;
    int unsigned replays;
    int unsigned unused;
    int unsigned rounds = 0;
    int unsigned cut = 0;
    env.min_flits = 300;
    tests.bring_up();
    env.write_both(LlRegRetrainLimit, 255);
    env.apb[EndB].write(LlRegErrorLimit, 255);
    env.router[EndB].delay_min = 0;
    env.router[EndB].delay_max = 0;
    env.router[EndA].lanes = 3'b001;
    env.router[EndA].saturate = 1;
    env.router[EndA].traffic = 1;
    env.wait_cycles(200);

    cut_round(Lost, -1, replays, last_offset);
    if (replays != Lost) tb_error($sformatf("%0d of %0d lost flits replayed without a retrain", replays, Lost));
    for (int offset = 0; offset <= int'(last_offset) + 6; offset++) begin
      cut_round(Lost, offset, replays, unused);
      rounds++;
      if (replays > 0 && replays < Lost) cut++;
    end
    if (cut == 0) tb_error("no retrain fell among the replays");

    env.stop_traffic();
    env.router[EndB].delay_max = 6;
    env.traffic(50);
    env.wait_cycles(1500);
    env.quiesce();
    tests.expect_retrains(EndA, 0, 0, 0, 0, rounds);
    tests.expect_retrains(EndB, 0, 0, 0, rounds, 0);
    for (int side = 0; side < 2; side++) tests.expect_no_downs(side);
  endtask

  // One burst of lost flits. With an offset of 0 or more, B requests a retrain that many
  // cycles after the burst was started.
  task cut_round(int unsigned lost, int offset, output int unsigned replays, output int unsigned last_offset);
    int unsigned replays_base;
    int unsigned burst_start;
    int unsigned request = 0;
    int unsigned start;
    int unsigned naks_received;
    int unsigned naks_sent;
    string       what;

    what = offset < 0 ? "no retrain" : $sformatf("retrain at B %0d cycles into the loss", offset);
    clear_replay_counters();
    replays_base = env.phy[EndA].replayed_flits;
    env.phy[EndA].burst_lanes = '1;
    env.phy[EndA].burst_left = lost;
    burst_start = now();
    if (offset >= 0) begin
      while (now() < burst_start + offset) env.wait_cycles(1);
      env.request_retrain(0, 1);
      request = env.apb[EndB].last_access;
    end
    start = now();
    while (env.phy[EndA].burst_left > 0 && now() - start < 50) env.wait_cycles(1);
    if (offset >= 0) begin
      env.wait_cycles(100);
      env.wait_active(kz_link_tb_tests::ActiveLimit, what);
    end
    env.wait_cycles(200);

    replays = env.phy[EndA].replayed_flits - replays_base;
    last_offset = env.phy[EndA].last_replay_cycle - burst_start;
    $display("cycle %0d: %s (loss from cycle %0d, request written at cycle %0d), %0d replays from A%s", now(),
             what, burst_start, request, replays,
             replays > 0 ? $sformatf(", the last at cycle %0d", env.phy[EndA].last_replay_cycle) : "");
    check_counter(EndA, CntReplayNak, replays, what);
    check_counter(EndA, CntReplayTimer, 0, what);
    env.read_counter(EndA, CntNakReceived, naks_received);
    env.read_counter(EndB, CntNakSent, naks_sent);
    if (naks_received != naks_sent)
      tb_error($sformatf("%s: B sent %0d NAKs and A received %0d", what, naks_sent, naks_received));
  endtask

  // One flit from A lost and B's NAK of it lost as well, then a retrain at B before the NAK is
  // due again. The resume from B's rx_expect fills the gap, and B's repeat timer starts again on
  // its entry to Active, so B sends no NAK after the retrain.
  task nak_retrain();
    int unsigned tag;
    int unsigned entries;
    int unsigned naks;
    int unsigned entry;
    int unsigned start;
    env.min_flits = 300;
    tests.bring_up();
    wait_acked(500, "after bring-up");
    clear_replay_counters();
    env.scoreboard.log_tags = 1;

    // Lost flit and lost NAK
    tag = env.router[EndA].next_tag();
    env.phy[EndA].corrupt_match = MatchTag;
    env.phy[EndA].corrupt_value = tag;
    env.phy[EndA].corrupt_left = 1;
    env.phy[EndB].corrupt_match = MatchNak;
    env.phy[EndB].corrupt_left = 1;
    send_singles(3, "flits with a gap");
    tests.wait_until_corrupted(EndA, 200, "data flit");
    tests.wait_until_corrupted(EndB, 200, "NAK");

    // Retrain at B while the gap is open
    entries = env.phy[EndB].active_entries;
    naks = env.phy[EndB].nak_flits;
    env.request_retrain(0, 1);
    start = now();
    while (env.phy[EndB].active_entries == entries && now() - start < kz_link_tb_tests::ActiveLimit)
      env.wait_cycles(1);
    if (env.phy[EndB].active_entries == entries) tb_error("B sent no link flits after the retrain");
    entry = env.phy[EndB].entry_cycle;
    while (now() < entry + 2 * KzLlDefaultCfg.NakRepeat) env.wait_cycles(1);

    if (env.phy[EndB].nak_flits != naks)
      tb_error($sformatf("B sent %0d NAKs in the %0d cycles after its entry to Active at cycle %0d, expected none",
                         env.phy[EndB].nak_flits - naks, now() - entry, entry));
    if (!env.scoreboard.tag_latency.exists(tag)) tb_error($sformatf("flit %08h not delivered after the retrain", tag));
    check_counter(EndB, CntNakSent, 1, "gap across a retrain");
    check_counter(EndA, CntNakReceived, 0, "gap across a retrain");
    check_counter(EndA, CntReplayNak, 0, "gap across a retrain");
    check_counter(EndA, CntReplayTimer, 0, "gap across a retrain");

    env.traffic(50);
    env.wait_cycles(1500);
    env.quiesce();
    tests.expect_retrains(EndA, 0, 0, 0, 0, 1);
    tests.expect_retrains(EndB, 0, 0, 0, 1, 0);
    for (int side = 0; side < 2; side++) tests.expect_no_downs(side);
  endtask
endclass
