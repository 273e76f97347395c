// Allocator unit testbench with a reference model of the allocation rules
module tb_allocator;
  import kz_pkg::*;

  localparam kz_cfg_t Cfg = KzDefaultCfg;
  localparam int unsigned NumSeeds = 6;
  localparam int unsigned RandomCycles = 4000;
  localparam int unsigned DrainCycles = 4000;
  localparam int unsigned FairnessCycles = 16;
  // An output has three lanes, so at most two other inputs hold one of them
  localparam int unsigned FirmAdaptiveBound = FairnessCycles + 2;
  localparam int unsigned MaxCount = (1 << ThresholdWidth) - 1;
  localparam int None = -1;
  localparam int MaxDepth = 16;

  typedef struct {
    int        id;
    int        length;
    kz_route_t route;
    bit        parked;
    int        ready_cycle;
  } packet_t;

  // Output VC of a packet as seen by the checker
  typedef struct {
    int port;
    int lane;
  } vc_t;

  // DUT ports
  logic clk;
  logic rst_n;
  threshold_t threshold;
  kz_vc_front_t [NumPorts-1:0][NumLanes-1:0] front;
  logic [NumPorts-1:0][NumLanes-1:0] parked;
  logic [NumPorts-1:0][NumLanes-1:0] grant;
  logic [NumPorts-1:0][NumLanes-1:0] recover;
  logic epoch_change;
  logic commit;
  logic [NumPorts-1:0][NumLanes-1:0] reroute;
  logic [NumPorts-1:0][NumLanes-1:0] timeout;
  port_mask_t out_live;
  kz_credit_state_t [NumPorts-1:0] credit;
  logic [NumPorts-1:0][NumLanes-1:0] credit_take;
  kz_xbar_sel_t [NumPorts-1:0] xbar_sel;

  kz_allocator #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .threshold_i   (threshold),
    .epoch_change_i(epoch_change),
    .commit_i      (commit),
    .front_i       (front),
    .parked_i      (parked),
    .grant_o       (grant),
    .recover_o     (recover),
    .reroute_o     (reroute),
    .timeout_o     (timeout),
    .out_live_i    (out_live),
    .credit_i      (credit),
    .credit_take_o (credit_take),
    .xbar_sel_o    (xbar_sel)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Input side
  packet_t queue[NumPorts][NumLanes][$];
  int flit_index[NumPorts][NumLanes];
  bit body_gap[NumPorts][NumLanes];
  vc_t held_vc[NumPorts][NumLanes];

  // Output side
  int owner[NumPorts][NumLanes];
  int count[NumPorts][NumLanes];
  int returns[NumPorts][NumLanes][$];
  bit live[NumPorts];
  int live_delay[NumPorts];

  // Reference state of the rules. A packet has started once its head won the
  // switch, and drains once it has started on an output that is down.
  int blocked_count[NumPorts][NumLanes];
  bit started[NumPorts][NumLanes];
  bit draining[NumPorts][NumLanes];
  bit live_seen[NumPorts][NumLanes];
  threshold_t previous_threshold;
  int upper_wait[NumPorts];
  int lower_wait[NumPorts];
  int firm_wait[NumPorts];

  // Grants of the previous cycle, judged against the registered selection
  bit previous_valid[NumPorts];
  int previous_lane[NumPorts];
  packet_t previous_packet[NumPorts];
  bit previous_head[NumPorts];
  bit previous_tail[NumPorts];
  logic [NumPorts-1:0][NumLanes-1:0] previous_take;
  bit previous_live[NumPorts];
  bit previous_drain[NumPorts];

  // Settings of the running test
  threshold_t threshold_setting;
  bit change_setting;
  int change_permille;
  bit commit_setting;
  int commit_permille;
  int cycle;
  int next_id;
  int errors;
  int arrival_percent;
  int gap_percent;
  int toggle_permille;
  int return_min;
  int return_max;
  int max_queue;
  bit arrivals_on;
  kz_tb_common_pkg::kz_tb_random rng;
  bit trace;

  // Rescan of parked heads, one cycle after a commit or a link rise
  port_mask_t live_before;
  bit rescan_now;

  // Observed in the last cycle, for directed checks
  logic [NumPorts-1:0][NumLanes-1:0] seen_grant;
  logic [NumPorts-1:0][NumLanes-1:0] seen_recover;
  logic [NumPorts-1:0][NumLanes-1:0] seen_take;
  logic [NumPorts-1:0][NumLanes-1:0] seen_reroute;
  logic [NumPorts-1:0][NumLanes-1:0] seen_timeout;
  port_mask_t seen_drain;
  int granted_flits;
  int recoveries;
  int reroutes;
  int timeouts;
  int drained_grants;
  int coincidences;
  int fairness_turns;

  function automatic int lane_depth(int port, int lane);
    if (port == PortLocal) begin
      case (lane)
        LaneAdaptive: return Cfg.EgressAdaptiveDepth;
        LaneEscape:   return Cfg.EgressEscapeDepth;
        default:      return Cfg.MailboxDepth;
      endcase
    end
    case (lane)
      LaneAdaptive: return Cfg.AdaptiveDepth;
      LaneEscape:   return Cfg.EscapeDepth;
      default:      return Cfg.ControlDepth;
    endcase
  endfunction

  function automatic int priority_of(int lane);
    case (lane)
      LaneControl: return 2;
      LaneEscape:  return 1;
      default:     return 0;
    endcase
  endfunction

  function automatic port_mask_t candidates(kz_route_t route);
    return route.to_local ? port_mask_t'(1 << PortLocal) : route.ports;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Routes as route compute would store them
  function automatic net_mask_t some_network_ports(int most);
    net_mask_t mask;
    int picks;
    mask  = '0;
    picks = rng.range(1, most);
    for (int i = 0; i < picks; i++) begin
      mask[rng.range(0, NumNetPorts-1)] = 1'b1;
    end
    return mask;
  endfunction

  function automatic kz_route_t escape_route(lane_e lane);
    kz_route_t route;
    net_mask_t legal;
    route = '0;
    route.lane = lane;
    route.stamp = 1'b1;
    route.bound = rng.chance(80);
    route.bank = rng.chance(50);
    route.epoch = epoch_t'(rng.range(0, 15));
    if (rng.chance(12)) begin
      route.to_local = 1'b1;
      route.eject = rng.chance(50);
      route.eject_cause = route.eject ? eject_cause_e'(rng.range(1, 2)) : EjectNone;
      route.ports = port_mask_t'(1 << PortLocal);
    end else begin
      legal = some_network_ports(3);
      route.ports = {legal, 1'b0};
      route.down = {legal & net_mask_t'(rng.next()), 1'b0};
    end
    return route;
  endfunction

  function automatic kz_route_t new_route(int lane);
    kz_route_t route;
    route = '0;
    case (lane)
      LaneAdaptive: begin
        if (rng.chance(12)) begin
          route.lane = LaneAdaptive;
          route.to_local = 1'b1;
          route.ports = port_mask_t'(1 << PortLocal);
        end else if (rng.chance(5)) begin
          route = escape_route(LaneEscape);
        end else begin
          route.lane  = LaneAdaptive;
          // An empty set waits for the detector, so only with a threshold
          route.ports = (rng.chance(3) && threshold_setting != '0) ? '0 :
              {some_network_ports(3), 1'b0};
        end
      end
      LaneEscape: route = escape_route(LaneEscape);
      default: route = escape_route(LaneControl);
    endcase
    return route;
  endfunction

  // Route compute again after a reroute, on live outputs where it can
  function automatic kz_route_t route_again(int lane, kz_route_t old);
    kz_route_t route;
    port_mask_t live_mask;
    for (int out = 0; out < NumPorts; out++) begin
      live_mask[out] = live[out];
    end
    if (lane == LaneAdaptive && old.lane == LaneEscape) begin
      route = escape_route(LaneEscape);
    end else begin
      route = new_route(lane);
    end
    if (!route.to_local && (route.ports & live_mask) != '0) begin
      route.ports = route.ports & live_mask;
      route.down = route.down & live_mask;
    end
    return route;
  endfunction

  // A timed-out head goes to the local port with its cause
  function automatic kz_route_t timeout_route(kz_route_t old);
    kz_route_t route;
    route = old;
    route.ports = port_mask_t'(1 << PortLocal);
    route.down = '0;
    route.to_local = 1'b1;
    route.eject = 1'b1;
    route.eject_cause = EjectTimeout;
    return route;
  endfunction

  // Route compute parks an adaptive route made while none of its ports is
  // live, an empty detour set included
  function automatic bit parked_of(kz_route_t route);
    return route.lane == LaneAdaptive && !route.to_local && (route.ports & live_mask()) == '0;
  endfunction

  function automatic void push_packet(int port, int lane, int length, kz_route_t route,
                                      int ready_cycle);
    packet_t packet;
    packet.id = next_id++;
    packet.length = length;
    packet.route = route;
    packet.parked = parked_of(route);
    packet.ready_cycle = ready_cycle;
    queue[port][lane].push_back(packet);
  endfunction

  function automatic void random_arrivals();
    for (int port = 0; port < NumPorts; port++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (queue[port][lane].size() < max_queue && rng.chance(arrival_percent)) begin
          int length;
          if (lane == LaneControl) begin
            length = 1;
          end else begin
            length = rng.chance(40) ? 1 : rng.range(2, MaxPacketFlits);
          end
          push_packet(port, lane, length, new_route(lane), cycle + rng.range(1, 3));
        end
      end
    end
  endfunction

  // Credits come back one a cycle, as the far end returns them
  function automatic void refill(int out);
    for (int lane = 0; lane < NumLanes; lane++) begin
      returns[out][lane].delete();
      for (int i = count[out][lane]; i < lane_depth(out, lane); i++) begin
        returns[out][lane].push_back(cycle);
      end
    end
  endfunction

  // Model state back to reset
  function automatic void clear_model();
    for (int port = 0; port < NumPorts; port++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        queue[port][lane].delete();
        returns[port][lane].delete();
        flit_index[port][lane] = 0;
        body_gap[port][lane] = 1'b0;
        held_vc[port][lane] = '{None, None};
        owner[port][lane] = None;
        count[port][lane] = 0;
        blocked_count[port][lane] = 0;
        started[port][lane] = 1'b0;
        draining[port][lane] = 1'b0;
        live_seen[port][lane] = 1'b0;
      end
      live[port] = 1'b1;
      live_delay[port] = 0;
      upper_wait[port] = 0;
      lower_wait[port] = 0;
      firm_wait[port] = 0;
      previous_valid[port] = 1'b0;
      previous_live[port] = 1'b1;
      previous_drain[port] = 1'b0;
    end
    previous_take = '0;
    previous_threshold = threshold;
    live_before = '0;
    rescan_now = 1'b0;
  endfunction

  // Front of one input VC, route bits are noise while not routed
  function automatic kz_vc_front_t front_of(int port, int lane);
    kz_vc_front_t value;
    packet_t packet;
    logic [31:0] noise;
    value = '0;
    noise = rng.next();
    value.route = noise[$bits(kz_route_t)-1:0];
    value.head = rng.chance(50);
    value.tail = rng.chance(50);
    if (queue[port][lane].size() == 0) begin
      return value;
    end
    packet = queue[port][lane][0];
    value.head = flit_index[port][lane] == 0;
    value.tail = flit_index[port][lane] == packet.length - 1;
    value.valid = !(body_gap[port][lane] && !value.head);
    value.routed = !value.head || cycle >= packet.ready_cycle;
    if (value.routed) begin
      value.route = packet.route;
    end
    return value;
  endfunction

  // The parked flag is noise too while the front is not a routed packet
  function automatic logic parked_front(int port, int lane);
    if (queue[port][lane].size() == 0 || !front[port][lane].routed) begin
      return rng.chance(50);
    end
    return queue[port][lane][0].parked;
  endfunction

  function automatic void drive_inputs();
    for (int port = 0; port < NumPorts; port++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        front[port][lane] = front_of(port, lane);
        parked[port][lane] = parked_front(port, lane);
        credit[port].count[lane] = CreditWidth'(count[port][lane]);
      end
      out_live[port] = live[port];
    end
    threshold = threshold_setting;
    epoch_change = change_setting;
    commit = commit_setting;
  endfunction

  // Registered selection against last cycle's grants, then ownership
  function automatic void check_selection();
    int matched[NumPorts];
    int out_of [NumPorts];
    for (int port = 0; port < NumPorts; port++) begin
      matched[port] = 0;
      out_of[port]  = None;
    end

    for (int out = 0; out < NumPorts; out++) begin
      if (xbar_sel[out].valid) begin
        int port;
        port = int'(xbar_sel[out].in_port);
        if (port >= NumPorts || !previous_valid[port]) begin
          fail($sformatf("output %0d selects input %0d, which had no grant", out, port));
          continue;
        end
        if (xbar_sel[out].drain != previous_drain[port]) begin
          fail($sformatf("output %0d drain %0b, the grant of input %0d had drain %0b", out,
                         xbar_sel[out].drain, port, previous_drain[port]));
        end
        if (previous_drain[port] && previous_take[out] != '0) begin
          fail($sformatf("output %0d took a credit for a drained flit", out));
        end
        if (!previous_drain[port] && !previous_take[out][xbar_sel[out].lane]) begin
          fail($sformatf(
               "output %0d lane %0d selected without its credit take", out, xbar_sel[out].lane));
        end
        matched[port]++;
        out_of[port] = out;
      end else if (previous_take[out] != '0) begin
        fail($sformatf("output %0d took a credit but has no selection", out));
      end
    end

    // Heads first, against ownership at the start of their cycle
    for (int port = 0; port < NumPorts; port++) begin
      kz_route_t route;
      int out;
      int out_lane;
      if (!previous_valid[port]) begin
        continue;
      end
      if (matched[port] != 1) begin
        fail($sformatf("grant of input %0d reached %0d outputs", port, matched[port]));
        continue;
      end
      out = out_of[port];
      out_lane = int'(xbar_sel[out].lane);
      route = previous_packet[port].route;
      if (!previous_head[port]) begin
        continue;
      end
      if (!candidates(route) [out] || !previous_live[out]) begin
        fail($sformatf(
             "head %0d of input %0d sent to output %0d outside its live set %b",
             previous_packet[port].id,
             port,
             out,
             candidates(
               route
             )
             ));
      end
      if (out_lane != int'(route.lane)) begin
        fail(
          $sformatf(
          "head %0d on lane %0d, its route says %0d", previous_packet[port].id, out_lane, route.lane
          ));
      end
      if (owner[out][out_lane] != None) begin
        fail($sformatf(
             "head %0d takes output VC %0d/%0d owned by packet %0d",
             previous_packet[port].id,
             out,
             out_lane,
             owner[out][out_lane]
             ));
      end
      if (xbar_sel[out].set_phase != route.down[out] || xbar_sel[out].stamp != route.stamp ||
          xbar_sel[out].epoch != route.epoch || xbar_sel[out].eject != route.eject ||
          xbar_sel[out].eject_cause != (route.eject ? route.eject_cause : EjectNone) ||
          xbar_sel[out].bound != route.bound || xbar_sel[out].bank != route.bank) begin
        fail($sformatf(
             "rewrite fields of head %0d at output %0d are wrong", previous_packet[port].id, out));
      end
    end

    // Bodies follow their head, tails free the VC
    for (int port = 0; port < NumPorts; port++) begin
      int out;
      int out_lane;
      int lane;
      if (!previous_valid[port] || matched[port] != 1) begin
        continue;
      end
      out = out_of[port];
      out_lane = int'(xbar_sel[out].lane);
      lane = previous_lane[port];
      if (!previous_head[port]) begin
        if (held_vc[port][lane].port != out || held_vc[port][lane].lane != out_lane) begin
          fail($sformatf(
               "flit of packet %0d left on %0d/%0d, its head took %0d/%0d",
               previous_packet[port].id,
               out,
               out_lane,
               held_vc[port][lane].port,
               held_vc[port][lane].lane
               ));
        end
        if (previous_tail[port]) begin
          owner[out][out_lane] = None;
          held_vc[port][lane]  = '{None, None};
        end
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      int out;
      if (previous_valid[port] && matched[port] == 1 && previous_head[port] &&
          !previous_tail[port]) begin
        out = out_of[port];
        owner[out][xbar_sel[out].lane] = previous_packet[port].id;
        held_vc[port][previous_lane[port]] = '{out, int'(xbar_sel[out].lane)};
      end
    end
  endfunction

  // Grants, takes and recoveries of this cycle
  function automatic void check_grants();
    int grants;
    int drains;
    grants = 0;
    drains = 0;
    for (int port = 0; port < NumPorts; port++) begin
      if ($countones(grant[port]) > 1) begin
        fail($sformatf("input %0d has grants %b", port, grant[port]));
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (grant[port][lane]) begin
          grants++;
          if (!front[port][lane].valid || (front[port][lane].head && !front[port][lane].routed))
          begin
            fail($sformatf("grant to input %0d lane %0d, which does not request", port, lane));
          end
          if (draining[port][lane]) begin
            drains++;
            if (held_vc[port][lane].port == None) begin
              fail($sformatf("input %0d lane %0d drains without an output VC", port, lane));
            end else if (credit_take[held_vc[port][lane].port] != '0) begin
              fail($sformatf("drained flit of input %0d takes a credit", port));
            end
          end
        end
      end
    end
    for (int out = 0; out < NumPorts; out++) begin
      if ($countones(credit_take[out]) > 1) begin
        fail($sformatf("output %0d takes credits %b", out, credit_take[out]));
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (credit_take[out][lane] && count[out][lane] == 0) begin
          fail($sformatf("output %0d lane %0d takes a credit it does not have", out, lane));
        end
        if (credit_take[out][lane] && !live[out]) begin
          fail($sformatf("output %0d sends while it may not", out));
        end
      end
    end
    if (grants - drains != $countones(credit_take)) begin
      fail($sformatf("%0d grants, %0d of them drained, but %0d credit takes", grants, drains,
                     $countones(credit_take)));
    end
    drained_grants += drains;
  endfunction

  // Heads the detector counts: adaptive always, escape and control during a
  // change, each only on its own route lane
  function automatic bit blocked_head(int port, int lane);
    kz_vc_front_t value;
    value = front[port][lane];
    return value.valid && value.head && value.routed && !value.route.to_local &&
        int'(value.route.lane) == lane && (lane == LaneAdaptive || epoch_change);
  endfunction

  function automatic port_mask_t live_mask();
    port_mask_t mask;
    for (int out = 0; out < NumPorts; out++) begin
      mask[out] = live[out];
    end
    return mask;
  endfunction

  // A head that has not started and whose every candidate is down must go back
  // to route compute, unless its route is parked. A parked one goes back in the
  // cycle after a link came up or a bank was committed. One that holds a VC
  // on a down output must too, and the model sees a VC only once its head is
  // switched, so there it checks that some candidate is down. An adaptive route
  // that never had a live candidate holds no VC.
  function automatic void check_reroute();
    for (int port = 0; port < NumPorts; port++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        kz_vc_front_t value;
        bit shown;
        bit all_down;
        bit must;
        bit may;
        value = front[port][lane];
        shown = value.valid && value.head && value.routed && !started[port][lane];
        all_down = shown && !value.route.to_local && (value.route.ports & live_mask()) == '0;
        must = all_down && (!parked[port][lane] || rescan_now);
        may = must || (shown && (candidates(value.route) & ~live_mask()) != '0 &&
            (value.route.lane != LaneAdaptive || live_seen[port][lane]));
        if (must && !reroute[port][lane]) begin
          fail($sformatf("input %0d lane %0d: head with every output down not rerouted", port,
                         lane));
        end
        if (reroute[port][lane] && !may) begin
          fail($sformatf("input %0d lane %0d rerouted with its outputs up or without a VC", port,
                         lane));
        end
        if (reroute[port][lane] && grant[port][lane]) begin
          fail($sformatf("input %0d lane %0d rerouted and granted together", port, lane));
        end
        reroutes += int'(reroute[port][lane]);
      end
    end
  endfunction

  // Recovery on the adaptive lane, timeout on the others. A reroute goes first.
  function automatic void check_recovery();
    for (int port = 0; port < NumPorts; port++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        bit reached;
        bit expected;
        bit shown;
        // The compare is registered, so it uses last cycle's threshold
        reached = threshold != '0 && previous_threshold != '0 &&
            blocked_count[port][lane] >= int'(previous_threshold) && blocked_head(port, lane);
        expected = reached && !grant[port][lane] && !reroute[port][lane];
        shown = (lane == LaneAdaptive) ? recover[port][lane] : timeout[port][lane];
        if (shown != expected) begin
          fail($sformatf("input %0d lane %0d %s %0b, expected %0b (blocked %0d cycles)", port,
                         lane, (lane == LaneAdaptive) ? "recover" : "timeout", shown, expected,
                         blocked_count[port][lane]));
        end
        if (reached && grant[port][lane]) begin
          coincidences++;
        end
      end
      if (recover[port][LaneEscape] || recover[port][LaneControl]) begin
        fail($sformatf("input %0d recovers a lane other than adaptive", port));
      end
      if (timeout[port][LaneAdaptive]) begin
        fail($sformatf("input %0d times out its adaptive lane", port));
      end
      if ((recover[port] | timeout[port]) & grant[port]) begin
        fail($sformatf("input %0d released and granted together", port));
      end
      recoveries += int'(recover[port][LaneAdaptive]);
      timeouts += $countones(timeout[port]);
    end
  endfunction

  // Body flits with a credit on their VC surely request
  function automatic bit surely_requests(int port, int lane);
    vc_t vc;
    vc = held_vc[port][lane];
    return front[port][lane].valid && !front[port][lane].head && vc.port != None &&
        (draining[port][lane] || (live[vc.port] && count[vc.port][vc.lane] > 0));
  endfunction

  function automatic void check_priority();
    for (int port = 0; port < NumPorts; port++) begin
      bit possible_adaptive;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!grant[port][lane]) begin
          continue;
        end
        for (int other = 0; other < NumLanes; other++) begin
          if (priority_of(other) > priority_of(lane) && surely_requests(port, other)) begin
            if (lane != LaneAdaptive) begin
              fail($sformatf("input %0d granted lane %0d over lane %0d", port, lane, other));
            end else if (upper_wait[port] < FairnessCycles - 1) begin
              fail($sformatf(
                   "input %0d granted adaptive over lane %0d after %0d cycles",
                   port,
                   other,
                   upper_wait[port]
                   ));
            end else begin
              fairness_turns++;
            end
          end
        end
      end

      possible_adaptive = front[port][LaneAdaptive].valid &&
          (!front[port][LaneAdaptive].head || front[port][LaneAdaptive].routed);
      upper_wait[port] = (possible_adaptive && !grant[port][LaneAdaptive]) ?
          upper_wait[port] + 1 : 0;
      // A body flit that keeps its credit is granted within the bound
      if (surely_requests(port, LaneAdaptive) && !grant[port][LaneAdaptive]) begin
        firm_wait[port]++;
        if (firm_wait[port] >= FirmAdaptiveBound) begin
          fail($sformatf("input %0d adaptive body not granted in %0d cycles", port,
                         firm_wait[port]));
        end
      end else begin
        firm_wait[port] = 0;
      end
      if (surely_requests(
          port, LaneAdaptive
        ) && grant[port] != '0 && !grant[port][LaneAdaptive]) begin
        lower_wait[port]++;
        if (lower_wait[port] >= FairnessCycles) begin
          fail($sformatf(
               "input %0d adaptive passed over %0d cycles in a row", port, lower_wait[port]));
        end
      end else begin
        lower_wait[port] = 0;
      end
    end
  endfunction

  // Model moves to the next cycle
  function automatic void advance();
    for (int port = 0; port < NumPorts; port++) begin
      previous_valid[port] = grant[port] != '0;
      previous_live[port]  = live[port];
      previous_drain[port] = 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (grant[port][lane]) begin
          previous_drain[port]  = draining[port][lane];
          previous_lane[port]   = lane;
          previous_packet[port] = queue[port][lane][0];
          previous_head[port]   = front[port][lane].head;
          previous_tail[port]   = front[port][lane].tail;
        end
      end
    end
    previous_take = credit_take;
    previous_threshold = threshold;
    rescan_now = commit || ((out_live & ~live_before) != '0);
    live_before = out_live;

    // Blocked counters
    for (int port = 0; port < NumPorts; port++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (blocked_head(port, lane) && !grant[port][lane] && !recover[port][lane] &&
            !timeout[port][lane] && !reroute[port][lane]) begin
          blocked_count[port][lane] = (blocked_count[port][lane] < MaxCount) ?
              blocked_count[port][lane] + 1 : MaxCount;
        end else begin
          blocked_count[port][lane] = 0;
        end
      end
    end

    // Shown heads that ever had a live candidate, the only ones that can hold a VC
    for (int port = 0; port < NumPorts; port++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        kz_vc_front_t value;
        value = front[port][lane];
        if (value.valid && value.head && value.routed && !grant[port][lane] &&
            !recover[port][lane] && !reroute[port][lane] && !timeout[port][lane]) begin
          live_seen[port][lane] = live_seen[port][lane] ||
              (candidates(value.route) & live_mask()) != '0;
        end else begin
          live_seen[port][lane] = 1'b0;
        end
      end
    end

    // Drain latch: a started packet whose output is down, until its tail
    for (int port = 0; port < NumPorts; port++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        bit cut;
        cut = started[port][lane] && held_vc[port][lane].port != None &&
            !live[held_vc[port][lane].port];
        if (grant[port][lane] && front[port][lane].tail) begin
          started[port][lane]  = 1'b0;
          draining[port][lane] = 1'b0;
        end else begin
          draining[port][lane] = draining[port][lane] || cut;
          started[port][lane]  = started[port][lane] || grant[port][lane];
        end
      end
    end

    // Fronts move on grants, recovered heads wait for a new route
    for (int port = 0; port < NumPorts; port++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (grant[port][lane]) begin
          granted_flits++;
          if (front[port][lane].tail) begin
            void'(queue[port][lane].pop_front());
            flit_index[port][lane] = 0;
          end else begin
            flit_index[port][lane]++;
          end
        end
        if (recover[port][lane]) begin
          queue[port][lane][0].route = escape_route(LaneEscape);
          queue[port][lane][0].parked = 1'b0;
          queue[port][lane][0].ready_cycle = cycle + 1 + rng.range(1, 3);
        end
        if (reroute[port][lane]) begin
          queue[port][lane][0].route = route_again(lane, queue[port][lane][0].route);
          queue[port][lane][0].parked = parked_of(queue[port][lane][0].route);
          queue[port][lane][0].ready_cycle = cycle + 1 + rng.range(1, 3);
        end
        if (timeout[port][lane]) begin
          queue[port][lane][0].route = timeout_route(queue[port][lane][0].route);
          queue[port][lane][0].parked = 1'b0;
          queue[port][lane][0].ready_cycle = cycle + 1 + rng.range(1, 3);
        end
        body_gap[port][lane] = rng.chance(gap_percent);
      end
    end

    // Credits
    for (int out = 0; out < NumPorts; out++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (credit_take[out][lane]) begin
          count[out][lane]--;
          if (live[out]) begin
            returns[out][lane].push_back(cycle + rng.range(return_min, return_max));
          end
        end
        if (returns[out][lane].size() != 0 && returns[out][lane][0] <= cycle) begin
          void'(returns[out][lane].pop_front());
          count[out][lane]++;
        end
      end
    end

    // Link changes. Credits come back before the port may send, as they do
    // while the receive side is live and the send side still settles.
    for (int out = 1; out < NumPorts; out++) begin
      if (live_delay[out] != 0) begin
        live_delay[out]--;
        live[out] = live_delay[out] == 0;
      end else if (int'(rng.next() % 1000) < toggle_permille) begin
        bit up;
        up = !live[out] && count[out][LaneAdaptive] == 0;
        live[out] = 1'b0;
        if (up) begin
          live_delay[out] = rng.range(1, 16);
        end
        for (int lane = 0; lane < NumLanes; lane++) begin
          returns[out][lane].delete();
          count[out][lane] = 0;
        end
        if (up) begin
          refill(out);
        end
      end
    end

    seen_grant = grant;
    seen_recover = recover;
    seen_take = credit_take;
    seen_reroute = reroute;
    seen_timeout = timeout;
    for (int out = 0; out < NumPorts; out++) begin
      seen_drain[out] = xbar_sel[out].valid && xbar_sel[out].drain;
    end
    if (change_permille != 0 && int'(rng.next() % 1000) < change_permille) begin
      change_setting = !change_setting;
    end
    commit_setting = commit_permille != 0 && int'(rng.next() % 1000) < commit_permille;
    cycle++;
    if (arrivals_on) begin
      random_arrivals();
    end
  endfunction

  task automatic run_cycle();
    @(negedge clk);
    drive_inputs();
    #4;
    check_selection();
    check_grants();
    check_reroute();
    check_recovery();
    check_priority();
    if (trace) begin
      $display("trace %0d grant %h recover %h reroute %h timeout %h take %h live %b change %b",
               cycle, grant, recover, reroute, timeout, credit_take, out_live, epoch_change);
    end
    advance();
  endtask

  // Counters leave reset at zero and every port advertises its buffers again
  task automatic reset_dut();
    rst_n = 1'b0;
    clear_model();
    drive_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int out = 0; out < NumPorts; out++) begin
      refill(out);
    end
    repeat (MaxDepth + 1) run_cycle();
  endtask

  function automatic void quiet_settings();
    arrivals_on = 1'b0;
    change_setting = 1'b0;
    change_permille = 0;
    commit_setting = 1'b0;
    commit_permille = 0;
    gap_percent = 0;
    toggle_permille = 0;
    return_min = 1;
    return_max = 1;
  endfunction

  function automatic bit model_empty();
    for (int port = 0; port < NumPorts; port++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (queue[port][lane].size() != 0 || owner[port][lane] != None) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Random traffic on one seed, then a drain with every link up
  task automatic random_phase(int seed, int new_threshold, int arrivals, int toggles,
                              int changes);
    int start_flits;
    rng = new(seed);
    reset_dut();
    change_permille = changes;
    commit_permille = changes;
    threshold_setting = threshold_t'(new_threshold);
    arrivals_on = 1'b1;
    arrival_percent = arrivals;
    gap_percent = 10;
    toggle_permille = toggles;
    return_min = 2;
    return_max = 24;
    max_queue = 4;
    start_flits = granted_flits;
    recoveries = 0;
    reroutes = 0;
    timeouts = 0;
    drained_grants = 0;
    coincidences = 0;
    fairness_turns = 0;
    repeat (RandomCycles) run_cycle();

    arrivals_on = 1'b0;
    toggle_permille = 0;
    change_permille = 0;
    change_setting = 1'b0;
    commit_permille = 0;
    commit_setting = 1'b0;
    gap_percent = 0;
    if (threshold_setting == '0) begin
      threshold_setting = threshold_t'(16);
    end
    for (int out = 1; out < NumPorts; out++) begin
      if (!live[out]) begin
        live[out] = 1'b1;
        live_delay[out] = 0;
        refill(out);
      end
    end
    for (int i = 0; i < DrainCycles && !model_empty(); i++) begin
      run_cycle();
    end
    run_cycle();
    if (!model_empty()) begin
      fail($sformatf("seed %0d: traffic did not drain", seed));
    end
    $display(
      "seed %0d: threshold %0d, %0d flits, %0d recoveries, %0d grants at the threshold, %0d adaptive turns",
      seed, new_threshold, granted_flits - start_flits, recoveries, coincidences, fairness_turns);
    $display("seed %0d: %0d reroutes, %0d timeouts, %0d drained flits", seed, reroutes, timeouts,
             drained_grants);
    if (toggles != 0 && (reroutes == 0 || drained_grants == 0)) begin
      fail($sformatf("seed %0d: link drops made no reroute or drain", seed));
    end
    if (changes != 0 && new_threshold != 0 && timeouts == 0) begin
      fail($sformatf("seed %0d: no timeout during changes", seed));
    end
  endtask

  function automatic kz_route_t adaptive_to(port_mask_t ports);
    kz_route_t route;
    route = '0;
    route.lane = LaneAdaptive;
    route.ports = ports;
    return route;
  endfunction

  function automatic kz_route_t escape_to(port_mask_t ports);
    kz_route_t route;
    route = '0;
    route.lane = LaneEscape;
    route.ports = ports;
    route.stamp = 1'b1;
    route.epoch = epoch_t'(3);
    return route;
  endfunction

  // Back-to-back packets on one VC move one flit a cycle
  task automatic test_streaming();
    int first;
    int last;
    int flits;
    rng = new(101);
    reset_dut();
    quiet_settings();
    threshold_setting = threshold_t'(0);
    for (int i = 0; i < 24; i++) begin
      push_packet(1, LaneAdaptive, 1, adaptive_to(port_mask_t'(1 << 3)), 0);
    end
    first = None;
    last  = None;
    for (int i = 0; i < 40; i++) begin
      run_cycle();
      if (seen_grant[1][LaneAdaptive]) begin
        if (first == None) begin
          first = cycle;
        end
        last = cycle;
      end
    end
    if (first == None || last - first != 23) begin
      fail($sformatf("24 one-flit packets took %0d cycles", last - first + 1));
    end

    // Mixed lengths on all seven inputs at once, each to its own output
    reset_dut();
    quiet_settings();
    flits = 0;
    for (int port = 0; port < NumPorts; port++) begin
      for (int i = 0; i < 12; i++) begin
        int length;
        length = (i % 3 == 0) ? 3 : 1;
        flits += length;
        push_packet(port, LaneAdaptive, length, adaptive_to(
                    port_mask_t'(1 << ((port + 1) % NumPorts))), 0);
      end
    end
    first = cycle;
    for (int i = 0; i < 40 && !model_empty(); i++) begin
      run_cycle();
      for (int port = 0; port < NumPorts; port++) begin
        if (queue[port][LaneAdaptive].size() != 0 && !seen_grant[port][LaneAdaptive]) begin
          fail($sformatf("input %0d idle for a cycle while streaming", port));
        end
      end
    end
    if (cycle - first != flits / NumPorts) begin
      fail($sformatf("seven streams of %0d flits took %0d cycles", flits / NumPorts, cycle - first
           ));
    end
  endtask

  // An adaptive head wins its output VC but loses the input stage to an escape
  // stream on its own port. It must win the switch in the cycle its counter
  // reaches the threshold and leave on the VC it holds, with no recovery.
  task automatic coincidence_case(int escape_packets, int new_threshold, int expected);
    int head_cycle;
    rng = new(102);
    reset_dut();
    quiet_settings();
    threshold_setting = threshold_t'(new_threshold);

    for (int i = 0; i < escape_packets; i++) begin
      push_packet(1, LaneEscape, 9, escape_to(port_mask_t'(1 << 2)), 0);
    end
    run_cycle();
    if (!seen_grant[1][LaneEscape]) begin
      fail("escape stream did not start");
    end

    push_packet(1, LaneAdaptive, 3, adaptive_to(port_mask_t'(1 << 3)), 0);
    head_cycle = None;
    for (int i = 0; i < 24; i++) begin
      run_cycle();
      if (seen_recover[1][LaneAdaptive]) begin
        fail("head recovered in the cycle it won the switch");
      end
      if (seen_grant[1][LaneAdaptive] && head_cycle == None) begin
        head_cycle = i;
        if (seen_take[3] != 3'b001) begin
          fail("head did not leave on output 3 adaptive");
        end
      end
    end
    if (head_cycle != expected) begin
      fail($sformatf("held head left after %0d cycles, expected %0d", head_cycle, expected));
    end
    for (int i = 0; i < 400 && !model_empty(); i++) begin
      run_cycle();
    end
    if (!model_empty()) begin
      fail("packets left after the coincidence test");
    end
  endtask

  task automatic test_threshold_with_grant();
    // The escape packet ends, so the head goes after eight cycles
    coincidence_case(1, 8, 8);
    // The escape lane keeps streaming, the head goes on its fairness turn
    coincidence_case(4, FairnessCycles - 1, FairnessCycles - 1);
  endtask

  // The same head with no grant at its threshold is recovered and frees its VC
  task automatic test_recovery_release();
    int recover_cycle;
    int other_cycle;
    rng = new(103);
    reset_dut();
    quiet_settings();
    threshold_setting = threshold_t'(4);

    push_packet(1, LaneEscape, 9, escape_to(port_mask_t'(1 << 2)), 0);
    run_cycle();
    push_packet(1, LaneAdaptive, 3, adaptive_to(port_mask_t'(1 << 3)), 0);
    recover_cycle = None;
    other_cycle   = None;
    for (int i = 0; i < 20; i++) begin
      run_cycle();
      if (seen_recover[1][LaneAdaptive]) begin
        recover_cycle = i;
        // This head can only win output 3 adaptive if the recovery freed it
        push_packet(4, LaneAdaptive, 2, adaptive_to(port_mask_t'(1 << 3)), 0);
      end
      if (seen_grant[4][LaneAdaptive] && other_cycle == None) begin
        other_cycle = i;
        if (seen_take[3] != 3'b001) begin
          fail("second head did not take output 3 adaptive");
        end
      end
      if (recover_cycle == None && seen_grant[1][LaneAdaptive]) begin
        fail("blocked head granted before its recovery");
      end
    end
    if (recover_cycle != 4) begin
      fail($sformatf("recovery after %0d blocked cycles, expected 4", recover_cycle));
    end
    if (other_cycle != 5) begin
      fail($sformatf("freed VC taken %0d cycles in, expected 5", other_cycle));
    end
    for (int i = 0; i < 40 && !model_empty(); i++) begin
      run_cycle();
    end
    if (!model_empty()) begin
      fail("recovered packet did not leave on the escape lane");
    end
  endtask

  // An adaptive packet holds output 3 while its own input streams escape flits
  // to output 2, input 0 streams escape flits to output 3 and input 2 sends
  // control flits there. Each of its body flits must be granted within the
  // bound in every phase of the others, because its turn is kept until the
  // output's round-robin reaches it.
  task automatic test_firm_adaptive_bound();
    int longest;
    longest = 0;
    for (int shift = 0; shift < 4; shift++) begin
      int last;
      int flits;
      rng = new(110 + shift);
      reset_dut();
      quiet_settings();
      threshold_setting = threshold_t'(0);
      for (int i = 0; i < 24; i++) begin
        push_packet(1, LaneEscape, 9, escape_to(port_mask_t'(1 << 2)), 0);
        push_packet(0, LaneEscape, 9, escape_to(port_mask_t'(1 << 3)), 0);
      end
      repeat (shift + 2) run_cycle();
      push_packet(1, LaneAdaptive, 9, adaptive_to(port_mask_t'(1 << 3)), 0);
      last = None;
      flits = 0;
      for (int i = 0; i < 400 && flits < 9; i++) begin
        if (queue[2][LaneControl].size() < 2) begin
          kz_route_t route;
          route = escape_to(port_mask_t'(1 << 3));
          route.lane = LaneControl;
          push_packet(2, LaneControl, 1, route, 0);
        end
        run_cycle();
        if (seen_grant[1][LaneAdaptive]) begin
          if (last != None && cycle - last > longest) begin
            longest = cycle - last;
          end
          last = cycle;
          flits++;
        end
      end
      if (flits != 9) begin
        fail($sformatf("phase %0d: %0d of 9 adaptive flits granted in 400 cycles", shift, flits));
      end
    end
    $display("firm adaptive: longest gap between flits %0d cycles, bound %0d", longest,
             FirmAdaptiveBound);
    if (longest > FirmAdaptiveBound) begin
      fail($sformatf("adaptive flits %0d cycles apart, bound %0d", longest, FirmAdaptiveBound));
    end
  endtask

  // Escape streams on one input, adaptive still moves every 16 cycles
  task automatic test_fairness();
    int last_adaptive;
    int adaptive_grants;
    int control_pending;
    rng = new(104);
    reset_dut();
    quiet_settings();
    threshold_setting = threshold_t'(0);
    for (int i = 0; i < 30; i++) begin
      push_packet(1, LaneEscape, 9, escape_to(port_mask_t'(1 << 2)), 0);
    end
    for (int i = 0; i < 3; i++) begin
      push_packet(1, LaneAdaptive, 9, adaptive_to(port_mask_t'(1 << 3)), 0);
    end
    last_adaptive   = cycle;
    adaptive_grants = 0;
    for (int i = 0; i < 240; i++) begin
      control_pending = queue[1][LaneControl].size();
      run_cycle();
      // Only the adaptive turn may delay a control flit
      if (control_pending != 0 && !seen_grant[1][LaneControl] && !seen_grant[1][LaneAdaptive]) begin
        fail("control flit passed over");
      end
      if (seen_grant[1][LaneAdaptive]) begin
        if (cycle - last_adaptive > FairnessCycles) begin
          fail($sformatf("adaptive waited %0d cycles", cycle - last_adaptive));
        end
        last_adaptive = cycle;
        adaptive_grants++;
      end else if (!seen_grant[1][LaneEscape] && !seen_grant[1][LaneControl]) begin
        fail("input 1 idle while its escape lane streams");
      end
      if (i % 50 == 7) begin
        kz_route_t route;
        route = escape_to(port_mask_t'(1 << 4));
        route.lane = LaneControl;
        push_packet(1, LaneControl, 1, route, 0);
      end
    end
    if (adaptive_grants < 240 / FairnessCycles - 1) begin
      fail($sformatf("adaptive granted %0d times in 240 cycles", adaptive_grants));
    end
  endtask

  // The output choice prefers the most credits among live free outputs
  task automatic check_choice(int expected, string label);
    int chosen;
    chosen = None;
    for (int i = 0; i < 4 && chosen == None; i++) begin
      run_cycle();
      if (seen_grant[1][LaneAdaptive]) begin
        for (int out = 0; out < NumPorts; out++) begin
          if (seen_take[out][LaneAdaptive]) begin
            chosen = out;
          end
        end
      end
    end
    if (chosen != expected) begin
      fail($sformatf("%s: head sent to output %0d, expected %0d", label, chosen, expected));
    end
  endtask

  task automatic test_credit_choice();
    rng = new(105);
    reset_dut();
    quiet_settings();
    return_min = 1000;
    return_max = 1000;
    threshold_setting = threshold_t'(0);
    count[1][LaneAdaptive] = 5;
    count[2][LaneAdaptive] = 12;
    count[3][LaneAdaptive] = 7;
    repeat (2) run_cycle();
    push_packet(1, LaneAdaptive, 1, adaptive_to(7'b000_1110), 0);
    check_choice(2, "most credits");

    live[2] = 1'b0;
    count[2][LaneAdaptive] = 0;
    repeat (2) run_cycle();
    push_packet(1, LaneAdaptive, 1, adaptive_to(7'b000_1110), 0);
    check_choice(3, "most credits among live outputs");

    // Output 3 adaptive held by a packet whose body has not arrived
    push_packet(5, LaneAdaptive, 2, adaptive_to(port_mask_t'(1 << 3)), 0);
    run_cycle();
    if (!seen_grant[5][LaneAdaptive] || !seen_take[3][LaneAdaptive]) begin
      fail("holder packet did not start");
    end
    body_gap[5][LaneAdaptive] = 1'b1;
    gap_percent = 100;
    count[1][LaneAdaptive] = 2;
    repeat (2) run_cycle();
    push_packet(1, LaneAdaptive, 1, adaptive_to(7'b000_1110), 0);
    check_choice(1, "most credits among free output VCs");
    gap_percent = 0;
    for (int i = 0; i < 4; i++) begin
      run_cycle();
    end
    live[2] = 1'b1;
    refill(2);
  endtask

  // Links in the directed tests
  function automatic void link_down(int out);
    live[out] = 1'b0;
    live_delay[out] = 0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      returns[out][lane].delete();
      count[out][lane] = 0;
    end
  endfunction

  function automatic void link_back(int out);
    live[out] = 1'b1;
    live_delay[out] = 0;
    refill(out);
  endfunction

  function automatic int drained_at(int out);
    return int'(seen_drain[out]);
  endfunction

  // A five-flit packet loses its output one or two cycles after its head won
  // the switch (head in the crossbar stage, or in the output register). The
  // drain starts in the cycle after the drop and the body goes without credits.
  task automatic drop_after_head(int delay);
    int head_cycle;
    int drop_cycle;
    int first_drain;
    int drained;
    rng = new(110 + delay);
    reset_dut();
    quiet_settings();
    threshold_setting = threshold_t'(0);
    push_packet(1, LaneAdaptive, 5, adaptive_to(port_mask_t'(1 << 3)), 0);
    head_cycle = None;
    for (int i = 0; i < 4 && head_cycle == None; i++) begin
      run_cycle();
      if (seen_grant[1][LaneAdaptive]) begin
        head_cycle = cycle - 1;
      end
    end
    if (head_cycle == None) begin
      fail("head did not start");
    end
    repeat (delay - 1) run_cycle();
    link_down(3);
    drop_cycle = cycle;
    first_drain = None;
    drained = 0;
    for (int i = 0; i < 20; i++) begin
      run_cycle();
      if (seen_grant[1][LaneAdaptive]) begin
        if (first_drain == None) begin
          first_drain = cycle - 1;
        end
        if (seen_take != '0) begin
          fail("drained flit took a credit");
        end
      end
      drained += drained_at(3);
    end
    if (first_drain != drop_cycle + 1) begin
      fail($sformatf("drop %0d cycles after the head: drain began %0d cycles after the drop",
                     delay, first_drain - drop_cycle));
    end
    if (drained != 4 - (delay - 1)) begin
      fail($sformatf("drop %0d cycles after the head: %0d flits drained, expected %0d", delay,
                     drained, 4 - (delay - 1)));
    end
    if (!model_empty()) begin
      fail("drained packet still holds its VC");
    end
    link_back(3);
    push_packet(2, LaneAdaptive, 2, adaptive_to(port_mask_t'(1 << 3)), 0);
    for (int i = 0; i < 10 && !model_empty(); i++) begin
      run_cycle();
    end
    if (!model_empty()) begin
      fail("output VC not free after the drain");
    end
  endtask

  task automatic test_drop_after_head();
    drop_after_head(1);
    drop_after_head(2);
  endtask

  // A head holds output 3 (more credits than output 4) but loses the input
  // stage to an escape stream. Output 3 drops: the head is rerouted in the
  // drop cycle although output 4 is up, and output 3's VC is free again.
  task automatic test_drop_allocated();
    int reroute_cycle;
    int drop_cycle;
    bit other_left;
    rng = new(120);
    reset_dut();
    quiet_settings();
    return_min = 2;
    return_max = 4;
    threshold_setting = threshold_t'(0);
    count[4][LaneAdaptive] = 5;
    for (int i = 0; i < 3; i++) begin
      push_packet(1, LaneEscape, 9, escape_to(port_mask_t'(1 << 2)), 0);
    end
    repeat (2) run_cycle();
    push_packet(1, LaneAdaptive, 3, adaptive_to(port_mask_t'(3 << 3)), 0);
    repeat (4) run_cycle();
    if (seen_grant[1][LaneAdaptive] || flit_index[1][LaneAdaptive] != 0) begin
      fail("adaptive head left before the drop");
    end
    link_down(3);
    drop_cycle = cycle;
    reroute_cycle = None;
    for (int i = 0; i < 6; i++) begin
      run_cycle();
      if (seen_reroute[1][LaneAdaptive] && reroute_cycle == None) begin
        reroute_cycle = cycle - 1;
        queue[1][LaneAdaptive][0].route = adaptive_to(port_mask_t'(1 << 4));
        queue[1][LaneAdaptive][0].parked = 1'b0;
      end
    end
    if (reroute_cycle != drop_cycle) begin
      fail($sformatf("allocated head rerouted %0d cycles after the drop", reroute_cycle -
                     drop_cycle));
    end

    // Output 3 back: a head from input 5 takes its adaptive VC at once
    link_back(3);
    run_cycle();
    push_packet(5, LaneAdaptive, 1, adaptive_to(port_mask_t'(1 << 3)), 0);
    other_left = 1'b0;
    for (int i = 0; i < 4; i++) begin
      run_cycle();
      other_left |= seen_grant[5][LaneAdaptive] && seen_take[3][LaneAdaptive];
    end
    if (!other_left) begin
      fail("output 3 adaptive VC not freed by the reroute");
    end
    for (int i = 0; i < 200 && !model_empty(); i++) begin
      run_cycle();
    end
    if (!model_empty()) begin
      fail("packets left after the reroute test");
    end
  endtask

  // The link drops in mid-packet and comes back with credits while the body
  // still waits upstream. The rest of the packet is drained all the same, and
  // another head waits for the tail before it takes the VC.
  task automatic test_flap_during_drain();
    int drained;
    int other_cycle;
    int tail_cycle;
    rng = new(130);
    reset_dut();
    quiet_settings();
    threshold_setting = threshold_t'(0);
    push_packet(1, LaneAdaptive, 9, adaptive_to(port_mask_t'(1 << 3)), 0);
    for (int i = 0; i < 4; i++) begin
      run_cycle();
    end
    if (flit_index[1][LaneAdaptive] == 0) begin
      fail("packet did not start");
    end
    gap_percent = 100;
    body_gap[1][LaneAdaptive] = 1'b1;
    run_cycle();
    link_down(3);
    repeat (3) run_cycle();
    link_back(3);
    push_packet(5, LaneAdaptive, 1, adaptive_to(port_mask_t'(1 << 3)), 0);
    repeat (MaxDepth + 4) run_cycle();
    if (seen_grant[5][LaneAdaptive]) begin
      fail("second head took the VC of a draining packet");
    end
    gap_percent = 0;
    drained = 0;
    other_cycle = None;
    tail_cycle = None;
    for (int i = 0; i < 30; i++) begin
      run_cycle();
      drained += drained_at(3);
      if (seen_grant[1][LaneAdaptive] && seen_take != '0) begin
        fail("flit of the draining packet took a credit after the link came back");
      end
      if (seen_grant[1][LaneAdaptive] && queue[1][LaneAdaptive].size() == 0 &&
          tail_cycle == None) begin
        tail_cycle = cycle;
      end
      if (seen_grant[5][LaneAdaptive] && other_cycle == None) begin
        other_cycle = cycle;
      end
    end
    if (drained == 0 || tail_cycle == None || other_cycle == None || other_cycle < tail_cycle)
    begin
      fail($sformatf("flap: %0d drained, tail in %0d, next head in %0d", drained, tail_cycle,
                     other_cycle));
    end
    if (!model_empty()) begin
      fail("packets left after the flap test");
    end
  endtask

  // An escape head and a control head wait without credits. Outside a change
  // they never time out, during one they time out after the threshold. A
  // recovered head on the adaptive lane does neither.
  task automatic test_timeout_in_change();
    int timeout_cycle[NumLanes];
    int change_cycle;
    kz_route_t route;
    rng = new(140);
    reset_dut();
    quiet_settings();
    return_min = 1000;
    return_max = 1000;
    threshold_setting = threshold_t'(6);
    link_down(4);
    run_cycle();
    live[4] = 1'b1;
    run_cycle();
    push_packet(2, LaneEscape, 3, escape_to(port_mask_t'(1 << 4)), 0);
    route = escape_to(port_mask_t'(1 << 4));
    route.lane = LaneControl;
    push_packet(2, LaneControl, 1, route, 0);
    push_packet(3, LaneAdaptive, 2, escape_to(port_mask_t'(1 << 4)), 0);
    for (int i = 0; i < 40; i++) begin
      run_cycle();
      if (seen_timeout != '0 || seen_recover != '0) begin
        fail("head released outside a change");
      end
    end
    change_setting = 1'b1;
    change_cycle = cycle;
    timeout_cycle = '{None, None, None};
    for (int i = 0; i < 20; i++) begin
      run_cycle();
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (seen_timeout[2][lane] && timeout_cycle[lane] == None) begin
          timeout_cycle[lane] = cycle - 1;
        end
      end
      if (seen_timeout[3] != '0 || seen_recover[3] != '0) begin
        fail("recovered head released again");
      end
    end
    for (int lane = LaneEscape; lane <= LaneControl; lane++) begin
      if (timeout_cycle[lane] != change_cycle + 6) begin
        fail($sformatf("lane %0d timed out %0d cycles into the change, expected 6", lane,
                       timeout_cycle[lane] - change_cycle));
      end
    end
    change_setting = 1'b0;
    return_min = 1;
    return_max = 4;
    refill(4);
    for (int i = 0; i < 100 && !model_empty(); i++) begin
      run_cycle();
    end
    if (!model_empty()) begin
      fail("packets left after the timeout test");
    end
  endtask

  // Every link is down for a while after enable. An adaptive head routed while
  // its outputs are all down is parked, waits and leaves as soon as one comes
  // up. Left down, it is recovered at the threshold, and so is one with no
  // output at all. An escape head with every output down goes back to route
  // compute at once.
  task automatic test_dead_adaptive_waits();
    int recover_cycle[NumPorts];
    int reroute_cycle;
    bit left;
    kz_route_t eject;
    rng = new(150);
    reset_dut();
    quiet_settings();
    return_min = 1;
    return_max = 4;
    threshold_setting = threshold_t'(10);
    for (int out = 1; out < NumPorts; out++) begin
      link_down(out);
    end
    run_cycle();

    push_packet(1, LaneAdaptive, 3, adaptive_to(port_mask_t'(3 << 3)), 0);
    repeat (6) begin
      run_cycle();
      if (seen_grant[1] != '0 || seen_reroute[1] != '0 || seen_recover[1] != '0) begin
        fail("adaptive head with its outputs down did not wait");
      end
    end
    link_back(4);
    left = 1'b0;
    for (int i = 0; i < 12; i++) begin
      run_cycle();
      if (seen_reroute[1] != '0 || seen_recover[1] != '0) begin
        fail("waiting adaptive head released after its output came up");
      end
      left |= seen_grant[1][LaneAdaptive] && seen_take[4][LaneAdaptive];
    end
    if (!left || !model_empty()) begin
      fail("waiting adaptive head did not leave on the output that came up");
    end
    link_down(4);
    run_cycle();

    eject = escape_to(port_mask_t'(1 << PortLocal));
    eject.to_local = 1'b1;
    eject.eject = 1'b1;
    eject.eject_cause = EjectLostPath;
    push_packet(2, LaneAdaptive, 2, adaptive_to(port_mask_t'(1 << 5)), 0);
    push_packet(3, LaneAdaptive, 1, adaptive_to('0), 0);
    push_packet(5, LaneEscape, 2, escape_to(port_mask_t'(1 << 6)), 0);
    recover_cycle = '{None, None, None, None, None, None, None};
    reroute_cycle = None;
    for (int i = 0; i < 14; i++) begin
      run_cycle();
      for (int port = 2; port <= 3; port++) begin
        if (seen_recover[port][LaneAdaptive] && recover_cycle[port] == None) begin
          recover_cycle[port] = i;
        end
        if (seen_reroute[port][LaneAdaptive] && recover_cycle[port] == None) begin
          fail($sformatf("input %0d adaptive head rerouted before its recovery", port));
        end
      end
      // The lookup of a head with no live legal output ejects it
      if (seen_reroute[5][LaneEscape]) begin
        if (reroute_cycle == None) begin
          reroute_cycle = i;
        end
        queue[5][LaneEscape][0].route = eject;
        queue[5][LaneEscape][0].parked = 1'b0;
      end
    end
    for (int port = 2; port <= 3; port++) begin
      if (recover_cycle[port] != 10) begin
        fail($sformatf("input %0d recovered after %0d cycles with every output down, expected 10",
                       port, recover_cycle[port]));
      end
    end
    if (reroute_cycle != 0) begin
      fail($sformatf("escape head with every output down rerouted after %0d cycles",
                     reroute_cycle));
    end

    for (int out = 1; out < NumPorts; out++) begin
      link_back(out);
    end
    for (int i = 0; i < 200 && !model_empty(); i++) begin
      run_cycle();
    end
    if (!model_empty()) begin
      fail("packets left after the dead-output test");
    end
  endtask

  // A head waiting for the credits of output 3 goes back to route compute in
  // the cycle output 3 drops, because none of its ports is live any more, and
  // leaves on output 4 long before its threshold. A head that still has output
  // 4 in its set keeps waiting for it. A parked head is not handed back when
  // its output comes up and drops again before it could leave.
  task automatic test_dead_adaptive_handback();
    localparam int Threshold = 20;
    int drop_cycle;
    int reroute_cycle;
    int leave_cycle;
    bit left;
    rng = new(160);
    reset_dut();
    quiet_settings();
    return_min = 1;
    return_max = 4;
    threshold_setting = threshold_t'(Threshold);

    // Output 3 up again, its credits not back yet
    link_down(3);
    run_cycle();
    live[3] = 1'b1;
    push_packet(1, LaneAdaptive, 3, adaptive_to(port_mask_t'(1 << 3)), 0);
    repeat (5) begin
      run_cycle();
      if (seen_grant[1] != '0 || seen_reroute[1] != '0 || seen_recover[1] != '0) begin
        fail("head without a credit did not wait");
      end
    end
    link_down(3);
    drop_cycle = cycle;
    reroute_cycle = None;
    leave_cycle = None;
    for (int i = 0; i < Threshold && leave_cycle == None; i++) begin
      run_cycle();
      if (seen_recover[1][LaneAdaptive]) begin
        fail("head on a dead output recovered instead of handed back");
      end
      if (seen_reroute[1][LaneAdaptive] && reroute_cycle == None) begin
        reroute_cycle = cycle - 1;
        queue[1][LaneAdaptive][0].route = adaptive_to(port_mask_t'(1 << 4));
        queue[1][LaneAdaptive][0].parked = 1'b0;
      end
      if (seen_grant[1][LaneAdaptive] && seen_take[4][LaneAdaptive]) begin
        leave_cycle = cycle - 1;
      end
    end
    $display("adaptive head on a dead output: handed back %0d and left %0d cycles after the drop",
             reroute_cycle - drop_cycle, leave_cycle - drop_cycle);
    if (reroute_cycle != drop_cycle) begin
      fail($sformatf("head on a dead output handed back %0d cycles after the drop",
                     reroute_cycle - drop_cycle));
    end
    if (leave_cycle == None || leave_cycle - drop_cycle > 6) begin
      fail("head handed back did not leave on the live output");
    end
    for (int i = 0; i < 20 && !model_empty(); i++) begin
      run_cycle();
    end

    // Output 4 still in the set
    for (int out = 3; out <= 4; out++) begin
      link_down(out);
    end
    run_cycle();
    live[3] = 1'b1;
    live[4] = 1'b1;
    push_packet(2, LaneAdaptive, 2, adaptive_to(port_mask_t'(3 << 3)), 0);
    repeat (4) run_cycle();
    link_down(3);
    repeat (8) begin
      run_cycle();
      if (seen_reroute[2] != '0 || seen_grant[2] != '0) begin
        fail("head with a live output left in its set did not keep waiting");
      end
    end
    returns[4][LaneAdaptive].push_back(cycle);
    left = 1'b0;
    for (int i = 0; i < 6; i++) begin
      run_cycle();
      left |= seen_grant[2][LaneAdaptive] && seen_take[4][LaneAdaptive];
      if (seen_reroute[2] != '0) begin
        fail("head with a live output left in its set handed back");
      end
    end
    if (!left) begin
      fail("head did not leave on the output left in its set");
    end
    for (int i = 0; i < 20 && !model_empty(); i++) begin
      run_cycle();
    end

    // Parked on output 3, which comes up without a credit and drops again
    push_packet(3, LaneAdaptive, 1, adaptive_to(port_mask_t'(1 << 3)), 0);
    if (!queue[3][LaneAdaptive][0].parked) begin
      fail("test setup: head not parked");
    end
    repeat (3) run_cycle();
    live[3] = 1'b1;
    repeat (3) run_cycle();
    link_down(3);
    left = 1'b0;
    for (int i = 0; i < Threshold && !left; i++) begin
      run_cycle();
      if (seen_reroute[3] != '0) begin
        fail("parked head handed back");
      end
      left = seen_recover[3][LaneAdaptive];
    end
    if (!left) begin
      fail("parked head not recovered at the threshold");
    end

    for (int out = 1; out < NumPorts; out++) begin
      link_back(out);
    end
    for (int i = 0; i < 200 && !model_empty(); i++) begin
      run_cycle();
    end
    if (!model_empty()) begin
      fail("packets left after the handback test");
    end
  endtask

  // Heads for the local port are never counted as blocked. The egress
  // credits run out first, then a local head waits far past its threshold.
  task automatic test_local_not_counted();
    kz_route_t route;
    int waited;
    rng = new(106);
    reset_dut();
    quiet_settings();
    return_min = 60;
    return_max = 60;
    threshold_setting = threshold_t'(2);
    route = adaptive_to(port_mask_t'(1 << PortLocal));
    route.to_local = 1'b1;
    for (int i = 0; i < lane_depth(PortLocal, LaneAdaptive); i++) begin
      push_packet(2, LaneAdaptive, 1, route, 0);
    end
    repeat (lane_depth(PortLocal, LaneAdaptive) + 1) run_cycle();
    if (count[PortLocal][LaneAdaptive] != 0) begin
      fail("egress credits did not run out");
    end

    push_packet(3, LaneAdaptive, 2, route, 0);
    waited = 0;
    for (int i = 0; i < 80 && !model_empty(); i++) begin
      run_cycle();
      if (seen_recover[3][LaneAdaptive]) begin
        fail("head for the local port recovered");
      end
      if (queue[3][LaneAdaptive].size() != 0 && flit_index[3][LaneAdaptive] == 0) begin
        waited++;
      end
    end
    if (!model_empty()) begin
      fail("local packet did not leave once credits came");
    end
    if (waited < 20) begin
      fail($sformatf("local head waited only %0d cycles", waited));
    end
  endtask

  initial begin
    errors = 0;
    trace = $test$plusargs("trace");
    cycle = 0;
    next_id = 0;
    granted_flits = 0;
    recoveries = 0;
    coincidences = 0;
    fairness_turns = 0;
    rst_n = 1'b0;
    threshold_setting = '0;
    change_setting = 1'b0;
    change_permille = 0;
    rng = new(1);
    quiet_settings();
    max_queue = 4;
    arrival_percent = 0;

    for (int seed = 1; seed <= NumSeeds; seed++) begin
      case (seed % 6)
        0: random_phase(seed, 0, 20, 0, 0);
        1: random_phase(seed, 12, 25, 2, 0);
        2: random_phase(seed, 3, 40, 2, 5);
        3: random_phase(seed, 40, 10, 0, 0);
        4: random_phase(seed, 20, 35, 6, 3);
        default: random_phase(seed, 8, 30, 4, 10);
      endcase
    end
    test_streaming();
    test_threshold_with_grant();
    test_recovery_release();
    test_fairness();
    test_firm_adaptive_bound();
    test_credit_choice();
    test_local_not_counted();
    test_drop_after_head();
    test_drop_allocated();
    test_flap_during_drain();
    test_timeout_in_change();
    test_dead_adaptive_waits();
    test_dead_adaptive_handback();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
