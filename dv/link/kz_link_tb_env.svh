// Two link ends with their routers, register access and the checks that hold in every test

class kz_link_tb_env;
  typedef struct {
    link_state_e state;
    bit          link_up;
    width_e      tx_width;
    width_e      rx_width;
    phy_mask_t   tx_lanes;
    phy_mask_t   rx_lanes;
    bit          partner_ready;
    bit          router_ready;
    phy_mask_t   lane_ok;
  } status_t;

  kz_link_tb_scoreboard     scoreboard;
  kz_link_tb_router         router [2];
  kz_link_tb_apb            apb    [2];
  virtual kz_link_tb_end_if pins   [2];

  // The PHY model of the direction that this end sends on
  virtual kz_link_tb_phy_if phy [2];

  // Register shadows
  bit          enabled   [2];
  phy_mask_t   lane_mask [2];
  int unsigned test_time [2];
  int unsigned flag_count [2];

  // Checks of every cycle
  bit          skew_check = 1;
  int unsigned skew_run = 0;
  int unsigned skew_max = 0;
  bit          drops_allowed = 0;
  bit          ready_low_q [2];
  int unsigned ready_low_run [2];
  int unsigned entries_checked [2];
  bit          bad_set_reported [2];

  // Model counts at the last clear of the link counters
  int unsigned taken_base     [2];
  int unsigned delivered_base [2];

  // Link state of each end as its lanes show it, and the states shown since the last clear
  link_state_e shown       [2];
  link_state_e shown_trace [2][$];
  int unsigned shown_cycle [2][$];

  // Traffic that a test must move in each direction, in all and after the last drop
  int unsigned min_flits = 500;
  int unsigned min_after_drop = 50;
  bit          check_active_at_end = 1;

  function new();
    scoreboard = new();
    for (int side = 0; side < 2; side++) begin
      pins[side] = end_vif[side];
      phy[side] = phy_vif[side];
      router[side] = new(end_vif[side], side, scoreboard);
      apb[side] = new(end_vif[side], side);
      enabled[side] = 0;
      lane_mask[side] = '1;
      test_time[side] = KzLlDefaultCfg.TestTime;
      flag_count[side] = KzLlDefaultCfg.FlagCount;
      entries_checked[side] = 0;
      bad_set_reported[side] = 0;
      taken_base[side] = 0;
      delivered_base[side] = 0;
      ready_low_q[side] = 0;
      ready_low_run[side] = 0;
      shown[side] = StateDisabled;
    end
  endfunction

  // Both routers and the monitor step in one process, so every check sees one consistent cycle
  task run();
    fork
      watch_lanes();
    join_none
    forever begin
      @(posedge pins[EndA].clk_i);
      router[EndA].step(now());
      router[EndB].step(now());
      monitor_step();
    end
  endtask

  function void monitor_step();
    bit up_a = router[EndA].up_q;
    bit up_b = router[EndB].up_q;

    // link_up skew
    if (up_a != up_b) skew_run++;
    else skew_run = 0;
    if (skew_run > skew_max) skew_max = skew_run;
    if (skew_check && skew_run == MaxSkew + 1)
      tb_error($sformatf("link_up is %b at A and %b at B for more than %0d cycles", up_a, up_b, MaxSkew));

    // Drops
    for (int side = 0; side < 2; side++)
      if (router[side].fall_cycle == now() && router[side].falls > 0 && !drops_allowed)
        tb_error($sformatf("link_up fell at %s in a test that allows no drop", end_name(side)));

    // A router that is not ready holds link_up low at both ends after the drop time
    for (int side = 0; side < 2; side++) begin
      ready_low_run[side] = ready_low_q[side] ? ready_low_run[side] + 1 : 0;
      ready_low_q[side] = !router[side].ready;
      if (ready_low_run[side] > 64 && (up_a || up_b))
        tb_error($sformatf("link_up high while the router at %s has not been ready for %0d cycles",
                           end_name(side), ready_low_run[side]));
    end

    // Own flag sent FLAG_COUNT times in a row before Active, then once more in its first cycle
    for (int side = 0; side < 2; side++)
      if (phy[side].active_entries != entries_checked[side]) begin
        entries_checked[side] = phy[side].active_entries;
        $display("cycle %0d: %s sends link flits after %0d flagged config sets", phy[side].entry_cycle,
                 end_name(side), phy[side].entry_flag_run);
        if (phy[side].entry_flag_run < flag_count[side] + 1)
          tb_error($sformatf("%s sent link flits from cycle %0d after only %0d flagged config sets in a row, FLAG_COUNT is %0d",
                             end_name(side), phy[side].entry_cycle, phy[side].entry_flag_run, flag_count[side]));
      end

    // Down and spare sets carry only their kind and lane
    for (int side = 0; side < 2; side++)
      if (phy[side].bad_sets > 0 && !bad_set_reported[side]) begin
        bad_set_reported[side] = 1;
        tb_error($sformatf("%s sent %012h on lane %0d in cycle %0d, expected %012h", end_name(side),
                           phy[side].first_bad_set, phy[side].first_bad_lane, phy[side].first_bad_cycle,
                           bare_set(phy[side].first_bad_set[1:0], phy[side].first_bad_lane)));
      end

    // Credits: at the sender, in flight, used and owed at the receiver never pass the depth
    for (int from = 0; from < 2; from++) begin
      kz_link_tb_router sender = router[from];
      kz_link_tb_router receiver = router[1 - from];
      if (sender.up_q && receiver.up_q && receiver.advertised)
        for (int lane = 0; lane < NumLanes; lane++)
          if (sender.credits[lane] + receiver.occupancy(lane) + receiver.pending[lane] > LaneDepth[lane])
            tb_error($sformatf("lane %0d from %s: %0d credits, %0d used and %0d owed for depth %0d", lane,
                               end_name(from), sender.credits[lane], receiver.occupancy(lane),
                               receiver.pending[lane], LaneDepth[lane]));
    end
  endfunction

  // The lanes show the state: test or config sets with their retrain bit, link flits and spare
  // sets in Active, down sets and then silence in Down, silence in Disabled. Silence right after
  // down sets counts as Down, because the lanes cannot tell the end of Down from Disabled.
  // The first Active cycle still sends a config set, so it counts with the config phase.
  task watch_lanes();
    forever begin
      @(negedge pins[EndA].clk_i);
      for (int side = 0; side < 2; side++) begin
        link_state_e state = lane_state(side);
        if (state != shown[side]) begin
          shown[side] = state;
          shown_trace[side].push_back(state);
          shown_cycle[side].push_back(now());
        end
      end
    end
  endtask

  function link_state_e lane_state(int side);
    if (pins[side].rst_n !== 1'b1) return StateDisabled;
    if (phy[side].flit_lanes > 0) return StateActive;
    if (!phy[side].set_seen) return shown[side] == StateDown ? StateDown : StateDisabled;
    case (phy[side].set.kind)
      SetTest: return phy[side].set.retrain ? StateRetrainTest : StateTrainTest;
      SetConfig: return phy[side].set.retrain ? StateRetrainConfig : StateTrainConfig;
      SetDown: return StateDown;
      default: return StateActive;
    endcase
  endfunction

  // A trace starts with the state shown now
  function void clear_trace();
    for (int side = 0; side < 2; side++) begin
      shown_trace[side].delete();
      shown_cycle[side].delete();
      shown_trace[side].push_back(shown[side]);
      shown_cycle[side].push_back(now());
    end
  endfunction

  function string trace_text(int side);
    string text = "";
    foreach (shown_trace[side][i])
      text = {text, i == 0 ? "" : " > ", $sformatf("%s@%0d", shown_trace[side][i].name(), shown_cycle[side][i])};
    return text;
  endfunction

  function void expect_trace(int side, link_state_e expected[$], string what);
    bit same = shown_trace[side].size() == expected.size();
    string wanted = "";
    foreach (expected[i]) begin
      wanted = {wanted, i == 0 ? "" : " > ", expected[i].name()};
      if (same && shown_trace[side][i] != expected[i]) same = 0;
    end
    $display("cycle %0d: %s, %s showed %s", now(), what, end_name(side), trace_text(side));
    if (!same)
      tb_error($sformatf("%s: %s showed the states %s, expected %s", what, end_name(side), trace_text(side),
                         wanted));
  endfunction

  task wait_shown(int side, link_state_e state, int unsigned limit, string what);
    int unsigned start = now();
    while (shown[side] != state) begin
      if (now() - start > limit) begin
        tb_error($sformatf("%s: %s not in %s within %0d cycles, lanes show %s", what, end_name(side),
                           state.name(), limit, shown[side].name()));
        return;
      end
      wait_cycles(1);
    end
  endtask

  task wait_cycles(int unsigned count);
    repeat (count) @(posedge pins[EndA].clk_i);
  endtask

  // Waits for a condition checked once a cycle, with a limit
  task wait_both_up(int unsigned limit, string what);
    int unsigned start = now();
    while (!(router[EndA].up_q && router[EndB].up_q)) begin
      if (now() - start > limit) begin
        tb_error($sformatf("%s: link_up not high at both ends within %0d cycles", what, limit));
        return;
      end
      wait_cycles(1);
    end
  endtask

  task wait_both_down(int unsigned limit, string what);
    int unsigned start = now();
    while (router[EndA].up_q || router[EndB].up_q) begin
      if (now() - start > limit) begin
        tb_error($sformatf("%s: link_up not low at both ends within %0d cycles", what, limit));
        return;
      end
      wait_cycles(1);
    end
  endtask

  // Until both routers send, which is when traffic can start
  task wait_sending(int unsigned limit, string what);
    int unsigned start = now();
    while (!(router[EndA].tx_live() && router[EndB].tx_live())) begin
      if (now() - start > limit) begin
        tb_error($sformatf("%s: routers not sending within %0d cycles", what, limit));
        return;
      end
      wait_cycles(1);
    end
  endtask

  // Registers
  function bit [31:0] ctrl_value(int side, bit retrain);
    return {24'h0, lane_mask[side], 2'b00, retrain, enabled[side]};
  endfunction

  task write_ctrl(int side, bit retrain = 0);
    apb[side].write(LlRegCtrl, ctrl_value(side, retrain));
  endtask

  task set_enable(int side, bit on);
    enabled[side] = on;
    write_ctrl(side);
  endtask

  task write_both(bit [11:0] addr, bit [31:0] data);
    fork
      apb[EndA].write(addr, data);
      apb[EndB].write(addr, data);
    join
    // The flag monitor checks against the programmed count, at least its minimum of 8
    if (addr == LlRegFlagCount) begin
      flag_count[EndA] = (data[FlagCountWidth-1:0] < 8) ? 8 : data[FlagCountWidth-1:0];
      flag_count[EndB] = flag_count[EndA];
    end
  endtask

  task set_test_time(int unsigned cycles);
    write_both(LlRegTestTime, cycles);
    test_time[EndA] = cycles;
    test_time[EndB] = cycles;
  endtask

  // Firmware retrain request at one end or at both in the same cycle
  task request_retrain(bit at_a, bit at_b);
    fork
      if (at_a) write_ctrl(EndA, 1);
      if (at_b) write_ctrl(EndB, 1);
    join
  endtask

  task read_counter(int side, int index, output int unsigned value);
    bit [31:0] data;
    apb[side].read(LlRegCounterBase + 12'(4 * index), data);
    value = data;
  endtask

  task expect_counter(int side, int index, int unsigned low, int unsigned high = 0);
    int unsigned value;
    if (high < low) high = low;
    read_counter(side, index, value);
    if (value < low || value > high) begin
      if (low == high)
        tb_error($sformatf("%s %s is %0d, expected %0d", end_name(side), counter_name(index), value, low));
      else
        tb_error($sformatf("%s %s is %0d, expected %0d to %0d", end_name(side), counter_name(index),
                           value, low, high));
    end
  endtask

  // Any write clears a counter
  task clear_counters(int side);
    for (int index = 0; index < NumCounters; index++)
      apb[side].write(LlRegCounterBase + 12'(4 * index), 32'h0);
    taken_base[side] = router[side].taken;
    delivered_base[side] = router[side].delivered;
  endtask

  task clear_all_counters();
    fork
      clear_counters(EndA);
      clear_counters(EndB);
    join
  endtask

  task read_status(int side, output status_t status);
    bit [31:0] data;
    apb[side].read(LlRegStatus, data);
    status = decode_status(data);
  endtask

  function status_t decode_status(bit [31:0] data);
    status_t status;
    status.state = link_state_e'(data[2:0]);
    status.link_up = data[3];
    status.tx_width = width_e'(data[5:4]);
    status.rx_width = width_e'(data[7:6]);
    status.tx_lanes = data[11:8];
    status.rx_lanes = data[15:12];
    status.partner_ready = data[16];
    status.router_ready = data[17];
    status.lane_ok = data[23:20];
    return status;
  endfunction

  // STATUS of an end that has not trained since its reset or its last Down
  function bit [31:0] untrained_status(link_state_e state, bit router_ready, phy_mask_t lane_ok);
    return {8'h0, lane_ok, 2'b00, router_ready, 1'b0, 13'h0, state};
  endfunction

  // Lanes whose PHY shows signal and lock at this end
  function phy_mask_t lane_ok_at(int side);
    phy_mask_t mask = '0;
    for (int lane = 0; lane < NumPhyLanes; lane++) mask[lane] = phy[1 - side].lane_mode[lane] != LaneLoud;
    return mask;
  endfunction

  task expect_partner_ready(int side, bit expected, string what);
    status_t status;
    read_status(side, status);
    if (status.partner_ready != expected)
      tb_error($sformatf("%s STATUS.PARTNER_READY is %0d %s, expected %0d", end_name(side), status.partner_ready,
                         what, expected));
  endtask

  task read_cause(int side, output down_cause_e down, output retrain_cause_e retrain);
    bit [31:0] data;
    apb[side].read(LlRegCause, data);
    down = down_cause_e'(data[2:0]);
    retrain = retrain_cause_e'(data[6:4]);
  endtask

  task expect_retrain_cause(int side, retrain_cause_e cause);
    down_cause_e down;
    retrain_cause_e retrain;
    read_cause(side, down, retrain);
    if (retrain != cause)
      tb_error($sformatf("%s CAUSE.LAST_RETRAIN is %s, expected %s", end_name(side), retrain.name(),
                         cause.name()));
  endtask

  task expect_down_cause(int side, down_cause_e cause);
    down_cause_e down;
    retrain_cause_e retrain;
    read_cause(side, down, retrain);
    if (down != cause)
      tb_error($sformatf("%s CAUSE.LAST_DOWN is %s, expected %s", end_name(side), down.name(),
                         cause.name()));
  endtask

  // Active with the widths and lanes that the good masks of both receivers give
  task expect_active(int side, phy_mask_t rx_good, phy_mask_t tx_good);
    status_t status;
    read_status(side, status);
    if (status.state != StateActive || !status.link_up)
      tb_error($sformatf("%s STATUS: state %s link_up %0d, expected active", end_name(side),
                         status.state.name(), status.link_up));
    if (status.rx_width != width_of(rx_good) || status.rx_lanes != lanes_of(rx_good))
      tb_error($sformatf("%s STATUS: receive %s on lanes %b, expected %s on %b", end_name(side),
                         status.rx_width.name(), status.rx_lanes, width_of(rx_good).name(),
                         lanes_of(rx_good)));
    if (status.tx_width != width_of(tx_good) || status.tx_lanes != lanes_of(tx_good))
      tb_error($sformatf("%s STATUS: transmit %s on lanes %b, expected %s on %b", end_name(side),
                         status.tx_width.name(), status.tx_lanes, width_of(tx_good).name(),
                         lanes_of(tx_good)));
  endtask

  // Until both ends are active again, read over APB every few cycles
  task wait_active(int unsigned limit, string what);
    int unsigned start = now();
    status_t status_a;
    status_t status_b;
    forever begin
      fork
        read_status(EndA, status_a);
        read_status(EndB, status_b);
      join
      if (status_a.state == StateActive && status_b.state == StateActive) return;
      if (now() - start > limit) begin
        tb_error($sformatf("%s: not active at both ends within %0d cycles (A %s, B %s)", what, limit,
                           status_a.state.name(), status_b.state.name()));
        return;
      end
      wait_cycles(4);
    end
  endtask

  // SEQUENCE after a quiet period: everything sent since the last link-up is acknowledged
  task expect_sequence(int side);
    bit [31:0] data;
    int unsigned since_rise;
    seq_t tx_next;
    seq_t rx_expect;
    apb[side].read(LlRegSequence, data);
    tx_next = seq_t'(router[side].taken - router[side].taken_at_rise);
    rx_expect = seq_t'(router[side].delivered - router[side].delivered_at_rise);
    if (data[5:0] != tx_next || data[13:8] != tx_next || data[21:16] != rx_expect)
      tb_error($sformatf("%s SEQUENCE: TX_NEXT %0d TX_ACK %0d RX_EXPECT %0d, expected %0d %0d %0d",
                         end_name(side), data[5:0], data[13:8], data[21:16], tx_next, tx_next,
                         rx_expect));
  endtask

  // Traffic
  task traffic(int unsigned load, bit [NumLanes-1:0] lanes = '1, int unsigned delay_max = 6);
    for (int side = 0; side < 2; side++) begin
      router[side].load = load;
      router[side].lanes = lanes;
      router[side].delay_min = 0;
      router[side].delay_max = delay_max;
      router[side].saturate = 0;
      router[side].traffic = load > 0;
    end
  endtask

  task saturate(bit [NumLanes-1:0] lanes);
    for (int side = 0; side < 2; side++) begin
      router[side].lanes = lanes;
      router[side].saturate = 1;
      router[side].traffic = 1;
    end
  endtask

  function void stop_traffic();
    for (int side = 0; side < 2; side++) begin
      router[side].traffic = 0;
      router[side].saturate = 0;
      router[side].delay_max = router[side].delay_max > 6 ? 6 : router[side].delay_max;
    end
  endfunction

  task wait_delivered(int unsigned count, int unsigned limit, string what);
    int unsigned start = now();
    int unsigned base_a = router[EndA].delivered;
    int unsigned base_b = router[EndB].delivered;
    while (router[EndA].delivered - base_a < count || router[EndB].delivered - base_b < count) begin
      if (now() - start > limit) begin
        tb_error($sformatf("%s: %0d and %0d flits delivered at A and B in %0d cycles, expected %0d each",
                           what, router[EndA].delivered - base_a, router[EndB].delivered - base_b,
                           limit, count));
        return;
      end
      wait_cycles(1);
    end
  endtask

  // Stop the routers and wait until every flit is delivered and every credit is home
  task quiesce(int unsigned limit = 4000);
    int unsigned start = now();
    stop_traffic();
    forever begin
      bit done = router[EndA].idle() && router[EndB].idle() && scoreboard.owed(EndA) == 0 &&
          scoreboard.owed(EndB) == 0 && router[EndA].tx_live() && router[EndB].tx_live();
      if (done)
        for (int from = 0; from < 2; from++)
          for (int lane = 0; lane < NumLanes; lane++)
            if (router[from].credits[lane] != LaneDepth[lane]) done = 0;
      if (done) break;
      if (now() - start > limit) begin
        tb_error($sformatf("not quiet within %0d cycles: %0d and %0d flits owed, credits A %0d/%0d/%0d B %0d/%0d/%0d",
                           limit, scoreboard.owed(EndA), scoreboard.owed(EndB),
                           router[EndA].credits[0], router[EndA].credits[1], router[EndA].credits[2],
                           router[EndB].credits[0], router[EndB].credits[1], router[EndB].credits[2]));
        return;
      end
      wait_cycles(1);
    end
    // Credits still travelling would show up as a count above the depth
    wait_cycles(32);
    for (int from = 0; from < 2; from++)
      for (int lane = 0; lane < NumLanes; lane++)
        if (router[from].credits[lane] != LaneDepth[lane])
          tb_error($sformatf("%s holds %0d credits on lane %0d of depth %0d after a quiet period",
                             end_name(from), router[from].credits[lane], lane, LaneDepth[lane]));
  endtask

  // FLITS_SENT and FLITS_RECEIVED against the routers, at a quiet point
  task expect_flit_counters();
    for (int side = 0; side < 2; side++) begin
      expect_counter(side, CntFlitsSent, router[side].taken - taken_base[side]);
      expect_counter(side, CntFlitsReceived, router[side].delivered - delivered_base[side]);
    end
  endtask

  // Figures: each is printed, and one with a target fails the test when it misses
  // A slack is the measurement's own error, added before the comparison and printed with it.
  function void result(string name, real value, string unit, real target, bit at_most, bit check = 1,
                       real slack = 0.0);
    bit met = at_most ? value - slack <= target : value + slack >= target;
    string bound = at_most ? "at most" : "at least";
    string error = "";
    string verdict = "";
    if (slack > 0.0) error = $sformatf(", measurement error %0.3f", slack);
    if (check) verdict = met ? ", met" : ", missed";
    $display("RESULT %s = %0.3f %s (target %s %0.3f%s%s)", name, value, unit, bound, target, error, verdict);
    if (check && !met) tb_error($sformatf("%s missed its target", name));
  endfunction

  // Longest pause in deliveries at one end from a cycle on: the cycle it ended, counted from that
  // cycle. A pause that lasts until now has not ended.
  function int unsigned resume_time(int side, int unsigned from_cycle);
    int unsigned previous = from_cycle;
    int unsigned longest = 0;
    int unsigned ended = 0;
    for (int i = 0; i < router[side].deliveries.size(); i++) begin
      int unsigned cycle = router[side].deliveries[i];
      if (cycle < from_cycle) continue;
      if (cycle - previous > longest) begin
        longest = cycle - previous;
        ended = cycle - from_cycle;
      end
      previous = cycle;
    end

    // Traffic that has not come back counts up to now
    if (now() - previous > longest) ended = now() - from_cycle;
    return ended;
  endfunction

  // Both ends' counters, for the log
  task print_counters();
    int unsigned values [2];
    for (int index = 0; index < NumCounters; index++) begin
      read_counter(EndA, index, values[EndA]);
      read_counter(EndB, index, values[EndB]);
      $display("counter %-18s A %0d, B %0d", counter_name(index), values[EndA], values[EndB]);
    end
  endtask

  // Final checks of every test
  task finish(string test);
    status_t status;
    if (router[EndA].up_q && router[EndB].up_q) begin
      quiesce();
      expect_flit_counters();
      if (check_active_at_end) begin
        read_status(EndA, status);
        if (status.state != StateActive) tb_error($sformatf("A not active at the end: %s", status.state.name()));
        read_status(EndB, status);
        if (status.state != StateActive) tb_error($sformatf("B not active at the end: %s", status.state.name()));
      end
    end else begin
      tb_error("link not up at both ends at the end of the test");
    end
    scoreboard.final_check();
    scoreboard.summary();
    for (int side = 0; side < 2; side++)
      if (phy[side].bad_sets > 0)
        $display("%s sent %0d down or spare sets with fields that must be 0", end_name(side), phy[side].bad_sets);
    print_counters();
    for (int from = 0; from < 2; from++) begin
      if (scoreboard.delivered[from] < min_flits)
        tb_error($sformatf("only %0d flits from %s delivered, the test needs %0d", scoreboard.delivered[from],
                           end_name(from), min_flits));
      if (scoreboard.drops > 0 && scoreboard.after_drop[from] < min_after_drop)
        tb_error($sformatf("only %0d flits from %s delivered after the last drop, the test needs %0d",
                           scoreboard.after_drop[from], end_name(from), min_after_drop));
    end
    $display("test %s: at least %0d flits each way, %0d after the last drop; largest link_up skew %0d",
             test, min_flits, scoreboard.drops > 0 ? min_after_drop : 0, skew_max);
  endtask
endclass
