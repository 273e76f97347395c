// Link layer receiver against a reference model of the order, hold, NAK and credit rules
module tb_ll_rx;
  import kz_pkg::*;
  import kz_ll_pkg::*;

  localparam time ClkPeriod = 10ns;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int MaxOutstanding = 27;

  // A held flit whose gap has closed must reach the router within this many
  // cycles, or one cycle after the flit before it. The write and the one-cycle
  // read of the hold RAM take three, and we allow one more.
  localparam int HeldLatency = 4;

  // Two NAK requests in a row are exactly NakRepeat cycles apart. After an
  // advance of rx_expect or entry to Active the repeat may come one cycle early
  // or this many late, because that restart point is only seen through a
  // registered output or an input.
  localparam int NakSlack = 2;

  // Partner transmitter of the random test
  localparam int ReplayTimerCycles = 48;
  localparam int AckDelay = 6;
  localparam int NakDelay = 6;
  localparam int CreditDelay = 8;

  typedef enum int {
    ChSlot,
    ChGood,
    ChCrc,
    ChDup,
    ChPeer,
    ChNak,
    ChReceived,
    NumChannels
  } channel_e;

  typedef enum int {
    MarkQuiet,
    MarkAdvance,
    MarkNewNak,
    MarkRepeat,
    NumMarks
  } mark_e;

  logic            clk;
  logic            rst_n;
  kz_ll_flit_t     flit;
  logic            flit_valid;
  logic            active;
  logic            link_up;
  logic            link_reset;
  kz_ll_settings_t settings;
  kz_flit_t        router_flit;
  kz_credit_t      router_credit;
  kz_ll_peer_t     peer;
  seq_t            rx_expect;
  kz_ll_nak_t      nak_req;
  logic            flit_good;
  logic            crc_error;
  logic            slot;
  logic            flit_received;
  logic            duplicate;

  kz_ll_rx #(
    .Cfg     (KzLlDefaultCfg),
    .flit_t  (kz_flit_t),
    .credit_t(kz_credit_t)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .flit_i         (flit),
    .flit_valid_i   (flit_valid),
    .active_i       (active),
    .link_up_i      (link_up),
    .link_reset_i   (link_reset),
    .settings_i     (settings),
    .router_flit_o  (router_flit),
    .router_credit_o(router_credit),
    .peer_o         (peer),
    .rx_expect_o    (rx_expect),
    .nak_req_o      (nak_req),
    .flit_good_o    (flit_good),
    .crc_error_o    (crc_error),
    .slot_o         (slot),
    .flit_received_o(flit_received),
    .duplicate_o    (duplicate)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // The model, the checks and the stimulus are methods of a class, because Verilator copies a
  // module's tasks and functions into every caller, and on this testbench it ran for more than
  // nine minutes before writing any C++. A class method is compiled once.
  class bench;
    kz_tb_common_pkg::kz_tb_random rng;
    int cycle;
    int errors;
    int checks;
    string test_name;

    // Inputs of the next cycle
    logic drive_active;
    logic drive_up;
    logic drive_reset;
    int slot_gap;
    int nak_repeat;

    // Reference receiver, numbers counted from the last link reset
    int expect_abs;
    int top_abs;
    int deliver_abs;
    payload_t store[int];
    int ready_at[int];
    bit passed_at_once[int];
    bit late_reported[int];
    int last_delivery;
    int credit_last[NumLanes];
    int credit_due[NumLanes];
    int credit_due_prev[NumLanes];
    int credit_paid[NumLanes];
    bit up_prev;
    bit active_prev;

    // Expected pulses by input cycle, with the output's lag found at its first pulse
    logic [32:0] expected[longint];
    int lag[NumChannels];
    bit lag_zero_ruled_out[NumChannels];
    int seen_total[NumChannels];

    // What the receiver showed
    int seen_expect_abs;
    bit expect_moved;
    int mark_cycle;
    mark_e mark_kind;
    int repeat_offsets[NumMarks][NakSlack+2];
    int repeats_seen;
    kz_ll_nak_t seen_naks[$];
    kz_ll_nak_t nak_feedback[$];
    int delivered_total;
    int passed_total;
    int held_total;
    int max_held_latency;
    int max_pass_latency;

    // Partner transmitter
    payload_t sent_payload[int];
    kz_ll_credits_t partner_credits;
    int next_number;

    function void fail(input string message);
      errors++;
      $error("cycle %0d %s: %s", cycle, test_name, message);
    endfunction

    function void check(input bit ok, input string message);
      checks++;
      if (!ok) begin
        fail(message);
      end
    endfunction

    function int distance(input int from, input seq_t to);
      return int'(seq_t'(to - seq_t'(from)));
    endfunction

    function int min_int(input int a, input int b);
      return (a < b) ? a : b;
    endfunction

    function int max_int(input int a, input int b);
      return (a > b) ? a : b;
    endfunction

    function kz_ll_nak_t make_nak(input int first, input int count);
      kz_ll_nak_t nak;
      nak.valid = 1'b1;
      nak.first = seq_t'(first);
      nak.count_minus_one = 4'(min_int(count, MaxNakCount) - 1);
      return nak;
    endfunction

    // Credits per router lane
    function int credit_modulus(input int lane);
      case (lane)
        0:       return 1 << AdaptiveCountWidth;
        1:       return 1 << EscapeCountWidth;
        default: return 1 << ControlCountWidth;
      endcase
    endfunction

    function int credit_depth(input int lane);
      case (lane)
        0:       return int'(KzLlDefaultCfg.AdaptiveCredits);
        1:       return int'(KzLlDefaultCfg.EscapeCredits);
        default: return int'(KzLlDefaultCfg.ControlCredits);
      endcase
    endfunction

    function int credit_count(input kz_ll_credits_t credits, input int lane);
      case (lane)
        0:       return int'(credits.adaptive);
        1:       return int'(credits.escape);
        default: return int'(credits.control);
      endcase
    endfunction

    function kz_ll_credits_t credit_add(input kz_ll_credits_t credits, input int lane,
                                                  input int amount);
      kz_ll_credits_t result;
      result = credits;
      case (lane)
        0:       result.adaptive = result.adaptive + AdaptiveCountWidth'(amount);
        1:       result.escape = result.escape + EscapeCountWidth'(amount);
        default: result.control = result.control + ControlCountWidth'(amount);
      endcase
      return result;
    endfunction

    function int credits_owed();
      int owed;
      owed = 0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        owed += credit_due[lane] - credit_paid[lane];
      end
      return owed;
    endfunction

    // Expected pulses
    function longint channel_key(input int at, input int channel);
      return longint'(at) * NumChannels + longint'(channel);
    endfunction

    function void put(input int channel, input logic [31:0] value);
      expected[channel_key(cycle, channel)] = {1'b1, value};
    endfunction

    function logic [32:0] get(input int at, input int channel);
      longint key;
      key = channel_key(at, channel);
      return expected.exists(key) ? expected[key] : '0;
    endfunction

    function string channel_name(input int channel);
      case (channel)
        ChSlot:  return "slot_o";
        ChGood:  return "flit_good_o";
        ChCrc:   return "crc_error_o";
        ChDup:   return "duplicate_o";
        ChPeer:  return "peer_o";
        ChNak:   return "nak_req_o";
        default: return "router_flit_o after flit_received_o";
      endcase
    endfunction

    // Reference receiver
    function void model_reset();
      expect_abs  = 0;
      top_abs     = 0;
      deliver_abs = 0;
      store.delete();
      ready_at.delete();
      passed_at_once.delete();
      late_reported.delete();
      for (int lane = 0; lane < NumLanes; lane++) begin
        credit_last[lane] = 0;
        credit_due[lane]  = credit_paid[lane];
      end
      seen_expect_abs = 0;
    endfunction

    function void request_nak(input int first, input int count);
      put(ChNak, 32'(make_nak(first, count)));
    endfunction

    // The NAK a repeat must carry now: from the expected number to the next held
    // flit or the top, at most 16
    function kz_ll_nak_t repeat_value();
      int stop;
      int key;
      stop = top_abs;
      if (store.first(key) != 0) begin
        do begin
          if (key > expect_abs) begin
            stop = min_int(stop, key);
            break;
          end
        end while (store.next(key) != 0);
      end
      return make_nak(expect_abs, max_int(stop - expect_abs, 1));
    endfunction

    function void model_input();
      kz_ll_flit_t received;
      int gap;
      int number;
      bit at_once;
      received = flit;
      if (link_reset) begin
        model_reset();
        return;
      end
      if (!active || !flit_valid) begin
        return;
      end

      put(ChSlot, '0);
      if (received.crc != crc24(received[CheckedBits-1:0]) ||
          !(received.kind inside {FlitData, FlitIdle})) begin
        put(ChCrc, '0);
        return;
      end
      put(ChGood, '0);
      put(ChPeer, 32'({1'b1, received.ack, received.nak}));

      for (int lane = 0; lane < NumLanes; lane++) begin
        int count;
        count = credit_count(received.credits, lane);
        credit_due[lane] += (count - credit_last[lane] + credit_modulus(lane)) % credit_modulus(lane);
        credit_last[lane] = count;
      end

      // Idle: the next number shows a loss of the last flits
      if (received.kind == FlitIdle) begin
        gap = distance(top_abs, received.seq);
        if (gap >= 1 && gap < Window) begin
          request_nak(top_abs, gap);
          top_abs += gap;
        end
        return;
      end

      // Data: duplicate, or kept and maybe beyond the top
      gap = distance(expect_abs, received.seq);
      if (gap >= Window || store.exists(expect_abs + gap)) begin
        put(ChDup, '0);
        return;
      end
      number = expect_abs + gap;
      store[number] = received.payload;
      at_once = number == expect_abs && deliver_abs == expect_abs;
      if (distance(top_abs, received.seq) < Window) begin
        if (number != top_abs) begin
          request_nak(top_abs, number - top_abs);
        end
        top_abs = number + 1;
      end
      while (store.exists(expect_abs)) begin
        ready_at[expect_abs] = cycle;
        passed_at_once[expect_abs] = at_once && expect_abs == number;
        expect_abs++;
      end
    endfunction

    // Output checks
    function void check_quiet_in_reset();
      checks++;
      if (router_flit.valid || router_credit != '0 || peer.valid || nak_req.valid || flit_good ||
          crc_error || slot || flit_received || duplicate || rx_expect != '0) begin
        fail($sformatf("outputs active in reset: flit %b credit %b peer %b nak %b pulses %b%b%b%b%b expect %0d",
                       router_flit.valid, router_credit, peer.valid, nak_req.valid, flit_good,
                       crc_error, slot, flit_received, duplicate, rx_expect));
      end
    endfunction

    // Pulses one per lane per cycle: allowed for what was owed a cycle ago,
    // required for what was owed two cycles ago, never a cycle after link_up low
    function void check_credits();
      for (int lane = 0; lane < NumLanes; lane++) begin
        bit pulse;
        int allowed;
        int owed_before;
        pulse = router_credit.credit[lane];
        allowed = credit_due[lane] - credit_paid[lane];
        owed_before = credit_due_prev[lane] - credit_paid[lane];
        checks++;
        if (pulse && !up_prev) begin
          fail($sformatf("credit pulse on lane %0d a cycle after link_up low", lane));
        end else if (pulse && allowed <= 0) begin
          fail($sformatf("credit pulse on lane %0d with nothing owed", lane));
        end else if (!pulse && up_prev && owed_before > 0) begin
          fail($sformatf("lane %0d owes %0d credits and pays none", lane, owed_before));
        end
        if (pulse) begin
          credit_paid[lane]++;
        end
      end
    endfunction

    function void check_expect();
      int behind;
      int shown;
      behind = distance(int'(rx_expect), seq_t'(expect_abs));
      checks++;
      expect_moved = 1'b0;
      if (behind >= Window) begin
        fail($sformatf("rx_expect %0d is ahead of %0d", rx_expect, seq_t'(expect_abs)));
        return;
      end
      shown = expect_abs - behind;
      if (shown < seen_expect_abs) begin
        fail($sformatf("rx_expect went back from %0d to %0d", seq_t'(seen_expect_abs), rx_expect));
      end else if (shown < min_int(expect_abs, seen_expect_abs + 1)) begin
        fail($sformatf("rx_expect stays at %0d while %0d is received", rx_expect,
                       seq_t'(seen_expect_abs)));
      end
      expect_moved = shown != seen_expect_abs;
      seen_expect_abs = shown;
    endfunction

    function void check_router();
      bit ready;
      int deadline;
      ready = deliver_abs < expect_abs && ready_at[deliver_abs] < cycle;
      checks++;
      if (router_flit.valid) begin
        if (!up_prev) begin
          fail($sformatf("router flit %h a cycle after link_up low", router_flit));
        end else if (!ready) begin
          fail($sformatf("router flit %h, but nothing is due (next %0d, expect %0d)", router_flit,
                         seq_t'(deliver_abs), seq_t'(expect_abs)));
        end else begin
          kz_flit_t want;
          int latency;
          want = {1'b1, store[deliver_abs]};
          if (router_flit !== want) begin
            fail($sformatf("router flit of number %0d is %h, expected %h", seq_t'(deliver_abs),
                           router_flit, want));
          end
          latency = cycle - max_int(ready_at[deliver_abs], last_delivery);
          if (passed_at_once[deliver_abs]) begin
            passed_total++;
            max_pass_latency = max_int(max_pass_latency, latency);
          end else begin
            held_total++;
            max_held_latency = max_int(max_held_latency, latency);
          end
          store.delete(deliver_abs);
          ready_at.delete(deliver_abs);
          passed_at_once.delete(deliver_abs);
          late_reported.delete(deliver_abs);
          deliver_abs++;
          delivered_total++;
          last_delivery = cycle;
        end
      end else if (ready && up_prev && !late_reported.exists(deliver_abs)) begin
        deadline = passed_at_once[deliver_abs] ? ready_at[deliver_abs] + 1 :
            max_int(ready_at[deliver_abs] + HeldLatency, last_delivery + 1);
        if (cycle > deadline) begin
          fail($sformatf("flit %0d (%s, gap closed in cycle %0d) not at the router by cycle %0d",
                         seq_t'(deliver_abs), passed_at_once[deliver_abs] ? "in order" : "held",
                         ready_at[deliver_abs], deadline));
          late_reported[deliver_abs] = 1'b1;
        end
      end
    endfunction

    function void check_channel(input int channel, input bit seen,
                                          input logic [31:0] value);
      logic [32:0] now_expected;
      logic [32:0] previous;
      logic [32:0] want;
      now_expected = get(cycle, channel);
      previous = get(cycle - 1, channel);
      if (seen) begin
        seen_total[channel]++;
      end
      if (lag[channel] < 0) begin
        if (seen && now_expected[32] && !lag_zero_ruled_out[channel]) begin
          lag[channel] = 0;
        end else if (previous[32]) begin
          lag[channel] = 1;
        end else if (seen) begin
          fail($sformatf("%s pulse with no flit to explain it", channel_name(channel)));
          return;
        end else begin
          if (now_expected[32]) begin
            lag_zero_ruled_out[channel] = 1'b1;
          end
          return;
        end
      end
      want = (lag[channel] == 0) ? now_expected : previous;
      checks++;
      if (seen != want[32]) begin
        fail($sformatf("%s %s", channel_name(channel), seen ? "pulse not expected" : "pulse missing"));
      end else if (seen && value != want[31:0]) begin
        fail($sformatf("%s is %h, expected %h", channel_name(channel), value, want[31:0]));
      end
    endfunction

    // New-range NAKs have a fixed lag, repeats come NakRepeat cycles after the
    // last request or advance of rx_expect while a number is missing
    function bit check_naks(input bit was_missing, input kz_ll_nak_t repeat_before);
      logic [32:0] now_expected;
      logic [32:0] previous;
      bit matched;
      bit missing;
      int age;
      now_expected = get(cycle, ChNak);
      previous = get(cycle - 1, ChNak);
      matched = 1'b0;
      missing = expect_abs != top_abs || was_missing;
      age = cycle - mark_cycle;
      checks++;

      if (nak_req.valid) begin
        seen_naks.push_back(nak_req);
        nak_feedback.push_back(nak_req);
        seen_total[ChNak]++;
        if (lag[ChNak] != 1 && now_expected[32] && now_expected[10:0] == nak_req &&
            !lag_zero_ruled_out[ChNak]) begin
          matched = 1'b1;
          lag[ChNak] = 0;
        end else if (lag[ChNak] != 0 && previous[32] && previous[10:0] == nak_req) begin
          matched = 1'b1;
          lag[ChNak] = 1;
        end
      end

      if (!matched) begin
        if (lag[ChNak] == 0 && now_expected[32]) begin
          fail($sformatf("nak_req_o missing: first %0d count %0d", now_expected[9:4],
                         now_expected[3:0] + 1));
        end else if (lag[ChNak] != 0 && previous[32]) begin
          fail($sformatf("nak_req_o missing: first %0d count %0d", previous[9:4], previous[3:0] + 1));
        end else if (lag[ChNak] < 0 && now_expected[32] && !nak_req.valid) begin
          lag_zero_ruled_out[ChNak] = 1'b1;
        end
      end

      if (nak_req.valid && !matched) begin
        if ((active || active_prev) && missing && age >= nak_repeat - 1 &&
            age <= nak_repeat + NakSlack && (nak_req == repeat_before || nak_req == repeat_value())) begin
          repeats_seen++;
          repeat_offsets[mark_kind][age-nak_repeat+1]++;
          if ((mark_kind == MarkNewNak || mark_kind == MarkRepeat) && age != nak_repeat) begin
            fail($sformatf("NAK repeat %0d cycles after the previous %s NAK request, expected %0d",
                           age, (mark_kind == MarkRepeat) ? "repeated" : "new", nak_repeat));
          end
          return 1'b1;
        end else begin
          fail($sformatf("nak_req_o first %0d count %0d not expected (%0d cycles after the last mark, expect %0d top %0d, repeat would be first %0d count %0d)",
                         nak_req.first, nak_req.count_minus_one + 1, age, seq_t'(expect_abs),
                         seq_t'(top_abs), repeat_before.first, repeat_before.count_minus_one + 1));
        end
      end else if (!nak_req.valid && active && active_prev && was_missing &&
                   expect_abs != top_abs && age > nak_repeat + NakSlack) begin
        fail($sformatf("no NAK repeat %0d cycles after the last mark, expect %0d top %0d", age,
                       seq_t'(expect_abs), seq_t'(top_abs)));
        mark_cycle = cycle;
      end
      return 1'b0;
    endfunction

    // One cycle of outputs, in the order the model needs them
    function void observe();
      int due_then[NumLanes];
      bit was_missing;
      bit repeated;
      kz_ll_nak_t repeat_before;

      for (int lane = 0; lane < NumLanes; lane++) begin
        due_then[lane] = credit_due[lane];
      end
      if (!rst_n) begin
        check_quiet_in_reset();
        model_reset();
        up_prev = 1'b0;
        active_prev = 1'b0;
        mark_cycle = cycle;
        mark_kind = MarkQuiet;
        for (int lane = 0; lane < NumLanes; lane++) begin
          credit_due_prev[lane] = credit_due[lane];
        end
        return;
      end

      check_credits();
      check_expect();
      check_router();
      was_missing = expect_abs != top_abs;
      repeat_before = repeat_value();
      model_input();
      if (flit_received) begin
        put(ChReceived, '0);
      end
      check_channel(ChSlot, slot, '0);
      check_channel(ChGood, flit_good, '0);
      check_channel(ChCrc, crc_error, '0);
      check_channel(ChDup, duplicate, '0);
      check_channel(ChPeer, peer.valid, 32'(peer));
      check_channel(ChReceived, router_flit.valid, '0);
      repeated = check_naks(was_missing, repeat_before);

      // Restart points of the NAK repeat
      if (nak_req.valid) begin
        mark_cycle = cycle;
        mark_kind  = repeated ? MarkRepeat : MarkNewNak;
      end else if (expect_moved) begin
        mark_cycle = cycle;
        mark_kind  = MarkAdvance;
      end else if (!active || expect_abs == top_abs) begin
        mark_cycle = cycle;
        mark_kind  = MarkQuiet;
      end

      up_prev = link_up;
      active_prev = active;
      for (int lane = 0; lane < NumLanes; lane++) begin
        credit_due_prev[lane] = due_then[lane];
      end
      for (int channel = 0; channel < NumChannels; channel++) begin
        expected.delete(channel_key(cycle - 3, channel));
      end
    endfunction

    task step(input kz_ll_flit_t next_flit, input logic next_valid);
      @(negedge clk);
      flit = next_flit;
      flit_valid = next_valid;
      active = drive_active;
      link_up = drive_up;
      link_reset = drive_reset;
      #(ClkPeriod * 2 / 5);
      observe();
      drive_reset = 1'b0;
      cycle++;
    endtask

    // Stimulus
    function kz_ll_flit_t junk();
      kz_ll_flit_t value;
      for (int word = 0; word < LinkFlitWidth / 32; word++) begin
        value[word*32+:32] = rng.next();
      end
      return value;
    endfunction

    function payload_t random_payload();
      kz_flit_t value;
      value.valid = 1'b0;
      value.lane = lane_e'(rng.range(0, NumLanes - 1));
      value.head = rng.chance(30);
      value.tail = rng.chance(30);
      value.poison = rng.chance(5);
      for (int word = 0; word < DataWidth / 32; word++) begin
        value.data[word*32+:32] = rng.next();
      end
      return value[PayloadBits-1:0];
    endfunction

    function payload_t payload_of(input int number);
      if (!sent_payload.exists(number)) begin
        sent_payload[number] = random_payload();
      end
      return sent_payload[number];
    endfunction

    function kz_ll_flit_t seal(input kz_ll_flit_t value);
      kz_ll_flit_t result;
      result = value;
      result.crc = crc24(result[CheckedBits-1:0]);
      return result;
    endfunction

    // The partner's header: any ack and NAK for our transmitter, its credit counts
    function kz_ll_flit_t build(input flit_kind_e kind, input int number);
      kz_ll_flit_t value;
      value = '0;
      value.kind = kind;
      value.seq = seq_t'(number);
      value.ack = seq_t'(rng.next());
      if (rng.chance(25)) begin
        value.nak.valid = 1'b1;
        value.nak.first = seq_t'(rng.next());
        value.nak.count_minus_one = 4'(rng.next());
      end
      value.credits = partner_credits;
      if (kind == FlitData) begin
        value.payload = payload_of(number);
      end
      return seal(value);
    endfunction

    // One to three flipped bits, always caught by the CRC
    function kz_ll_flit_t corrupt(input kz_ll_flit_t value);
      kz_ll_flit_t result;
      result = value;
      do begin
        int flips;
        flips = rng.range(1, 3);
        for (int i = 0; i < flips; i++) begin
          result[rng.range(0, LinkFlitWidth - 1)] ^= 1'b1;
        end
      end while (result.crc == crc24(result[CheckedBits-1:0]));
      return result;
    endfunction

    function kz_ll_flit_t reserved_kind(input kz_ll_flit_t value);
      kz_ll_flit_t result;
      result = value;
      result.kind = rng.chance(50) ? FlitReserved0 : FlitReserved3;
      return seal(result);
    endfunction

    // Credits the partner's router has returned, within the depths this end has seen
    function void bump_credits(input int percent);
      for (int lane = 0; lane < NumLanes; lane++) begin
        int outstanding;
        outstanding = (credit_count(partner_credits, lane) - credit_last[lane] +
                       credit_modulus(lane)) % credit_modulus(lane);
        if (rng.chance(percent) && outstanding < credit_depth(lane)) begin
          partner_credits = credit_add(partner_credits, lane, 1);
        end
      end
    endfunction

    // Counts this many ahead of what this end has seen
    function void credits_ahead(input int adaptive, input int escape, input int control);
      partner_credits = '0;
      partner_credits = credit_add(partner_credits, 0, credit_last[0] + adaptive);
      partner_credits = credit_add(partner_credits, 1, credit_last[1] + escape);
      partner_credits = credit_add(partner_credits, 2, credit_last[2] + control);
    endfunction

    task send(input kz_ll_flit_t value);
      step(value, 1'b1);
      repeat (slot_gap) step(junk(), 1'b0);
    endtask

    task send_data(input int number);
      bump_credits(40);
      send(build(FlitData, number));
    endtask

    task lose_data(input int number);
      bump_credits(40);
      send(corrupt(build(FlitData, number)));
    endtask

    task send_idle(input int number);
      bump_credits(40);
      send(build(FlitIdle, number));
    endtask

    task send_range(input int first, input int stop);
      for (int number = first; number < stop; number++) begin
        send_data(number);
      end
    endtask

    task wait_cycles(input int count);
      repeat (count) step(junk(), 1'b0);
    endtask

    // Until everything due is at the router and every credit is paid
    task settle();
      int waited;
      waited = 0;
      while ((deliver_abs != expect_abs || credits_owed() != 0) && waited < 400) begin
        step(junk(), 1'b0);
        waited++;
      end
      wait_cycles(4);
      check(deliver_abs == expect_abs, $sformatf("%0d flits still not at the router",
                                                 expect_abs - deliver_abs));
      check(credits_owed() == 0, $sformatf("%0d credit pulses still owed", credits_owed()));
    endtask

    task link_start(input int gap);
      drive_up = 1'b1;
      drive_active = 1'b1;
      slot_gap = gap;
    endtask

    // Entry to Down: link_up and active fall with the link reset pulse
    task link_drop(input int cycles);
      drive_up = 1'b0;
      drive_active = 1'b0;
      drive_reset = 1'b1;
      sent_payload.delete();
      partner_credits = '0;
      next_number = 0;
      wait_cycles(cycles);
    endtask

    task expect_naks_since(input int first_index, input kz_ll_nak_t want[$],
                                     input string label);
      int count;
      count = seen_naks.size() - first_index;
      checks++;
      if (count != want.size()) begin
        fail($sformatf("%s: %0d NAK requests, expected %0d", label, count, want.size()));
      end
      for (int i = 0; i < min_int(count, want.size()); i++) begin
        if (seen_naks[first_index+i] != want[i]) begin
          fail($sformatf("%s: NAK %0d is first %0d count %0d, expected first %0d count %0d", label,
                         i, seen_naks[first_index+i].first,
                         seen_naks[first_index+i].count_minus_one + 1, want[i].first,
                         want[i].count_minus_one + 1));
        end
      end
    endtask

    function void set_nak_repeat(input int value);
      nak_repeat = value;
      settings.nak_repeat = NakRepeatWidth'(value);
    endfunction

    task begin_test(input string name);
      test_name = name;
      $display("cycle %0d: %s", cycle, name);
    endtask

    // Tests

    task test_reset_and_idle_link();
      begin_test("reset_and_idle_link");
      rst_n = 1'b0;
      drive_up = 1'b0;
      drive_active = 1'b0;
      for (int i = 0; i < 4; i++) begin
        step(build(FlitData, i), 1'b1);
      end
      rst_n = 1'b1;

      // Link down, and flits offered outside Active are ignored
      for (int i = 0; i < 8; i++) begin
        step(build(FlitData, i), 1'b1);
      end
      drive_up = 1'b1;
      for (int i = 0; i < 8; i++) begin
        step(build(FlitData, i), 1'b1);
      end
      check(seen_total[ChSlot] == 0 && delivered_total == 0,
            "flits taken outside Active");
      check(rx_expect == '0, $sformatf("rx_expect %0d without a flit", rx_expect));
    endtask

    // The first flit stands alone, so that each output's lag is found unambiguously
    task test_in_order(input int gap, input int count);
      int first;
      begin_test($sformatf("in_order_gap%0d", gap));
      link_start(gap);
      first = next_number;
      send_data(first);
      wait_cycles(6);
      send_range(first + 1, first + count);
      next_number = first + count;
      settle();
    endtask

    task test_single_loss();
      int n;
      int naks;
      int duplicates;
      kz_ll_nak_t want[$];
      begin_test("single_loss");
      link_start(0);
      n = next_number;
      naks = seen_naks.size();
      duplicates = seen_total[ChDup];
      lose_data(n);
      send_range(n + 1, n + 6);
      wait_cycles(3);
      check(deliver_abs == n, "flits after a loss reached the router before it");
      send_data(n);
      settle();
      want = '{make_nak(n, 1)};
      expect_naks_since(naks, want, "single loss");

      // Duplicates of a delivered flit and of a held one
      send_data(n + 2);
      lose_data(n + 6);
      send_range(n + 7, n + 9);
      send_data(n + 7);
      send_data(n + 6);
      send_data(n + 8);
      next_number = n + 9;
      settle();
      check(seen_total[ChDup] - duplicates == 3,
            $sformatf("%0d duplicate pulses, expected 3", seen_total[ChDup] - duplicates));
    endtask

    task test_multiple_losses(input int gap);
      int n;
      int naks;
      kz_ll_nak_t want[$];
      begin_test($sformatf("multiple_losses_gap%0d", gap));
      link_start(gap);
      n = next_number;
      naks = seen_naks.size();
      lose_data(n);
      send_data(n + 1);
      lose_data(n + 2);
      lose_data(n + 3);
      send_range(n + 4, n + 6);

      // Replays out of order
      send_data(n + 3);
      send_data(n);
      wait_cycles(6);
      check(deliver_abs == n + 2, $sformatf("%0d flits at the router, expected 2", deliver_abs - n));
      send_data(n + 2);
      settle();
      want = '{make_nak(n, 1), make_nak(n + 2, 2)};
      expect_naks_since(naks, want, "multiple losses");
      next_number = n + 6;
    endtask

    task test_lost_last(input int gap);
      int n;
      int naks;
      kz_ll_nak_t want[$];
      begin_test($sformatf("lost_last_gap%0d", gap));
      link_start(gap);
      n = next_number;
      naks = seen_naks.size();
      send_data(n);
      lose_data(n + 1);
      repeat (5) send_idle(n + 2);
      send_data(n + 1);
      repeat (3) send_idle(n + 2);

      lose_data(n + 2);
      lose_data(n + 3);
      repeat (4) send_idle(n + 4);
      send_data(n + 3);
      send_data(n + 2);
      send_idle(n + 4);
      settle();
      want = '{make_nak(n + 1, 1), make_nak(n + 2, 2)};
      expect_naks_since(naks, want, "lost last flits");
      next_number = n + 4;
    endtask

    // More than 16 missing: the request is capped and the repeat asks for the rest
    task test_long_range();
      int n;
      int naks;
      kz_ll_nak_t want[$];
      begin_test("long_range");
      set_nak_repeat(40);
      link_start(0);
      n = next_number;
      naks = seen_naks.size();
      for (int i = 0; i < 20; i++) begin
        lose_data(n + i);
      end
      send_data(n + 20);
      wait_cycles(45);
      send_range(n, n + 16);
      wait_cycles(50);
      send_range(n + 16, n + 20);
      settle();
      want = '{make_nak(n, 16), make_nak(n, 16), make_nak(n + 16, 4)};
      expect_naks_since(naks, want, "long range");

      // The same through an idle flit
      n += 21;
      naks = seen_naks.size();
      for (int i = 0; i < 18; i++) begin
        lose_data(n + i);
      end
      send_idle(n + 18);
      send_idle(n + 18);
      wait_cycles(45);
      send_range(n, n + 18);
      settle();
      want = '{make_nak(n, 16), make_nak(n, 16)};
      expect_naks_since(naks, want, "long range after idle");
      next_number = n + 18;
    endtask

    task test_nak_repeat();
      int n;
      int naks;
      kz_ll_nak_t want[$];
      begin_test("nak_repeat");
      set_nak_repeat(16);
      link_start(0);
      n = next_number;
      naks = seen_naks.size();
      lose_data(n);
      send_range(n + 1, n + 3);
      wait_cycles(3 * 16 + 6);
      want = '{make_nak(n, 1), make_nak(n, 1), make_nak(n, 1), make_nak(n, 1)};
      expect_naks_since(naks, want, "repeat of one flit");
      send_data(n);
      settle();

      // The repeat stops at the next held flit and follows the progress
      n += 3;
      naks = seen_naks.size();
      lose_data(n);
      send_data(n + 1);
      lose_data(n + 2);
      send_data(n + 3);
      wait_cycles(20);
      send_data(n);
      wait_cycles(20);
      send_data(n + 2);
      settle();
      want = '{make_nak(n, 1), make_nak(n + 2, 1), make_nak(n, 1), make_nak(n + 2, 1)};
      expect_naks_since(naks, want, "repeat up to a held flit");
      next_number = n + 4;
      set_nak_repeat(64);
    endtask

    // Reserved kinds with a good CRC are CRC errors, and none of their fields is used
    task test_reserved_kind();
      int n;
      int naks;
      int errors_before;
      kz_ll_flit_t value;
      begin_test("reserved_kind");
      link_start(0);
      n = next_number;
      naks = seen_naks.size();
      errors_before = seen_total[ChCrc];
      send_data(n);
      value = build(FlitData, n + 5);
      value.credits = credit_add(partner_credits, 0, 9);
      send(reserved_kind(value));
      value = build(FlitIdle, n + 9);
      value.credits = credit_add(partner_credits, 0, 5);
      send(reserved_kind(value));
      value = build(FlitData, n + 1);
      send(reserved_kind(value));
      settle();
      check(seen_naks.size() == naks, "a reserved kind raised a NAK");
      check(seen_total[ChCrc] - errors_before == 3,
            $sformatf("%0d CRC errors for 3 reserved kinds", seen_total[ChCrc] - errors_before));
      send_data(n + 1);
      settle();
      check(seen_naks.size() == naks, "a NAK after reserved kinds");
      next_number = n + 2;
    endtask

    // Differences of more than one, wrap of each count, counts in bad, duplicate
    // and idle flits
    task test_credits();
      int n;
      int paid_before[NumLanes];
      begin_test("credits");
      link_start(0);
      n = next_number;
      for (int lane = 0; lane < NumLanes; lane++) begin
        paid_before[lane] = credit_paid[lane];
      end

      credits_ahead(7, 9, 1);
      send(build(FlitIdle, n));
      settle();
      check(credit_paid[0] - paid_before[0] == 7 && credit_paid[1] - paid_before[1] == 9 &&
            credit_paid[2] - paid_before[2] == 1,
            $sformatf("paid %0d %0d %0d, expected 7 9 1", credit_paid[0] - paid_before[0],
                      credit_paid[1] - paid_before[1], credit_paid[2] - paid_before[2]));

      // Up to 30 and then over the wrap to 2, a difference of 4
      partner_credits.adaptive = 5'd30;
      partner_credits.escape = partner_credits.escape + 4'd3;
      send(build(FlitIdle, n));
      settle();
      partner_credits.adaptive = 5'd2;
      partner_credits.escape = partner_credits.escape + 4'd10;
      partner_credits.control = ~partner_credits.control;
      send(build(FlitIdle, n));
      settle();

      // Lost in a bad flit, paid from the next good one, here a duplicate
      send_data(n);
      partner_credits = credit_add(partner_credits, 0, 5);
      send(corrupt(build(FlitData, n + 1)));
      partner_credits = credit_add(partner_credits, 1, 2);
      send(corrupt(build(FlitIdle, n + 1)));
      wait_cycles(4);
      send(build(FlitData, n));
      send_data(n + 1);
      settle();
      next_number = n + 2;
    endtask

    // Retrain: no flit taken, held flits still delivered, credits still paid
    task test_retrain();
      int n;
      int naks;
      int slots;
      kz_ll_nak_t want[$];
      begin_test("retrain");
      set_nak_repeat(32);
      link_start(0);
      n = next_number;
      naks = seen_naks.size();
      lose_data(n);
      send_range(n + 1, n + 9);
      drive_active = 1'b0;
      wait_cycles(2);
      slots = seen_total[ChSlot];
      for (int i = 0; i < 100; i++) begin
        step(build(FlitData, n), rng.chance(50));
      end
      check(seen_total[ChSlot] == slots, "flits taken in a retrain");
      check(deliver_abs == n, "flits after a loss delivered in a retrain");

      // Resume from our rx_expect at x2
      link_start(1);
      wait_cycles(40);
      send_range(n, n + 13);
      settle();
      want = '{make_nak(n, 1), make_nak(n, 1)};
      expect_naks_since(naks, want, "retrain");

      // The gap closes just before the retrain
      n += 13;
      link_start(0);
      lose_data(n);
      send_range(n + 1, n + 12);
      credits_ahead(12, 8, 1);
      send(build(FlitData, n));
      drive_active = 1'b0;
      settle();
      wait_cycles(20);
      link_start(3);
      send_range(n + 12, n + 16);
      settle();
      next_number = n + 16;
      set_nak_repeat(64);
    endtask

    // Link reset with held flits and owed credits, then numbers from 0
    task test_link_reset();
      int n;
      begin_test("link_reset");
      link_start(0);
      n = next_number;
      lose_data(n);
      send_range(n + 1, n + 7);
      credits_ahead(10, 6, 1);
      send(build(FlitIdle, n + 7));
      link_drop(1);
      for (int i = 0; i < 20; i++) begin
        step(build(FlitData, i), rng.chance(50));
      end
      check(rx_expect == '0, $sformatf("rx_expect %0d after a link reset", rx_expect));

      link_start(0);
      lose_data(0);
      lose_data(1);
      send_range(2, 20);
      send_range(0, 2);
      send_range(20, 40);
      settle();

      // Drop while a run of held flits drains
      lose_data(40);
      send_range(41, 60);
      send_data(40);
      wait_cycles(3);
      link_drop(10);
      link_start(1);
      send_range(0, 10);
      settle();

      // Reset of the block in mid-traffic
      lose_data(10);
      send_range(11, 16);
      rst_n = 1'b0;
      drive_up = 1'b0;
      drive_active = 1'b0;
      sent_payload.delete();
      partner_credits = '0;
      wait_cycles(3);
      rst_n = 1'b1;
      wait_cycles(3);
      link_start(0);
      send_range(0, 20);
      settle();
      next_number = 20;
    endtask

    task test_wrap();
      int n;
      begin_test("wrap");
      link_start(0);
      n = next_number;
      for (int i = 0; i < 64 * 5; i += 8) begin
        lose_data(n + i);
        send_range(n + i + 1, n + i + 8);
        send_data(n + i);
      end
      next_number = n + 64 * 5;
      settle();
    endtask

    // Partner transmitter over a lossy channel, with retrains and link drops
    task random_traffic(input int unsigned seed, input int cycles, input int repeat_cycles,
                                  input int corrupt_permille);
      int tx_ack;
      int tx_send;
      int tx_next;
      bit marked[int];
      int progress_cycle;
      int ack_arrival[$];
      seq_t ack_value[$];
      int nak_arrival[$];
      kz_ll_nak_t nak_value[$];
      int delivered_seen[$];
      int phase;
      int load;
      int taken;
      int drops;
      int retrains;
      int epoch_start;
      int first_delivered;
      int lost;
      int quiet_cycles;
      bit quiesce;

      begin_test($sformatf("random_%0d", seed));
      rng = new(seed);
      set_nak_repeat(repeat_cycles);
      link_drop(3);
      link_start(rng.chance(60) ? 0 : (rng.chance(50) ? 1 : 3));
      tx_ack = 0;
      tx_send = 0;
      tx_next = 0;
      progress_cycle = cycle;
      phase = 0;
      load = rng.range(40, 90);
      taken = 0;
      drops = 0;
      retrains = 0;
      quiet_cycles = 0;
      quiesce = 1'b0;
      epoch_start = delivered_total;
      first_delivered = delivered_total;
      lost = 0;
      nak_feedback.delete();

      for (int run = 0; run < cycles + 6000; run++) begin
        kz_ll_flit_t value;
        bit slot_now;
        int credit_base;

        if (run == cycles) begin
          quiesce = 1'b1;
        end

        // Link drop or retrain now and then
        // Flits taken and not delivered before a drop are lost
        if (!quiesce && rng.range(0, 5999) == 0) begin
          link_drop(rng.range(5, 30));
          lost += tx_next - (delivered_total - epoch_start);
          epoch_start = delivered_total;
          tx_ack = 0;
          tx_send = 0;
          tx_next = 0;
          marked.delete();
          ack_arrival.delete();
          ack_value.delete();
          nak_arrival.delete();
          nak_value.delete();
          delivered_seen.delete();
          nak_feedback.delete();
          link_start(rng.chance(60) ? 0 : (rng.chance(50) ? 1 : 3));
          progress_cycle = cycle;
          phase = 0;
          drops++;
        end else if (!quiesce && rng.range(0, 2999) == 0) begin
          int resume;
          int length;
          drive_active = 1'b0;
          length = rng.range(10, 80);
          for (int i = 0; i < length; i++) begin
            step(rng.chance(30) ? build(FlitData, tx_ack) : junk(), rng.chance(30));
            delivered_seen.push_back(deliver_abs);
            if (rng.chance(load) && tx_next - tx_ack < MaxOutstanding &&
                tx_next - deliver_abs < MaxOutstanding) begin
              void'(payload_of(tx_next));
              tx_next++;
              taken++;
            end
          end
          resume = tx_ack + distance(tx_ack, rx_expect);
          check(resume <= tx_next, $sformatf("rx_expect %0d outside the partner's window %0d to %0d",
                                             rx_expect, seq_t'(tx_ack), seq_t'(tx_next)));
          tx_ack = min_int(resume, tx_next);
          tx_send = tx_ack;
          marked.delete();
          ack_arrival.delete();
          ack_value.delete();
          nak_arrival.delete();
          nak_value.delete();
          nak_feedback.delete();
          link_start(rng.chance(60) ? 0 : (rng.chance(50) ? 1 : 3));
          progress_cycle = cycle;
          phase = 0;
          retrains++;
        end

        // Router flits within the credits of this end's router
        credit_base = (delivered_seen.size() > CreditDelay) ?
            delivered_seen[delivered_seen.size()-1-CreditDelay] : 0;
        if (!quiesce && rng.chance(load) && tx_next - tx_ack < MaxOutstanding &&
            tx_next - credit_base < MaxOutstanding) begin
          void'(payload_of(tx_next));
          tx_next++;
          taken++;
        end
        bump_credits(quiesce ? 0 : 30);

        // Acknowledgments and NAKs from the reverse direction
        while (ack_arrival.size() != 0 && ack_arrival[0] <= cycle) begin
          int moved;
          void'(ack_arrival.pop_front());
          moved = distance(tx_ack, ack_value.pop_front());
          if (moved <= tx_send - tx_ack && moved > 0) begin
            for (int number = tx_ack; number < tx_ack + moved; number++) begin
              marked.delete(number);
            end
            tx_ack += moved;
            progress_cycle = cycle;
          end
        end
        while (nak_arrival.size() != 0 && nak_arrival[0] <= cycle) begin
          kz_ll_nak_t request;
          void'(nak_arrival.pop_front());
          request = nak_value.pop_front();
          for (int i = 0; i <= int'(request.count_minus_one); i++) begin
            int offset;
            offset = distance(tx_ack, request.first + seq_t'(i));
            if (offset < tx_send - tx_ack) begin
              marked[tx_ack+offset] = 1'b1;
            end
          end
        end

        // Replay timer, and now and then a replay nobody asked for
        if (tx_ack == tx_send) begin
          progress_cycle = cycle;
        end else if (cycle - progress_cycle >= ReplayTimerCycles) begin
          marked[tx_ack] = 1'b1;
          progress_cycle = cycle;
        end
        if (!quiesce && tx_send > tx_ack && rng.chance(1)) begin
          marked[rng.range(tx_ack, tx_send - 1)] = 1'b1;
        end

        // One link flit per slot: a replay, the next in order, or idle
        slot_now = phase == 0;
        phase = (phase == slot_gap) ? 0 : phase + 1;
        if (slot_now) begin
          int pick;
          pick = -1;
          if (marked.size() != 0) begin
            int key;
            void'(marked.first(key));
            pick = key;
            if (rng.chance(20)) begin
              int skip;
              skip = rng.range(0, marked.size() - 1);
              for (int i = 0; i < skip; i++) begin
                void'(marked.next(key));
              end
              pick = key;
            end
            marked.delete(pick);
          end else if (tx_send < tx_next) begin
            pick = tx_send;
            tx_send++;
          end
          value = (pick >= 0) ? build(FlitData, pick) : build(FlitIdle, tx_send);
          if (!quiesce && rng.range(0, 999) < corrupt_permille) begin
            value = corrupt(value);
          end else if (!quiesce && rng.range(0, 999) < 3) begin
            value = reserved_kind(value);
          end
          step(value, 1'b1);
        end else begin
          step(junk(), 1'b0);
        end

        // What this end sends back, some of it lost
        delivered_seen.push_back(deliver_abs);
        if (quiesce || !rng.chance(5)) begin
          ack_arrival.push_back(cycle + AckDelay);
          ack_value.push_back(rx_expect);
        end
        while (nak_feedback.size() != 0) begin
          kz_ll_nak_t request;
          request = nak_feedback.pop_front();
          if (quiesce || !rng.chance(10)) begin
            nak_arrival.push_back(cycle + NakDelay);
            nak_value.push_back(request);
          end
        end
        if (delivered_seen.size() > 64) begin
          void'(delivered_seen.pop_front());
        end

        if (quiesce && tx_ack == tx_next && deliver_abs == tx_next && credits_owed() == 0) begin
          quiet_cycles++;
          if (quiet_cycles > 8) begin
            break;
          end
        end
      end

      check(tx_ack == tx_next && deliver_abs == tx_next,
            $sformatf("random traffic did not drain: partner acked %0d of %0d, router got %0d",
                      tx_ack, tx_next, deliver_abs));
      check(taken == delivered_total - first_delivered + lost,
            $sformatf("%0d flits taken, %0d delivered and %0d lost in drops", taken,
                      delivered_total - first_delivered, lost));
      $display("random_%0d: %0d flits taken, %0d lost in %0d link drops, %0d retrains", seed, taken,
               lost, drops, retrains);
    endtask

    task run();
      rng = new(32'h11_0c0f);
      cycle = 0;
      errors = 0;
      checks = 0;
      test_name = "start";
      rst_n = 1'b0;
      flit = '0;
      flit_valid = 1'b0;
      active = 1'b0;
      link_up = 1'b0;
      link_reset = 1'b0;
      drive_active = 1'b0;
      drive_up = 1'b0;
      drive_reset = 1'b0;
      slot_gap = 0;
      next_number = 0;
      partner_credits = '0;
      settings = '{
        test_time: TestTimeWidth'(KzLlDefaultCfg.TestTime),
        phase_timeout: PhaseTimeoutWidth'(KzLlDefaultCfg.PhaseTimeout),
        flag_count: FlagCountWidth'(KzLlDefaultCfg.FlagCount),
        train_timeout: TrainTimeoutWidth'(KzLlDefaultCfg.TrainTimeout),
        down_time: DownTimeWidth'(KzLlDefaultCfg.DownTime),
        backoff: BackoffWidth'(KzLlDefaultCfg.Backoff),
        replay_timeout: ReplayTimeoutWidth'(KzLlDefaultCfg.ReplayTimeout),
        replay_limit: ReplayLimitWidth'(KzLlDefaultCfg.ReplayLimit),
        nak_repeat: NakRepeatWidth'(KzLlDefaultCfg.NakRepeat),
        error_window: ErrorWindowWidth'(KzLlDefaultCfg.ErrorWindow),
        error_limit: ErrorLimitWidth'(KzLlDefaultCfg.ErrorLimit),
        retrain_window: RetrainWindowWidth'(KzLlDefaultCfg.RetrainWindow),
        retrain_limit: RetrainLimitWidth'(KzLlDefaultCfg.RetrainLimit)
      };
      set_nak_repeat(int'(KzLlDefaultCfg.NakRepeat));
      for (int channel = 0; channel < NumChannels; channel++) begin
        lag[channel] = -1;
        lag_zero_ruled_out[channel] = 1'b0;
        seen_total[channel] = 0;
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        credit_paid[lane] = 0;
        credit_due_prev[lane] = 0;
      end
      for (int kind = 0; kind < NumMarks; kind++) begin
        for (int offset = 0; offset < NakSlack + 2; offset++) begin
          repeat_offsets[kind][offset] = 0;
        end
      end
      model_reset();
      up_prev = 1'b0;
      active_prev = 1'b0;
      mark_cycle = 0;
      mark_kind = MarkQuiet;
      last_delivery = 0;
      repeats_seen = 0;
      delivered_total = 0;
      passed_total = 0;
      held_total = 0;
      max_held_latency = 0;
      max_pass_latency = 0;

      test_reset_and_idle_link();
      test_in_order(0, 200);
      test_in_order(1, 70);
      test_in_order(3, 70);
      test_single_loss();
      test_multiple_losses(0);
      test_multiple_losses(1);
      test_multiple_losses(3);
      test_lost_last(0);
      test_lost_last(3);
      test_long_range();
      test_nak_repeat();
      test_reserved_kind();
      test_credits();
      test_retrain();
      test_link_reset();
      test_wrap();
      random_traffic(1, 30000, 16, 20);
      random_traffic(2, 30000, 64, 50);
      random_traffic(3, 30000, 40, 5);

      $display("lags: slot %0d good %0d crc %0d duplicate %0d peer %0d nak %0d flit_received %0d",
               lag[ChSlot], lag[ChGood], lag[ChCrc], lag[ChDup], lag[ChPeer], lag[ChNak],
               lag[ChReceived]);
      $display("router: %0d flits, %0d in order (latency up to %0d), %0d held (up to %0d after the gap closed or the flit before)",
               delivered_total, passed_total, max_pass_latency, held_total, max_held_latency);
      $display("pulses: %0d slots, %0d CRC errors, %0d duplicates, %0d NAKs of which %0d repeats",
               seen_total[ChSlot], seen_total[ChCrc], seen_total[ChDup], seen_total[ChNak],
               repeats_seen);
      for (int kind = 0; kind < NumMarks; kind++) begin
        $display("NAK repeats after %s: %0d early by 1, %0d on time, %0d late by 1, %0d late by 2",
                 kind == MarkRepeat ? "a repeat" : (kind == MarkNewNak ? "a new NAK" :
                 (kind == MarkAdvance ? "an advance" : "entry to Active")),
                 repeat_offsets[kind][0], repeat_offsets[kind][1], repeat_offsets[kind][2],
                 repeat_offsets[kind][3]);
      end
      $display("%0d checks, %0d errors", checks, errors);
      if (errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED");
      end
      $finish;
    endtask
  endclass

  bench testbench;

  initial begin
    testbench = new();
    testbench.run();
  end

endmodule
