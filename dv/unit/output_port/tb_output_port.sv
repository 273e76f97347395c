// Crossbar and output port testbench, with a far-end model of the credits
module tb_output_port;
  import kz_pkg::*;

  // Egress depths unlike the link depths, so port 0 shows its own
  localparam kz_cfg_t Cfg = '{
    AdaptiveDepth: 16,
    EscapeDepth: 10,
    ControlDepth: 1,
    EgressAdaptiveDepth: 12,
    EgressEscapeDepth: 6,
    LinkHoldCycles: 32,
    LinkSettleCycles: 16,
    MailboxDepth: 2,
    EventDepth: 16,
    BankEventBits: BankEventWidth,
    DetourTable: 1'b1,
    ControlRelay: 1'b1
  };
  localparam int unsigned Cycles = 30000;
  localparam int None = -1;
  localparam int NumQueues = 2;

  typedef struct {
    bit counted;
    bit bank;
  } marker_t;

  logic clk;
  logic rst_n;
  kz_flit_t [NumPorts-1:0] xbar_in;
  kz_xbar_sel_t [NumPorts-1:0] sel;
  kz_flit_t [NumPorts-1:0] xbar_out;
  kz_flit_t [NumPorts-1:0] out_flit;
  kz_credit_t [NumPorts-1:0] credit;
  logic [NumPorts-1:0] rx_live;
  logic [NumPorts-1:0] tx_live;
  logic [NumPorts-1:0][NumLanes-1:0] credit_take;
  kz_credit_state_t [NumPorts-1:0] credit_state;
  kz_resident_delta_t [NumPorts-1:0] held_count;
  kz_out_events_t [NumPorts-1:0] out_events;

  kz_crossbar #(
    .Cfg   (Cfg),
    .flit_t(kz_flit_t)
  ) u_xbar (
    .flit_i(xbar_in),
    .sel_i (sel),
    .flit_o(xbar_out)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_out
    kz_output_port #(
      .Cfg      (Cfg),
      .flit_t   (kz_flit_t),
      .credit_t (kz_credit_t),
      .PortIndex(p)
    ) u_out (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flit_i        (xbar_out[p]),
      .sel_i         (sel[p]),
      .flit_o        (out_flit[p]),
      .credit_i      (credit[p]),
      .rx_live_i     (rx_live[p]),
      .tx_live_i     (tx_live[p]),
      .credit_take_i (credit_take[p]),
      .credit_state_o(credit_state[p]),
      .count_o       (held_count[p]),
      .events_o      (out_events[p])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  kz_tb_common_pkg::kz_tb_random rng;
  int errors;
  int cycle;
  bit trace;

  // Near end: credits, the flit in the register and the held heads
  int count[NumPorts][NumLanes];
  kz_flit_t expected_flit[NumPorts];
  bit expected_discard[NumPorts];
  int taken_lane[NumPorts];
  marker_t markers[NumPorts][NumQueues][$];
  int advertised[NumPorts][NumQueues];
  bit returned[NumPorts][NumQueues];
  int held[NumPorts][NumBanks];

  // Far end: credits it still owes, each with the cycle it may come back
  int owed[NumPorts][NumLanes][$];

  // Links: the send side follows the receive side after a settle time
  int settle[NumPorts];
  bit link_rx[NumPorts];
  bit link_tx[NumPorts];
  int drop_permille;
  int drain_percent;

  // Totals
  int heads_rewritten;
  int credits_seen;
  int zeroed;
  int drained_flits;
  int drained_packets;
  int held_total[NumBanks];
  int released_total[NumBanks];
  int drop_releases;

  // Seen in the last cycle, for directed checks
  int seen_dec[NumPorts][NumBanks];
  kz_out_events_t seen_events[NumPorts];
  bit seen_valid[NumPorts];

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic int lane_depth(int port, int lane);
    if (port == PortLocal) begin
      case (lane)
        0:       return Cfg.EgressAdaptiveDepth;
        1:       return Cfg.EgressEscapeDepth;
        default: return Cfg.MailboxDepth;
      endcase
    end
    case (lane)
      0:       return Cfg.AdaptiveDepth;
      1:       return Cfg.EscapeDepth;
      default: return Cfg.ControlDepth;
    endcase
  endfunction

  // Escape is queue 0, control queue 1, adaptive has none
  function automatic int queue_of(int lane);
    case (lane)
      LaneEscape:  return 0;
      LaneControl: return 1;
      default:     return None;
    endcase
  endfunction

  function automatic int lane_of(int queue);
    return (queue == 0) ? LaneEscape : LaneControl;
  endfunction

  function automatic logic [DataWidth-1:0] random_data();
    logic [DataWidth-1:0] data;
    for (int word = 0; word < DataWidth / 32; word++) begin
      data[word*32+:32] = rng.next();
    end
    if (rng.chance(10)) begin
      data[31:24] = 8'hFF;
    end
    return data;
  endfunction

  // Reference header rewrite
  function automatic kz_flit_t model_switch(int out, kz_flit_t flit, kz_xbar_sel_t setting);
    kz_flit_t result;
    logic [DataWidth-1:0] data;
    logic [HopWidth-1:0] hops;
    result = flit;
    result.lane = setting.lane;
    data = flit.data;
    if (flit.head) begin
      if (out != PortLocal) begin
        hops = data[31:24];
        data[31:24] = (hops == 8'hFF) ? hops : hops + 8'd1;
        data[32] = data[32] | setting.set_phase;
        if (setting.stamp) begin
          data[36:33] = setting.epoch;
        end
      end
      if (setting.eject) begin
        data[41:40] = setting.eject_cause;
      end
    end
    result.data = data;
    return result;
  endfunction

  // The far end gives back its whole lane first whenever the link comes up
  function automatic void link_up(int out);
    for (int lane = 0; lane < NumLanes; lane++) begin
      owed[out][lane].delete();
      for (int i = 0; i < lane_depth(out, lane); i++) begin
        owed[out][lane].push_back(cycle + rng.range(1, 30));
      end
    end
  endfunction

  function automatic void clear_port(int out);
    for (int lane = 0; lane < NumLanes; lane++) begin
      owed[out][lane].delete();
      count[out][lane] = 0;
    end
    for (int queue = 0; queue < NumQueues; queue++) begin
      markers[out][queue].delete();
      advertised[out][queue] = lane_depth(out, lane_of(queue));
      returned[out][queue] = 1'b0;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      held[out][bank] = 0;
    end
    taken_lane[out] = None;
    expected_flit[out] = '0;
    expected_discard[out] = 1'b0;
  endfunction

  // One cycle: drive, check the outputs against the model, move the model on
  task automatic step(input kz_xbar_sel_t setting[NumPorts], input kz_flit_t flits[NumPorts],
                      input bit pulse[NumPorts][NumLanes],
                      input logic [NumPorts-1:0][NumLanes-1:0] takes);
    kz_flit_t next_expected[NumPorts];
    bit next_discard[NumPorts];
    int expected_inc[NumPorts][NumBanks];
    int expected_dec[NumPorts][NumBanks];

    @(negedge clk);
    for (int out = 0; out < NumPorts; out++) begin
      rx_live[out] = link_rx[out];
      tx_live[out] = link_tx[out];
      sel[out] = setting[out];
      for (int lane = 0; lane < NumLanes; lane++) begin
        credit[out].credit[lane] = pulse[out][lane];
      end
    end
    xbar_in = '0;
    for (int out = 0; out < NumPorts; out++) begin
      if (setting[out].valid) begin
        xbar_in[setting[out].in_port] = flits[out];
      end
    end
    credit_take = takes;

    #4;

    for (int out = 0; out < NumPorts; out++) begin
      kz_flit_t shown;
      bit discarded;
      shown = expected_flit[out];
      shown.valid = expected_flit[out].valid && tx_live[out];
      discarded = expected_discard[out] || (expected_flit[out].valid && !tx_live[out]);

      // Output register and events
      seen_events[out] = out_events[out];
      seen_valid[out] = out_flit[out].valid;
      for (int bank = 0; bank < NumBanks; bank++) begin
        seen_dec[out][bank] = int'(held_count[out].dec[bank]);
      end
      if (out_flit[out] !== shown) begin
        fail($sformatf("output %0d flit %h, expected %h", out, out_flit[out], shown));
      end
      if (out_events[out].drain_flit != discarded ||
          out_events[out].drain_packet != (discarded && expected_flit[out].tail)) begin
        fail($sformatf("output %0d events %b, expected discard %0b tail %0b", out,
                       out_events[out], discarded, expected_flit[out].tail));
      end
      drained_flits += int'(discarded);
      drained_packets += int'(discarded && expected_flit[out].tail);

      next_expected[out] = '0;
      next_discard[out] = 1'b0;
      if (setting[out].valid) begin
        next_expected[out] = model_switch(out, flits[out], setting[out]);
        next_expected[out].valid = !setting[out].drain && tx_live[out];
        next_discard[out] = setting[out].drain || !tx_live[out];
        heads_rewritten += int'(flits[out].head && out != PortLocal);
      end

      // Credit counters
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (int'(credit_state[out].count[lane]) != count[out][lane]) begin
          fail($sformatf("output %0d lane %0d counts %0d credits, expected %0d", out, lane,
                         credit_state[out].count[lane], count[out][lane]));
        end
      end

      // Held heads: counted in the switch cycle, returned a cycle after the
      // credit, all released while rx_live is low
      for (int bank = 0; bank < NumBanks; bank++) begin
        expected_inc[out][bank] = 0;
        expected_dec[out][bank] = 0;
      end
      if (out != PortLocal) begin
        if (!rx_live[out]) begin
          for (int bank = 0; bank < NumBanks; bank++) begin
            expected_dec[out][bank] = held[out][bank];
            drop_releases += held[out][bank];
          end
        end else begin
          for (int queue = 0; queue < NumQueues; queue++) begin
            if (returned[out][queue] && advertised[out][queue] == 0) begin
              marker_t oldest;
              if (markers[out][queue].size() == 0) begin
                fail($sformatf("output %0d lane %0d credit for no flit", out, lane_of(queue)));
              end else begin
                oldest = markers[out][queue].pop_front();
                if (oldest.counted) begin
                  expected_dec[out][oldest.bank]++;
                end
              end
            end else if (returned[out][queue]) begin
              advertised[out][queue]--;
            end
          end
          if (setting[out].valid && !setting[out].drain && tx_live[out]) begin
            int queue;
            queue = queue_of(setting[out].lane);
            if (queue != None) begin
              marker_t marker;
              marker.counted = flits[out].head && setting[out].bound;
              marker.bank = setting[out].bank;
              markers[out][queue].push_back(marker);
              if (marker.counted) begin
                expected_inc[out][marker.bank]++;
              end
            end
          end
        end
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (int'(held_count[out].inc[bank]) != expected_inc[out][bank] ||
            int'(held_count[out].dec[bank]) != expected_dec[out][bank]) begin
          fail($sformatf("output %0d bank %0d count +%0d -%0d, expected +%0d -%0d", out, bank,
                         held_count[out].inc[bank], held_count[out].dec[bank],
                         expected_inc[out][bank], expected_dec[out][bank]));
        end
        held[out][bank] += expected_inc[out][bank] - expected_dec[out][bank];
        held_total[bank] += expected_inc[out][bank];
        released_total[bank] += expected_dec[out][bank];
        if (held[out][bank] < 0) begin
          fail($sformatf("output %0d bank %0d holds %0d heads", out, bank, held[out][bank]));
        end
      end
      if (!rx_live[out]) begin
        for (int queue = 0; queue < NumQueues; queue++) begin
          markers[out][queue].delete();
          advertised[out][queue] = lane_depth(out, lane_of(queue));
        end
      end
      for (int queue = 0; queue < NumQueues; queue++) begin
        returned[out][queue] = pulse[out][lane_of(queue)] && rx_live[out];
      end

      // Credits and the far end. A sent flit comes back some cycles later.
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!rx_live[out]) begin
          zeroed += int'(count[out][lane] != 0);
          count[out][lane] = 0;
        end else begin
          count[out][lane] += int'(pulse[out][lane]) - int'(takes[out][lane]);
          credits_seen += int'(pulse[out][lane]);
        end
      end
      if (shown.valid) begin
        owed[out][shown.lane].push_back(cycle + rng.range(2, 20));
      end
      expected_flit[out] = next_expected[out];
      expected_discard[out] = next_discard[out];
    end
    if (trace) begin
      $display("trace %0d rx %b tx %b take %h count %h", cycle, rx_live, tx_live, credit_take,
               held_count);
    end
    cycle++;
  endtask

  // Random flits on distinct inputs, credits as the far end returns them, and
  // the allocator's rule that a take is followed by its setting
  task automatic run_cycle();
    kz_xbar_sel_t setting[NumPorts];
    kz_flit_t flits[NumPorts];
    bit pulse[NumPorts][NumLanes];
    logic [NumPorts-1:0][NumLanes-1:0] takes;
    bit used[NumPorts];

    for (int port = 0; port < NumPorts; port++) begin
      used[port] = 1'b0;
    end
    for (int out = 0; out < NumPorts; out++) begin
      setting[out] = '0;
      flits[out] = '0;
      if (taken_lane[out] != None || rng.chance(drain_percent)) begin
        int first;
        first = rng.range(0, NumPorts - 1);
        for (int step = 0; step < NumPorts; step++) begin
          int port;
          port = (first + step) % NumPorts;
          if (!used[port]) begin
            used[port] = 1'b1;
            setting[out].valid = 1'b1;
            setting[out].in_port = port_index_t'(port);
            break;
          end
        end
        setting[out].drain = taken_lane[out] == None;
        setting[out].lane = lane_e'((taken_lane[out] == None) ? rng.range(0, NumLanes - 1) :
                                    taken_lane[out]);
        setting[out].set_phase = rng.chance(30);
        setting[out].stamp = rng.chance(50);
        setting[out].epoch = epoch_t'(rng.range(0, 15));
        setting[out].eject = rng.chance(20);
        setting[out].eject_cause = eject_cause_e'(rng.range(1, 2));
        setting[out].bound = rng.chance(60);
        setting[out].bank = rng.chance(50);
        flits[out].valid = 1'b1;
        flits[out].lane = lane_e'(rng.range(0, NumLanes - 1));
        flits[out].head = rng.chance(40);
        flits[out].tail = rng.chance(40);
        flits[out].poison = rng.chance(5);
        flits[out].data = random_data();
      end
    end

    for (int out = 0; out < NumPorts; out++) begin
      taken_lane[out] = None;
      for (int lane = 0; lane < NumLanes; lane++) begin
        pulse[out][lane] = 1'b0;
        takes[out][lane] = 1'b0;
        if (!link_rx[out]) begin
          pulse[out][lane] = rng.chance(30);
        end else if (owed[out][lane].size() != 0 && owed[out][lane][0] <= cycle &&
                     rng.chance(70)) begin
          void'(owed[out][lane].pop_front());
          pulse[out][lane] = 1'b1;
        end
      end
      if (link_tx[out] && rng.chance(60)) begin
        int lane;
        lane = rng.range(0, NumLanes - 1);
        if (count[out][lane] > 0) begin
          takes[out][lane] = 1'b1;
          taken_lane[out] = lane;
        end
      end
    end

    step(setting, flits, pulse, takes);

    for (int out = 0; out < NumPorts; out++) begin
      if (link_rx[out] && int'(rng.next() % 1000) < drop_permille) begin
        link_rx[out] = 1'b0;
        link_tx[out] = 1'b0;
        settle[out]  = None;
        for (int lane = 0; lane < NumLanes; lane++) begin
          owed[out][lane].delete();
        end
      end else if (!link_rx[out] && rng.chance(5)) begin
        link_rx[out] = 1'b1;
        settle[out]  = rng.range(1, 16);
        link_up(out);
      end else if (settle[out] > 0) begin
        settle[out]--;
        link_tx[out] = settle[out] == 0;
      end
    end
  endtask

  task automatic idle_cycle();
    kz_xbar_sel_t setting[NumPorts];
    kz_flit_t flits[NumPorts];
    bit pulse[NumPorts][NumLanes];
    for (int out = 0; out < NumPorts; out++) begin
      setting[out] = '0;
      flits[out] = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        pulse[out][lane] = 1'b0;
      end
    end
    step(setting, flits, pulse, '0);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    sel = '0;
    xbar_in = '0;
    credit = '0;
    credit_take = '0;
    rx_live = '0;
    tx_live = '0;
    for (int out = 0; out < NumPorts; out++) begin
      clear_port(out);
      settle[out] = None;
      link_rx[out] = 1'b0;
      link_tx[out] = 1'b0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Link up on every port and every advertised credit in
  task automatic bring_up();
    kz_xbar_sel_t setting[NumPorts];
    kz_flit_t flits[NumPorts];
    bit pulse[NumPorts][NumLanes];
    for (int out = 0; out < NumPorts; out++) begin
      link_rx[out] = 1'b1;
      link_tx[out] = 1'b1;
      setting[out] = '0;
      flits[out] = '0;
    end
    for (int i = 0; i < 17; i++) begin
      for (int out = 0; out < NumPorts; out++) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          pulse[out][lane] = i < lane_depth(out, lane);
        end
      end
      step(setting, flits, pulse, '0);
    end
    idle_cycle();
  endtask

  // One setting on output 1 from input 2, with its credit taken the cycle before
  function automatic kz_xbar_sel_t setting_of(lane_e lane, bit drain, bit bound, bit bank);
    kz_xbar_sel_t setting;
    setting = '0;
    setting.valid = 1'b1;
    setting.in_port = port_index_t'(2);
    setting.lane = lane;
    setting.drain = drain;
    setting.bound = bound;
    setting.bank = bank;
    return setting;
  endfunction

  function automatic kz_flit_t flit_of(bit head, bit tail);
    kz_flit_t flit;
    flit = '0;
    flit.valid = 1'b1;
    flit.head = head;
    flit.tail = tail;
    flit.data = random_data();
    return flit;
  endfunction

  // Send on output 1: take in one cycle, switch in the next
  task automatic send_one(lane_e lane, bit head, bit tail, bit bound, bit bank);
    kz_xbar_sel_t setting[NumPorts];
    kz_flit_t flits[NumPorts];
    bit pulse[NumPorts][NumLanes];
    logic [NumPorts-1:0][NumLanes-1:0] takes;
    for (int out = 0; out < NumPorts; out++) begin
      setting[out] = '0;
      flits[out] = '0;
      for (int l = 0; l < NumLanes; l++) begin
        pulse[out][l] = 1'b0;
      end
    end
    takes = '0;
    takes[1][lane] = 1'b1;
    step(setting, flits, pulse, takes);
    setting[1] = setting_of(lane, 1'b0, bound, bank);
    flits[1] = flit_of(head, tail);
    step(setting, flits, pulse, '0);
  endtask

  task automatic pulse_one(int out, int lane);
    kz_xbar_sel_t setting[NumPorts];
    kz_flit_t flits[NumPorts];
    bit pulse[NumPorts][NumLanes];
    for (int o = 0; o < NumPorts; o++) begin
      setting[o] = '0;
      flits[o] = '0;
      for (int l = 0; l < NumLanes; l++) begin
        pulse[o][l] = o == out && l == lane;
      end
    end
    step(setting, flits, pulse, '0);
  endtask

  task automatic drop(int out);
    link_rx[out] = 1'b0;
    link_tx[out] = 1'b0;
  endtask

  function automatic int held_sum(int bank);
    int total;
    total = 0;
    for (int out = 0; out < NumPorts; out++) begin
      total += held[out][bank];
    end
    return total;
  endfunction

  // Fill every lane to its depth, then drop the link
  task automatic test_fill_and_drop();
    reset_all();
    bring_up();
    for (int out = 0; out < NumPorts; out++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (int'(credit_state[out].count[lane]) != lane_depth(out, lane)) begin
          fail($sformatf("output %0d lane %0d filled to %0d, depth %0d", out, lane,
                         credit_state[out].count[lane], lane_depth(out, lane)));
        end
      end
    end
    for (int out = 0; out < NumPorts; out++) begin
      drop(out);
    end
    repeat (2) idle_cycle();
    #4;
    for (int out = 0; out < NumPorts; out++) begin
      if (credit_state[out] != '0) begin
        fail($sformatf("output %0d keeps credits while its link is down", out));
      end
    end
  endtask

  // A head in the output register when the link drops is not sent, counts as
  // drained, and its held count is released in the same cycle
  task automatic test_drop_in_register();
    int drained_start;
    int dec;
    reset_all();
    bring_up();
    drained_start = drained_flits;
    send_one(LaneEscape, 1'b1, 1'b0, 1'b1, 1'b1);
    if (held[1][1] != 1) begin
      fail("bound head not held");
    end
    drop(1);
    idle_cycle();
    dec = seen_dec[1][1];
    if (seen_valid[1] || !seen_events[1].drain_flit || seen_events[1].drain_packet) begin
      fail("head in the output register not discarded on the drop");
    end
    if (dec != 1) begin
      fail($sformatf("drop released %0d heads of bank 1, expected 1", dec));
    end
    if (drained_flits != drained_start + 1 || held[1][1] != 0) begin
      fail("drop with a head in the register miscounted");
    end
  endtask

  // Drained flits never reach the pins and take no credit
  task automatic test_drain_discard();
    kz_xbar_sel_t setting[NumPorts];
    kz_flit_t flits[NumPorts];
    bit pulse[NumPorts][NumLanes];
    int flits_before;
    int packets_before;
    reset_all();
    bring_up();
    for (int out = 0; out < NumPorts; out++) begin
      setting[out] = '0;
      flits[out] = '0;
      for (int l = 0; l < NumLanes; l++) begin
        pulse[out][l] = 1'b0;
      end
    end
    flits_before = drained_flits;
    packets_before = drained_packets;
    for (int i = 0; i < 4; i++) begin
      setting[1] = setting_of(LaneEscape, 1'b1, 1'b1, 1'b0);
      flits[1] = flit_of(1'b0, i == 3);
      step(setting, flits, pulse, '0);
      if (out_flit[1].valid) begin
        fail("drained flit reached the link");
      end
    end
    idle_cycle();
    if (drained_flits - flits_before != 4 || drained_packets - packets_before != 1) begin
      fail($sformatf("drain counted %0d flits and %0d packets, expected 4 and 1",
                     drained_flits - flits_before, drained_packets - packets_before));
    end
    if (held[1][0] != 0 || count[1][LaneEscape] != Cfg.EscapeDepth) begin
      fail("drained flits changed the held count or the credits");
    end
  endtask

  // Heads of both banks on both lanes balance once every credit is back, and a
  // drop releases all held heads in one cycle
  task automatic test_held_balance();
    int sent[NumBanks];
    reset_all();
    bring_up();
    sent = '{0, 0};
    for (int i = 0; i < Cfg.EscapeDepth; i++) begin
      send_one(LaneEscape, 1'b1, 1'b1, 1'b1, i % 3 == 0);
      sent[i%3==0]++;
    end
    send_one(LaneControl, 1'b1, 1'b1, 1'b1, 1'b1);
    sent[1]++;
    idle_cycle();
    if (held[1][0] != sent[0] || held[1][1] != sent[1]) begin
      fail($sformatf("output 1 holds %0d/%0d, sent %0d/%0d", held[1][0], held[1][1], sent[0],
                     sent[1]));
    end
    for (int i = 0; i < 4; i++) begin
      pulse_one(1, LaneEscape);
    end
    idle_cycle();
    if (held[1][0] + held[1][1] != Cfg.EscapeDepth + 1 - 4) begin
      fail("credit returns did not release the oldest heads");
    end

    drop(1);
    idle_cycle();
    if (seen_dec[1][0] + seen_dec[1][1] != Cfg.EscapeDepth + 1 - 4) begin
      fail("drop did not release every held head at once");
    end
    if (held_sum(0) != 0 || held_sum(1) != 0) begin
      fail("heads held after the drop");
    end

    // All eleven in one release
    reset_all();
    bring_up();
    for (int i = 0; i < Cfg.EscapeDepth; i++) begin
      send_one(LaneEscape, 1'b1, 1'b0, 1'b1, 1'b0);
    end
    send_one(LaneControl, 1'b1, 1'b1, 1'b1, 1'b0);
    idle_cycle();
    drop(1);
    idle_cycle();
    if (seen_dec[1][0] != Cfg.EscapeDepth + Cfg.ControlDepth) begin
      fail($sformatf("drop released %0d heads, expected %0d", seen_dec[1][0],
                     Cfg.EscapeDepth + Cfg.ControlDepth));
    end
  endtask

  // The link drops while the far end is still giving back its lane. After it
  // comes back, the whole lane is given back again before a head returns.
  task automatic test_drop_during_advertisement();
    reset_all();
    link_rx[1] = 1'b1;
    link_tx[1] = 1'b1;
    idle_cycle();
    for (int i = 0; i < 4; i++) begin
      pulse_one(1, LaneEscape);
    end
    send_one(LaneEscape, 1'b1, 1'b1, 1'b1, 1'b0);
    drop(1);
    idle_cycle();
    idle_cycle();
    if (held[1][0] != 0 || count[1][LaneEscape] != 0) begin
      fail("drop during advertisement left heads or credits");
    end
    link_rx[1] = 1'b1;
    link_tx[1] = 1'b1;
    idle_cycle();
    pulse_one(1, LaneEscape);
    send_one(LaneEscape, 1'b1, 1'b1, 1'b1, 1'b0);
    for (int i = 1; i < Cfg.EscapeDepth; i++) begin
      pulse_one(1, LaneEscape);
      if (held[1][0] != 1) begin
        fail($sformatf("advertised credit %0d released the head", i + 1));
      end
    end
    pulse_one(1, LaneEscape);
    idle_cycle();
    if (held[1][0] != 0) begin
      fail("returned credit did not release the head");
    end
  endtask

  task automatic random_run(int seed, int drops, int drains);
    rng = new(seed);
    reset_all();
    drop_permille = drops;
    drain_percent = drains;
    repeat (Cycles) run_cycle();
    for (int out = 0; out < NumPorts; out++) begin
      drop(out);
    end
    repeat (2) idle_cycle();
    if (held_sum(0) != 0 || held_sum(1) != 0) begin
      fail("held heads left after the final drop");
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    trace = $test$plusargs("trace");
    heads_rewritten = 0;
    credits_seen = 0;
    zeroed = 0;
    drained_flits = 0;
    drained_packets = 0;
    drop_releases = 0;
    held_total = '{0, 0};
    released_total = '{0, 0};
    drop_permille = 10;
    drain_percent = 10;
    rng = new(7);

    test_fill_and_drop();
    test_drop_in_register();
    test_drain_discard();
    test_held_balance();
    test_drop_during_advertisement();
    random_run(7, 10, 10);
    random_run(8, 2, 3);

    $display("%0d heads rewritten, %0d credits counted, %0d counters zeroed by a drop",
             heads_rewritten, credits_seen, zeroed);
    $display("%0d flits and %0d packets drained, %0d/%0d heads held, %0d released by drops",
             drained_flits, drained_packets, held_total[0], held_total[1], drop_releases);
    if (heads_rewritten == 0 || credits_seen == 0 || zeroed == 0 || drained_packets == 0 ||
        held_total[0] == 0 || held_total[1] == 0 || drop_releases == 0) begin
      fail("random run did not reach every case");
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (held_total[bank] != released_total[bank]) begin
        fail($sformatf("bank %0d: %0d heads held, %0d released", bank, held_total[bank],
                       released_total[bank]));
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
