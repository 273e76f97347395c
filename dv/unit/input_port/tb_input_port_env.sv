// One input port with a model of its link partner, allocator and lookup
//
// The environment plays the upstream output port (credits, flits), the allocator
// (grants from front_o, recovery, reroute and timeout), the lookup pipeline
// (grants and responses) and the bank state, and checks the port against a model
// of its specified behaviour. The model keeps the flits the port must hold per
// lane, the route each packet must show and the resident count changes of each
// cycle.
module tb_input_port_env
  import kz_pkg::*;
#(
  parameter int unsigned PortIndex = 1,
  parameter kz_cfg_t     Cfg       = KzDefaultCfg
) (
  input  logic        clk_i,
  output logic        done_o,
  output int unsigned errors_o
);

  localparam int unsigned LivenessCycles = 400;
  localparam int unsigned LookupWaitCycles = 40;
  localparam int unsigned DrainCycles = 3000;
  localparam int unsigned MaxReports = 30;
  localparam int unsigned BlockedCycles = 12;
  localparam bit LocalPort = PortIndex == PortLocal;

  typedef enum int unsigned {
    EventDeadDest,
    EventLinkError,
    EventRecoverBlocked,
    EventRecoverHops,
    EventEject,
    EventEjectTimeout,
    EventTruncate,
    NumEvents
  } event_e;

  typedef enum int unsigned {
    RouteSelf,
    RouteMinimal,
    RouteDetour,
    RouteEscape,
    RouteHops,
    RouteBlocked,
    RouteMailbox,
    RouteNeighbour
  } route_kind_e;

  typedef enum int unsigned {
    CauseNone,
    CauseHops,
    CauseBlocked
  } cause_e;

  // A flit the port holds
  typedef struct {
    int unsigned          packet;
    bit                   synth;
    bit                   head;
    bit                   tail;
    bit                   poison;
    logic [DataWidth-1:0] data;
  } held_t;

  // A flit the link partner will send
  typedef struct {
    bit                   head;
    bit                   tail;
    bit                   poison;
    logic [DataWidth-1:0] data;
    bit                   without_credit;
    int unsigned          gap;
  } send_t;

  typedef struct {
    lane_e       lane;
    node_t       dest;
    hops_t       hops;
    bit          phase;
    epoch_t      epoch;
    bit          neighbour;
    port_index_t nbr_port;
    bit          bindable;
    bit          bound;
    bit          bank;
    bit          rerouted;
    longint      handback;
    bit          parked;
    bit          truncated;
    route_kind_e kind;
    bit          lookup;
    bit          stored;
    bit          seen_routed;
    kz_route_t   route;
    bit          discard;
    bit          complete;
    longint      arrival;
    longint      tail_arrival;
    longint      routed_cycle;
    longint      first_out;
    longint      last_out;
    int unsigned unrouted_cycles;
  } packet_t;

  // Response owed for last cycle's lookup grant
  typedef struct {
    bit          valid;
    int unsigned packet;
    lane_e       lane;
    kz_route_t   route;
    cause_e      cause;
    bit          escape_lane;
    bit          bound;
    bit          bank;
    bit          parked;
  } answer_t;

  // Port under test
  logic                           rst_n;
  kz_flit_t                       flit;
  kz_credit_t                     credit;
  logic                           rx_live;
  logic                           tx_live;
  kz_node_cfg_t                   node_cfg;
  logic                           region;
  kz_lookup_req_t                 lookup_req;
  logic                           lookup_gnt;
  kz_lookup_rsp_t                 lookup_rsp;
  kz_vc_front_t    [NumLanes-1:0] front;
  logic            [NumLanes-1:0] parked;
  logic            [NumLanes-1:0] grant;
  logic            [NumLanes-1:0] recover;
  logic            [NumLanes-1:0] reroute;
  logic            [NumLanes-1:0] timeout;
  kz_bank_t        [NumBanks-1:0] bank;
  kz_bank_t        [NumBanks-1:0] bank_next;
  net_mask_t                      link_live;
  kz_resident_delta_t             count;
  kz_flit_t                       xbar;
  kz_port_events_t                events;

  kz_input_port #(
    .Cfg      (Cfg),
    .PortIndex(PortIndex)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .flit_i      (flit),
    .credit_o    (credit),
    .rx_live_i   (rx_live),
    .tx_live_i   (tx_live),
    .node_cfg_i  (node_cfg),
    .region_i    (region),
    .bank_i      (bank),
    .bank_next_i (bank_next),
    .link_live_i (link_live),
    .lookup_req_o(lookup_req),
    .lookup_gnt_i(lookup_gnt),
    .lookup_rsp_i(lookup_rsp),
    .front_o     (front),
    .parked_o    (parked),
    .grant_i     (grant),
    .recover_i   (recover),
    .reroute_i   (reroute),
    .timeout_i   (timeout),
    .count_o     (count),
    .xbar_flit_o (xbar),
    .events_o    (events)
  );

  // Model state
  held_t       waiting         [ NumLanes]    [$];
  send_t       send_queue      [ NumLanes]    [$];
  packet_t     packets         [int unsigned];
  int unsigned lookup_order    [        $];
  bit          open_valid      [ NumLanes];
  int unsigned open_packet     [ NumLanes];
  bit          pending_valid;
  int unsigned pending_lane;
  held_t       pending_flit;
  answer_t     answer;
  bit          recovery_valid;
  int unsigned recovery_packet;
  int unsigned next_packet;
  int unsigned credits_up      [ NumLanes];
  int unsigned credits_fresh   [ NumLanes];
  int unsigned expected_events [NumEvents];
  int unsigned seen_events     [NumEvents];
  longint      out_log         [        $];
  kz_route_t   forced_routes   [        $];
  longint      cycle;
  int unsigned idle_cycles;
  int unsigned lookup_idle;
  int unsigned errors;
  int unsigned marker_z;

  // Bank state and live links as driven, and changes planned for later cycles.
  // Both change only at the start of a partner cycle, so the model and the port
  // see them in the same cycles.
  typedef struct {
    longint   at;
    kz_bank_t value[NumBanks];
  } bank_plan_t;

  bank_plan_t  bank_plans      [$];
  net_mask_t   live_next;
  bit          drop_request;
  longint      close_cycle;
  bit          bind_valid;
  int unsigned bind_id;
  int unsigned empty_percent;
  int unsigned blocked_cycles;
  int unsigned reroute_set     [$];
  int unsigned expect_inc      [NumBanks];
  int unsigned expect_dec      [NumBanks];
  int          resident        [NumBanks];
  longint      count_cycles;
  int unsigned truncate_flits;
  int unsigned synth_flits;
  int unsigned marked_flits;
  int unsigned reroute_count;
  bit          dead_aware;
  bit          log_credits;
  longint      credit_log      [ NumLanes]    [$];
  longint      handback_cycle;
  int unsigned timeout_count;
  int unsigned bound_heads;
  int unsigned dec_seen;
  int unsigned reroute_percent;
  bit          force_reroute   [NumLanes];
  bit          force_timeout   [NumLanes];
  int unsigned timeout_percent;
  int unsigned neighbour_percent;

  // Policies of the partners, in percent per cycle
  int unsigned grant_percent;
  int unsigned lookup_percent;
  int unsigned recover_percent;
  int unsigned send_percent;
  int unsigned discard_percent;
  int unsigned eject_percent;
  bit          grants_on       [ NumLanes];

  // Random numbers, the same sequence in every simulator
  int unsigned rng;

  function automatic int unsigned random_word();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return (limit == 0) ? 0 : random_word() % limit;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return random_below(100) < percent;
  endfunction

  function automatic logic [DataWidth-1:0] random_data();
    logic [DataWidth-1:0] data;
    for (int unsigned i = 0; i < DataWidth / 32; i++) begin
      data[i*32+:32] = random_word();
    end
    return data;
  endfunction

  function automatic int unsigned lane_depth(input int unsigned lane);
    case (lane)
      0: return Cfg.AdaptiveDepth;
      1: return Cfg.EscapeDepth;
      default: return Cfg.ControlDepth;
    endcase
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors <= MaxReports) begin
      $error("port %0d, cycle %0d: %s", PortIndex, cycle, message);
    end
  endfunction

  function automatic node_t random_node(input int unsigned self_percent);
    node_t node;
    if (chance(self_percent)) begin
      return node_cfg.self;
    end
    node.x = 4'(random_below(32'(node_cfg.radix_x)));
    node.y = 4'(random_below(32'(node_cfg.radix_y)));
    node.z = 4'(random_below(32'(node_cfg.radix_z)));
    return node;
  endfunction

  // Fields of a computed route that the specification fixes
  function automatic bit computed_match(input kz_route_t seen, input kz_route_t expected);
    return seen.ports == expected.ports && seen.lane == expected.lane &&
           seen.to_local == expected.to_local && !seen.discard && seen.eject == expected.eject &&
           seen.eject_cause == expected.eject_cause && seen.bound == expected.bound &&
           (!seen.bound || seen.bank == expected.bank);
  endfunction

  // Link partner queue
  task automatic queue_flit(input lane_e lane, input bit head, input bit tail,
                            input logic [DataWidth-1:0] data, input bit without_credit,
                            input int unsigned gap);
    send_t item;
    item.head = head;
    item.tail = tail;
    item.poison = chance(5);
    item.data = data;
    item.without_credit = without_credit;
    item.gap = gap;
    send_queue[lane].push_back(item);
  endtask

  function automatic logic [DataWidth-1:0] head_data(input node_t dest, input hops_t hops,
                                                     input bit phase, input epoch_t epoch);
    logic       [DataWidth-1:0] data;
    kz_header_t                 header;
    data = random_data();
    header = kz_header_t'(data[HeaderWidth-1:0]);
    header.dest = dest;
    header.hops = hops;
    header.phase = phase;
    header.epoch = epoch;
    header.neighbour = 1'b0;
    data[HeaderWidth-1:0] = header;
    return data;
  endfunction

  function automatic logic [DataWidth-1:0] control_data(input node_t dest, input bit neighbour,
                                                        input port_index_t nbr_port,
                                                        input epoch_t epoch);
    logic       [DataWidth-1:0] data;
    kz_header_t                 header;
    data = head_data(dest, 0, 0, epoch);
    header = kz_header_t'(data[HeaderWidth-1:0]);
    header.control = 1'b1;
    header.neighbour = neighbour;
    header.nbr_port = nbr_port;
    data[HeaderWidth-1:0] = header;
    return data;
  endfunction

  task automatic queue_control(input node_t dest, input bit neighbour, input port_index_t nbr_port,
                               input epoch_t epoch, input int unsigned gap);
    queue_flit(LaneControl, 1'b1, 1'b1, control_data(dest, neighbour, nbr_port, epoch), 1'b0, gap);
  endtask

  // Live bank whose epoch matches, the current one should two match
  function automatic bit bank_of(input epoch_t epoch, output bit which);
    bit match[NumBanks];
    for (int unsigned b = 0; b < NumBanks; b++) begin
      match[b] = bank[b].state != BankFree && bank[b].epoch == epoch;
    end
    which = match[1] && (!match[0] || bank[1].state == BankCurrent);
    return match[0] || match[1];
  endfunction

  function automatic bit current_of(output bit which);
    which = bank[1].state == BankCurrent;
    return bank[0].state == BankCurrent || bank[1].state == BankCurrent;
  endfunction

  task automatic queue_packet(input lane_e lane, input int unsigned length, input node_t dest,
                              input hops_t hops, input bit phase, input epoch_t epoch,
                              input int unsigned gap);
    for (int unsigned n = 0; n < length; n++) begin
      queue_flit(lane, n == 0, n == length - 1, (n == 0) ? head_data(dest, hops, phase, epoch
                 ) : random_data(), 1'b0, (n == 0) ? gap : 0);
    end
  endtask

  // Expected route compute for a head, with the live links of now. A minimal
  // head with no live minimal port keeps the whole minimal set. A head routed
  // again after a reroute waits in reroute_set for its lookup instead of the
  // arrival-order queue.
  function automatic packet_t classified(input packet_t head);
    packet_t   p;
    net_mask_t minimal;
    p = head;
    p.route = '0;
    p.lookup = 1'b1;
    p.parked = 1'b0;
    if (p.dest == node_cfg.self) begin
      p.kind = RouteSelf;
      p.lookup = 1'b0;
      p.route.ports = 7'b000_0001;
      p.route.lane = p.lane;
      p.route.to_local = 1'b1;
    end else if (p.lane == LaneControl && !LocalPort && (p.neighbour || !Cfg.ControlRelay)) begin
      p.kind = RouteMailbox;
      p.lookup = 1'b0;
      p.route.ports = 7'b000_0001;
      p.route.lane = LaneControl;
      p.route.to_local = 1'b1;
    end else if (p.lane == LaneControl && LocalPort && p.neighbour) begin
      p.kind = RouteNeighbour;
      p.lookup = 1'b0;
      p.route.lane = LaneControl;
      if (p.nbr_port >= 1 && p.nbr_port <= 6 && link_live[p.nbr_port-1]) begin
        p.route.ports = 7'(1) << p.nbr_port;
      end else begin
        p.route.ports = 7'b000_0001;
        p.route.to_local = 1'b1;
        p.route.eject = 1'b1;
        p.route.eject_cause = EjectLostPath;
      end
    end else if (p.lane != LaneAdaptive || p.bound) begin
      p.kind = RouteEscape;
    end else if (node_cfg.hop_budget != 0 && p.hops >= node_cfg.hop_budget) begin
      p.kind = RouteHops;
    end else if (Cfg.DetourTable && region) begin
      p.kind = RouteDetour;
    end else begin
      minimal = kz_tb_common_pkg::minimal_ports(node_cfg.self, p.dest,
          32'(node_cfg.radix_x), 32'(node_cfg.radix_y), 32'(node_cfg.radix_z));
      if ((minimal & link_live) != '0) begin
        minimal = minimal & link_live;
      end else begin
        p.parked = 1'b1;
      end
      p.kind = RouteMinimal;
      p.lookup = 1'b0;
      p.route.ports = {minimal, 1'b0};
      p.route.lane = LaneAdaptive;
    end
    return p;
  endfunction

  function automatic void classify(input int unsigned id);
    packet_t p;
    p = classified(packets[id]);
    if (p.kind == RouteNeighbour && p.route.eject) begin
      expected_events[EventEject]++;
    end
    packets[id] = p;
    if (p.lookup) begin
      if (p.rerouted) begin
        reroute_set.push_back(id);
      end else begin
        lookup_order.push_back(id);
      end
    end
  endfunction

  // Lookup kind, lane and fields a head's request must carry
  function automatic lookup_kind_e request_kind(input packet_t p);
    case (p.kind)
      RouteDetour: return LookupDetour;
      RouteHops, RouteBlocked: return LookupRecover;
      default: return LookupEscape;
    endcase
  endfunction

  // A rerouted head must not look like another waiting request, or the lookup
  // partner could not tell which one the port asked for
  function automatic bit request_unique(input packet_t p);
    int unsigned others[$];
    if (!p.lookup) begin
      return 1'b1;
    end
    others = {lookup_order, reroute_set};
    foreach (others[n]) begin
      packet_t o;
      o = packets[others[n]];
      if (o.lane == p.lane && o.dest == p.dest && request_kind(o) == request_kind(p)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A flit reaching the port in this cycle
  task automatic receive(input lane_e lane, input send_t item, input int unsigned occupancy);
    held_t       held;
    packet_t     p;
    kz_header_t  header;
    int unsigned id;
    if (!rx_live) begin
      return;
    end
    if (occupancy >= lane_depth(32'(lane))) begin
      expected_events[EventLinkError]++;
      return;
    end
    if (item.head == open_valid[lane]) begin
      expected_events[EventLinkError]++;
      return;
    end
    if (item.head) begin
      id = next_packet++;
      p.lane = lane;
      header = kz_header_t'(item.data[HeaderWidth-1:0]);
      p.dest = header.dest;
      p.hops = header.hops;
      p.phase = header.phase;
      p.epoch = header.epoch;
      p.neighbour = header.neighbour;
      p.nbr_port = header.nbr_port;
      p.bindable = lane != LaneAdaptive && !(LocalPort && lane == LaneControl && p.neighbour);
      p.bound = 1'b0;
      p.bank = 1'b0;
      p.rerouted = 1'b0;
      p.truncated = 1'b0;
      p.kind = RouteMinimal;
      p.lookup = 1'b0;
      p.stored = 1'b0;
      p.seen_routed = 1'b0;
      p.route = '0;
      p.discard = 1'b0;
      p.complete = 1'b0;
      p.unrouted_cycles = 0;
      p.arrival = cycle;
      p.tail_arrival = -1;
      p.routed_cycle = -1;
      p.first_out = -1;
      p.last_out = -1;
      packets[id] = p;
      classify(id);
      open_packet[lane] = id;
      bind_valid = 1'b1;
      bind_id = id;
    end else begin
      id = open_packet[lane];
    end
    open_valid[lane] = !item.tail;
    if (item.tail) begin
      packets[id].complete = 1'b1;
      packets[id].tail_arrival = cycle;
    end
    held.packet = id;
    held.synth  = 1'b0;
    held.head   = item.head;
    held.tail   = item.tail;
    held.poison = item.poison;
    held.data   = item.data;
    waiting[lane].push_back(held);
  endtask

  function automatic kz_route_t computed_route(input packet_t p);
    kz_route_t route;
    route = p.route;
    route.bound = p.bound;
    route.bank = p.bank;
    return route;
  endfunction

  // Front of each lane against the model
  task automatic check_front(input kz_vc_front_t seen[NumLanes]);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      bit          expect_valid;
      held_t       f;
      packet_t     p;
      int unsigned id;
      expect_valid = 1'b0;
      if (waiting[l].size() != 0) begin
        f = waiting[l][0];
        id = f.packet;
        p = packets[id];
        expect_valid = !p.discard && (!LocalPort || !f.head || p.complete);
      end
      if (seen[l].valid !== expect_valid) begin
        fail($sformatf("lane %0d front valid %b, expected %b", l, seen[l].valid, expect_valid));
        continue;
      end
      if (!expect_valid) begin
        continue;
      end
      if (seen[l].head !== f.head || seen[l].tail !== f.tail) begin
        fail($sformatf(
             "lane %0d front head/tail %b%b, expected %b%b",
             l,
             seen[l].head,
             seen[l].tail,
             f.head,
             f.tail
             ));
      end
      if (!f.head || seen[l].routed) begin
        if (seen[l].routed && parked[l] !== p.parked) begin
          fail($sformatf("lane %0d packet %0d parked %b, expected %b", l, id, parked[l],
                         p.parked));
        end
        if (!seen[l].routed) begin
          fail($sformatf("lane %0d body flit shown unrouted", l));
        end else if (p.lookup) begin
          if (!p.stored) begin
            fail($sformatf("lane %0d packet %0d routed before its lookup answer", l, id));
          end else if (seen[l].route !== p.route) begin
            fail($sformatf(
                 "lane %0d packet %0d route %p, expected %p (%s, rerouted %b, bound %b)", l, id,
                 seen[l].route, p.route, p.kind.name(), p.rerouted, p.bound));
          end
        end else if (!computed_match(seen[l].route, computed_route(p))) begin
          fail($sformatf(
               "lane %0d packet %0d route %p, expected %p", l, id, seen[l].route, computed_route(
               p)));
        end
        if (f.head && !p.lookup && !p.rerouted) begin
          // Heads are routed in arrival order, so no older lookup may still wait
          foreach (lookup_order[n]) begin
            if (packets[lookup_order[n]].arrival < p.arrival) begin
              fail($sformatf("packet %0d routed ahead of older packet %0d", id, lookup_order[n]));
            end
          end
        end
        if (f.head && !packets[id].seen_routed) begin
          packets[id].seen_routed  = 1'b1;
          packets[id].routed_cycle = cycle;
        end
      end else begin
        if (p.lookup && p.stored) begin
          fail($sformatf("lane %0d packet %0d lookup answer not shown", l, id));
        end
        if (!p.lookup && p.seen_routed) begin
          fail($sformatf("lane %0d packet %0d lost its route", l, id));
        end
        packets[id].unrouted_cycles++;
        if (packets[id].unrouted_cycles == LivenessCycles) begin
          fail($sformatf("lane %0d packet %0d never routed", l, id));
        end
      end
    end
  endtask

  // A bound packet's tail leaves the port
  function automatic void release_packet(input int unsigned id);
    kz_route_t route;
    route = packets[id].lookup ? packets[id].route : computed_route(packets[id]);
    if (route.bound) begin
      expect_dec[route.bank]++;
    end
  endfunction

  // Crossbar flit for last cycle's grant, returns the lane that popped or -1
  function automatic int check_xbar();
    int popped;
    popped = -1;
    if (pending_valid) begin
      popped = int'(pending_lane);
      if (xbar.valid !== 1'b1 || xbar.lane !== lane_e'(pending_lane) ||
          xbar.head !== pending_flit.head || xbar.tail !== pending_flit.tail ||
          xbar.poison !== pending_flit.poison || xbar.data !== pending_flit.data) begin
        fail($sformatf(
             "crossbar flit %p, expected lane %0d packet %0d",
             xbar,
             pending_lane,
             pending_flit.packet
             ));
      end
      if (pending_flit.head) begin
        packets[pending_flit.packet].first_out = cycle;
      end
      if (pending_flit.tail) begin
        packets[pending_flit.packet].last_out = cycle;
        release_packet(pending_flit.packet);
      end
      out_log.push_back(cycle);
      pending_valid = 1'b0;
    end else if (xbar.valid !== 1'b0) begin
      fail($sformatf("crossbar flit %p without a grant", xbar));
    end
    return popped;
  endfunction

  // Dead-destination packets leave one flit per cycle when the FIFO is not popping
  task automatic drop_discarded(input int popped);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (int'(l) != popped && waiting[l].size() != 0 && packets[waiting[l][0].packet].discard)
      begin
        held_t dropped;
        dropped = waiting[l].pop_front();
        if (dropped.tail) begin
          release_packet(dropped.packet);
        end
      end
    end
  endtask

  // A credit may come in the cycle its slot frees, so the partner, like any
  // link, uses it from the next cycle on
  task automatic check_credits(input int unsigned occupancy[NumLanes]);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      credits_fresh[l] = 0;
      if (credit.credit[l] === 1'b1) begin
        if (!tx_live) begin
          fail($sformatf("lane %0d credit while the link is down", l));
        end else begin
          credits_up[l]++;
          credits_fresh[l] = 1;
          if (log_credits) begin
            credit_log[l].push_back(cycle);
          end
        end
      end else if (credit.credit[l] !== 1'b0) begin
        fail($sformatf("lane %0d credit unknown", l));
      end
      if (credits_up[l] + occupancy[l] > lane_depth(l)) begin
        fail($sformatf("lane %0d: %0d credits with %0d flits held", l, credits_up[l], occupancy[l]
             ));
      end
    end
  endtask

  task automatic count_events();
    seen_events[EventDeadDest] += 32'(events.dead_dest);
    seen_events[EventLinkError] += 32'(events.link_error);
    seen_events[EventRecoverBlocked] += 32'(events.recover_blocked);
    seen_events[EventRecoverHops] += 32'(events.recover_hops);
    seen_events[EventEject] += 32'(events.eject);
    seen_events[EventEjectTimeout] += 32'(events.eject_timeout);
    seen_events[EventTruncate] += 32'(events.truncate);
  endtask

  // Lookup pipeline partner. An escape request with no binding and a recovery
  // with no current bank are ejected, as the lookup unit does.
  function automatic kz_route_t lookup_route(input route_kind_e kind, input lane_e lane,
                                             input bit bound, input bit has_current);
    kz_route_t route;
    route = '0;
    if (forced_routes.size() != 0) begin
      return forced_routes.pop_front();
    end
    if (kind == RouteDetour) begin
      route.ports = {6'(random_word() | (1 << random_below(6))), 1'b0};
      if (chance(empty_percent)) begin
        route.ports = '0;
      end
      route.lane = LaneAdaptive;
      route.discard = chance(discard_percent);
      return route;
    end
    if (chance(eject_percent) || (kind == RouteEscape && !bound) ||
        (kind != RouteEscape && !has_current)) begin
      route.ports = 7'b000_0001;
      route.eject = 1'b1;
      route.eject_cause = EjectLostPath;
      route.to_local = 1'b1;
    end else begin
      route.ports = {6'(random_word() | (1 << random_below(6))), 1'b0};
      route.down = route.ports & 7'(random_word());
      route.discard = chance(discard_percent);
    end
    route.lane  = (kind == RouteEscape) ? lane : LaneEscape;
    route.stamp = 1'b1;
    route.bank  = 1'(random_word());
    route.bound = 1'(random_word());
    route.epoch = epoch_t'(random_word());
    return route;
  endfunction

  // The request a waiting head must make
  function automatic bit request_matches(input packet_t p, input kz_lookup_req_t req);
    lookup_kind_e kind;
    bit           escape;
    kind = request_kind(p);
    escape = p.lane != LaneAdaptive;
    if (req.kind != kind || req.lane != p.lane || req.dest != p.dest) begin
      return 1'b0;
    end
    if (kind == LookupEscape) begin
      // A recovered head routed again asks with the epoch of its bank
      return req.phase == (escape && p.phase) &&
             req.epoch == (escape ? p.epoch : bank[p.bank].epoch) &&
             req.bound == p.bound && (!p.bound || req.bank == p.bank);
    end
    return 1'b1;
  endfunction

  task automatic serve_lookup(output logic gnt);
    int unsigned  id;
    int           pick;
    bit           known;
    bit           from_set;
    cause_e       cause;
    bit           has_current;
    bit           current;
    packet_t      p;
    gnt = 1'b0;
    if (lookup_req.valid !== 1'b1) begin
      if (recovery_valid || reroute_set.size() != 0 ||
          (lookup_order.size() != 0 && packets[lookup_order[0]].arrival < cycle)) begin
        lookup_idle++;
        if (lookup_idle == LookupWaitCycles) begin
          fail("a lookup is owed but none is requested");
        end
      end else begin
        lookup_idle = 0;
      end
      return;
    end
    lookup_idle = 0;
    known = 1'b0;
    from_set = 1'b0;
    pick = -1;
    cause = CauseNone;
    if (recovery_valid) begin
      id = recovery_packet;
      if (lookup_req.kind == LookupRecover && lookup_req.lane == LaneAdaptive &&
          lookup_req.dest == packets[id].dest) begin
        known = 1'b1;
        cause = CauseBlocked;
      end
    end else begin
      foreach (reroute_set[n]) begin
        if (request_matches(packets[reroute_set[n]], lookup_req)) begin
          pick = n;
        end
      end
      // A head written in the cycle of a handback has already taken the
      // candidate register when the two requests look alike
      if (pick >= 0 && lookup_order.size() != 0 &&
          packets[lookup_order[0]].arrival <= packets[reroute_set[pick]].handback &&
          request_matches(packets[lookup_order[0]], lookup_req)) begin
        pick = -1;
      end
      if (pick >= 0) begin
        id = reroute_set[pick];
        known = 1'b1;
        from_set = 1'b1;
      end else if (lookup_order.size() != 0) begin
        id = lookup_order[0];
        known = packets[id].arrival < cycle && request_matches(packets[id], lookup_req);
      end
      if (known) begin
        p = packets[id];
        cause = (p.kind == RouteHops) ? CauseHops : CauseNone;
      end
    end
    if (!known) begin
      fail($sformatf("lookup request %p matches no waiting head (recovery %b)", lookup_req,
                     recovery_valid));
      return;
    end
    if (!chance(lookup_percent)) begin
      return;
    end
    p = packets[id];
    gnt = 1'b1;
    answer.valid = 1'b1;
    answer.packet = id;
    answer.lane = lookup_req.lane;
    answer.cause = cause;
    answer.escape_lane = lookup_req.kind == LookupEscape && p.lane == LaneAdaptive;
    has_current = current_of(current);
    if (lookup_req.kind == LookupRecover) begin
      answer.bound = has_current;
      answer.bank = has_current && current;
      if (has_current) begin
        expect_inc[current]++;
      end
    end else begin
      answer.bound = p.bound;
      answer.bank = p.bound && p.bank;
    end
    answer.route = lookup_route((lookup_req.kind == LookupEscape) ? RouteEscape :
                                (lookup_req.kind == LookupDetour) ? RouteDetour : RouteHops,
                                lookup_req.lane, lookup_req.bound, has_current);
    // A detour with no live port comes back parked, as the lookup unit answers
    answer.parked = lookup_req.kind == LookupDetour && !answer.route.discard &&
        (answer.route.ports[NumPorts-1:1] & link_live) == '0;
    if (cause == CauseBlocked && recovery_valid) begin
      recovery_valid = 1'b0;
    end else if (from_set) begin
      reroute_set.delete(pick);
    end else begin
      void'(lookup_order.pop_front());
    end
  endtask

  // Answer for last cycle's grant, stored by the port in this cycle, a detour
  // with no live port too
  task automatic apply_answer();
    kz_route_t route;
    int unsigned id;
    id = answer.packet;
    route = answer.route;
    route.bound = answer.bound;
    route.bank = answer.bank;
    if (answer.escape_lane) begin
      route.lane = LaneEscape;
    end
    packets[id].route  = route;
    packets[id].stored = 1'b1;
    packets[id].lookup = 1'b1;
    packets[id].parked = answer.parked;
    packets[id].bound  = answer.bound;
    packets[id].bank   = answer.bank;
    if (route.discard) begin
      packets[id].discard = 1'b1;
      expected_events[EventDeadDest]++;
    end
    if (route.eject) begin
      expected_events[EventEject]++;
    end
    if (answer.cause == CauseHops) begin
      expected_events[EventRecoverHops]++;
    end
    if (answer.cause == CauseBlocked) begin
      expected_events[EventRecoverBlocked]++;
    end
  endtask

  // The allocator hands a routed front head back for route compute
  function automatic bit reroute_head(input int unsigned id);
    packet_t trial;
    trial = packets[id];
    trial.rerouted = 1'b1;
    trial = classified(trial);
    if (!request_unique(trial)) begin
      return 1'b0;
    end
    packets[id].rerouted = 1'b1;
    packets[id].handback = cycle;
    packets[id].seen_routed = 1'b0;
    packets[id].stored = 1'b0;
    packets[id].discard = 1'b0;
    packets[id].unrouted_cycles = 0;
    classify(id);
    reroute_count++;
    return 1'b1;
  endfunction

  // A routed head with no output at all, which the allocator never grants
  function automatic bit no_output(input kz_vc_front_t seen);
    return seen.valid === 1'b1 && seen.head && seen.routed && !seen.route.to_local &&
           seen.route.ports == '0;
  endfunction

  // A routed head none of whose outputs is live
  function automatic bit dead_route(input kz_vc_front_t seen);
    return seen.valid === 1'b1 && seen.head && seen.routed && !seen.route.to_local &&
           (seen.route.ports[NumPorts-1:1] & link_live) == '0;
  endfunction

  // Allocator partner. A head already recovered onto the escape lane is not
  // recovered again. A head with no output is recovered after BlockedCycles,
  // as the deadlock detector would. With dead_aware set it also follows the
  // rules for dead outputs: a head with no live output is never granted, and
  // it is handed back unless its route is parked or empty.
  task automatic allocate(input kz_vc_front_t seen[NumLanes], output logic [NumLanes-1:0] grants,
                          output logic [NumLanes-1:0] recovers,
                          output logic [NumLanes-1:0] reroutes,
                          output logic [NumLanes-1:0] timeouts);
    int unsigned eligible[$];
    int unsigned lane;
    int unsigned id;
    bit          stuck;
    grants   = '0;
    recovers = '0;
    reroutes = '0;
    timeouts = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (grants_on[l] && seen[l].valid === 1'b1 && (!seen[l].head || seen[l].routed) &&
          !no_output(seen[l]) && !(dead_aware && dead_route(seen[l])) &&
          waiting[l].size() != 0) begin
        eligible.push_back(l);
      end
    end
    blocked_cycles = no_output(seen[LaneAdaptive]) ? blocked_cycles + 1 : 0;
    stuck = blocked_cycles >= BlockedCycles;
    if (eligible.size() != 0 && chance(grant_percent)) begin
      lane = eligible[random_below(eligible.size())];
      grants[lane] = 1'b1;
      pending_valid = 1'b1;
      pending_lane = lane;
      pending_flit = waiting[lane].pop_front();
    end
    if (!grants[LaneAdaptive] && !recovery_valid && seen[LaneAdaptive].valid === 1'b1 &&
        seen[LaneAdaptive].head && seen[LaneAdaptive].routed && !seen[LaneAdaptive].route.to_local &&
        seen[LaneAdaptive].route.lane == LaneAdaptive && waiting[LaneAdaptive].size() != 0 &&
        (stuck || chance(recover_percent))) begin
      id = waiting[LaneAdaptive][0].packet;
      if (stuck || 32'(packets[id].dest.z) != marker_z) begin
        recovers[LaneAdaptive] = 1'b1;
        packets[id].kind = RouteBlocked;
        packets[id].lookup = 1'b1;
        packets[id].stored = 1'b0;
        recovery_valid = 1'b1;
        recovery_packet = id;
      end
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (!grants[l] && !recovers[l] && seen[l].valid === 1'b1 && seen[l].head &&
          seen[l].routed && waiting[l].size() != 0) begin
        id = waiting[l][0].packet;
        if (dead_aware && dead_route(seen[l]) && !no_output(seen[l]) && !parked[l]) begin
          if (!reroute_head(id)) begin
            fail($sformatf("lane %0d packet %0d cannot be handed back", l, id));
          end
          reroutes[l] = 1'b1;
          handback_cycle = cycle;
        end else if ((force_reroute[l] || chance(reroute_percent)) && reroute_head(id)) begin
          reroutes[l] = 1'b1;
          force_reroute[l] = 1'b0;
        end else if (l != LaneAdaptive && (force_timeout[l] || chance(timeout_percent))) begin
          kz_route_t held;
          held = packets[id].lookup ? packets[id].route : computed_route(packets[id]);
          timeouts[l] = 1'b1;
          timeout_count++;
          packets[id].route.ports = 7'b000_0001;
          packets[id].route.down = '0;
          packets[id].route.discard = 1'b0;
          packets[id].route.eject = 1'b1;
          packets[id].route.eject_cause = EjectTimeout;
          packets[id].route.to_local = 1'b1;
          packets[id].route.stamp = 1'b0;
          packets[id].route.epoch = '0;
          packets[id].route.lane = held.lane;
          packets[id].route.bound = held.bound;
          packets[id].route.bank = held.bank;
          packets[id].lookup = 1'b1;
          packets[id].stored = 1'b1;
          force_timeout[l] = 1'b0;
          expected_events[EventEjectTimeout]++;
        end
      end
    end
  endtask

  // Link partner
  task automatic send(input int unsigned occupancy[NumLanes], output kz_flit_t drive);
    int unsigned start;
    send_t       item;
    drive = '0;
    if (chance(send_percent)) begin
      start = random_below(NumLanes);
      for (int unsigned n = 0; n < NumLanes; n++) begin
        int unsigned l;
        l = (start + n) % NumLanes;
        if (send_queue[l].size() != 0 && idle_cycles >= send_queue[l][0].gap &&
            (send_queue[l][0].without_credit || credits_up[l] > credits_fresh[l])) begin
          item = send_queue[l].pop_front();
          drive.valid = 1'b1;
          drive.lane = lane_e'(l);
          drive.head = item.head;
          drive.tail = item.tail;
          drive.poison = item.poison;
          drive.data = item.data;
          if (!item.without_credit) begin
            credits_up[l]--;
          end
          receive(lane_e'(l), item, occupancy[l]);
          idle_cycles = 0;
          return;
        end
      end
    end
    idle_cycles++;
  endtask

  // Each cycle the partners check this cycle's outputs, then drive its inputs
  // Planned bank changes, live links and a drop of the receive side take
  // effect at the start of a partner cycle
  task automatic apply_controls();
    while (bank_plans.size() != 0 && bank_plans[0].at <= cycle) begin
      bank_plan_t plan;
      plan = bank_plans.pop_front();
      for (int unsigned b = 0; b < NumBanks; b++) begin
        bank[b] = plan.value[b];
      end
    end
    refresh_bank_next(cycle + 1);
    link_live = live_next;
    if (drop_request) begin
      drop_request = 1'b0;
      rx_live = 1'b0;
      tx_live = 1'b0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        credits_up[l] = 0;
      end
      close_cycle = cycle + 1;
    end
  endtask

  // A head written last cycle is bound now, from this cycle's bank state
  task automatic bind_head();
    bit which;
    if (!bind_valid) begin
      return;
    end
    bind_valid = 1'b0;
    if (packets[bind_id].bindable && bank_of(packets[bind_id].epoch, which)) begin
      packets[bind_id].bound = 1'b1;
      packets[bind_id].bank = which;
      expect_inc[which]++;
      bound_heads++;
    end
  endtask

  // The cycle after the drop every open packet gets its poisoned tail: the last
  // buffered flit if it is still waiting, or a flit of its own
  task automatic close_packets();
    held_t tail;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      int unsigned id;
      if (!open_valid[l]) begin
        continue;
      end
      id = open_packet[l];
      if (waiting[l].size() != 0) begin
        if (waiting[l][$].packet != id || waiting[l][$].tail) begin
          fail($sformatf("lane %0d: last waiting flit is not of open packet %0d", l, id));
        end
        waiting[l][$].tail = 1'b1;
        waiting[l][$].poison = 1'b1;
        marked_flits++;
      end else begin
        tail.packet = id;
        tail.synth = 1'b1;
        tail.head = 1'b0;
        tail.tail = 1'b1;
        tail.poison = 1'b1;
        tail.data = '0;
        waiting[l].push_back(tail);
        synth_flits++;
      end
      packets[id].complete = 1'b1;
      packets[id].truncated = 1'b1;
      packets[id].tail_arrival = cycle;
      open_valid[l] = 1'b0;
      expected_events[EventTruncate]++;
      truncate_flits++;
    end
  endtask

  // Each cycle the partners check this cycle's outputs, then drive its inputs
  task automatic partners();
    kz_vc_front_t                  seen     [NumLanes];
    int unsigned                   occupancy[NumLanes];
    int unsigned                   kept     [NumLanes];
    int                            popped;
    kz_flit_t                      drive;
    logic           [NumLanes-1:0] grants;
    logic           [NumLanes-1:0] recovers;
    logic           [NumLanes-1:0] reroutes;
    logic           [NumLanes-1:0] timeouts;
    logic                          gnt;
    kz_lookup_rsp_t                response;
    apply_controls();
    #0.2;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      expect_inc[b] = 0;
      expect_dec[b] = 0;
    end
    bind_head();
    for (int unsigned l = 0; l < NumLanes; l++) begin
      seen[l] = front[l];
      occupancy[l] = (pending_valid && pending_lane == l && !pending_flit.synth) ? 1 : 0;
      for (int unsigned n = 0; n < waiting[l].size(); n++) begin
        occupancy[l] += waiting[l][n].synth ? 0 : 1;
      end
    end
    // The flit popped or dropped in this cycle may already have its credit back
    for (int unsigned l = 0; l < NumLanes; l++) begin
      bit leaving;
      if (pending_valid && pending_lane == l) begin
        leaving = !pending_flit.synth;
      end else begin
        leaving = waiting[l].size() != 0 && packets[waiting[l][0].packet].discard &&
            !waiting[l][0].synth;
      end
      kept[l] = occupancy[l] - (leaving ? 1 : 0);
    end
    count_events();
    check_credits(kept);
    check_front(seen);
    popped = check_xbar();
    drop_discarded(popped);

    response = '0;
    if (answer.valid) begin
      response.valid  = 1'b1;
      response.lane   = answer.lane;
      response.parked = answer.parked;
      response.route  = answer.route;
      apply_answer();
      answer.valid = 1'b0;
    end
    serve_lookup(gnt);
    allocate(seen, grants, recovers, reroutes, timeouts);
    if (cycle == close_cycle) begin
      close_packets();
    end
    send(occupancy, drive);

    flit = drive;
    grant = grants;
    recover = recovers;
    reroute = reroutes;
    timeout = timeouts;
    lookup_gnt = gnt;
    lookup_rsp = response;
    #1;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (front[l] !== seen[l]) begin
        fail($sformatf("lane %0d front changed within the cycle", l));
      end
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (count.inc[b] !== DeltaWidth'(expect_inc[b]) ||
          count.dec[b] !== DeltaWidth'(expect_dec[b])) begin
        fail($sformatf("bank %0d count +%0d -%0d, expected +%0d -%0d", b, count.inc[b],
                       count.dec[b], expect_inc[b], expect_dec[b]));
      end
      resident[b] += int'(count.inc[b]) - int'(count.dec[b]);
      if (resident[b] < 0) begin
        fail($sformatf("bank %0d resident count below zero", b));
      end
      dec_seen += 32'(count.dec[b]);
    end
    cycle++;
  endtask

  always @(posedge clk_i) begin
    if (rst_n === 1'b1) begin
      #1;
      partners();
    end
  end

  // Test code runs between the partners' cycles
  task automatic steps(input int unsigned count);
    repeat (count) begin
      @(posedge clk_i);
      #3;
    end
  endtask

  function automatic bit sending();
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (send_queue[l].size() != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit busy();
    if (sending() || pending_valid || answer.valid || recovery_valid ||
        lookup_order.size() != 0 || reroute_set.size() != 0 || drop_request) begin
      return 1'b1;
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (waiting[l].size() != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic send_all(input int unsigned limit);
    int unsigned n = 0;
    while (sending() && n < limit) begin
      steps(1);
      n++;
    end
    if (sending()) begin
      fail("link partner could not send");
    end
  endtask

  task automatic set_policy(input int unsigned grants_percent, input int unsigned lookups_percent,
                            input int unsigned sends_percent);
    grant_percent  = grants_percent;
    lookup_percent = lookups_percent;
    send_percent   = sends_percent;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      grants_on[l] = 1'b1;
    end
  endtask

  // Everything granted, every credit and event accounted for
  task automatic drain();
    int unsigned n = 0;
    grant_percent = 100;
    lookup_percent = 100;
    recover_percent = 0;
    reroute_percent = 0;
    timeout_percent = 0;
    send_percent = 100;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      grants_on[l] = 1'b1;
    end
    while (busy() && n < DrainCycles) begin
      steps(1);
      n++;
    end
    if (busy()) begin
      fail($sformatf("port did not drain: waiting %0d %0d %0d, lookups %0d, reroutes %0d",
                     waiting[0].size(), waiting[1].size(), waiting[2].size(), lookup_order.size(),
                     reroute_set.size()));
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (waiting[l].size() != 0) begin
          $display("lane %0d front %p, model %p, packet %p", l, front[l], waiting[l][0],
                   packets[waiting[l][0].packet]);
        end
      end
    end
    steps(20);
    if (tx_live) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (credits_up[l] != lane_depth(l)) begin
          fail($sformatf(
               "lane %0d holds %0d credits after draining, expected %0d",
               l,
               credits_up[l],
               lane_depth(
                   l
               )
               ));
        end
      end
    end
    for (int unsigned e = 0; e < NumEvents; e++) begin
      event_e kind;
      kind = event_e'(e);
      if (seen_events[e] != expected_events[e]) begin
        fail($sformatf(
             "%s events %0d, expected %0d", kind.name(), seen_events[e], expected_events[e]));
      end
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (resident[b] != 0) begin
        fail($sformatf("bank %0d: %0d packets still counted after draining", b, resident[b]));
      end
    end
  endtask

  // Link state, as the link monitor moves it
  task automatic link_down();
    if (rst_n !== 1'b1) begin
      rx_live = 1'b0;
      tx_live = 1'b0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        credits_up[l] = 0;
      end
      return;
    end
    drop_request = 1'b1;
    steps(3);
  endtask

  // With the allocator still granting, flits leave across the rise and only the
  // final count after draining is exact
  task automatic link_up(input bit keep_grants);
    int unsigned occupancy [NumLanes];
    bit          grants_was[NumLanes];
    int unsigned send_was;
    send_was = send_percent;
    send_percent = 0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      grants_was[l] = grants_on[l];
      grants_on[l]  = grants_on[l] && keep_grants;
    end
    rx_live = 1'b1;
    steps(4);
    tx_live = 1'b1;
    steps(Cfg.AdaptiveDepth + 4);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      occupancy[l] = 0;
      for (int unsigned n = 0; n < waiting[l].size(); n++) begin
        occupancy[l] += waiting[l][n].synth ? 0 : 1;
      end
      if (!keep_grants && credits_up[l] != lane_depth(l) - occupancy[l]) begin
        fail($sformatf(
             "lane %0d advertised %0d credits with %0d flits held", l, credits_up[l], occupancy[l]
             ));
      end
      grants_on[l] = grants_was[l];
    end
    send_percent = send_was;
  endtask

  task automatic configure(input node_t self, input int unsigned kx, input int unsigned ky,
                           input int unsigned kz, input int unsigned budget, input bit in_region);
    node_cfg = '0;
    node_cfg.enable = 1'b1;
    node_cfg.self = self;
    node_cfg.radix_x = radix_t'(kx);
    node_cfg.radix_y = radix_t'(ky);
    node_cfg.radix_z = radix_t'(kz);
    node_cfg.hop_budget = hops_t'(budget);
    node_cfg.threshold = threshold_t'(128);
    region = in_region;
    marker_z = kz - 1;
  endtask

  // Reset the port and the model, then bring the link up
  task automatic reset_port();
    rst_n = 1'b0;
    flit = '0;
    grant = '0;
    recover = '0;
    lookup_gnt = 1'b0;
    lookup_rsp = '0;
    link_down();
    for (int unsigned l = 0; l < NumLanes; l++) begin
      waiting[l].delete();
      send_queue[l].delete();
      open_valid[l] = 1'b0;
    end
    packets.delete();
    lookup_order.delete();
    forced_routes.delete();
    reroute_set.delete();
    bank_plans.delete();
    refresh_bank_next(cycle);
    pending_valid  = 1'b0;
    answer.valid   = 1'b0;
    recovery_valid = 1'b0;
    bind_valid     = 1'b0;
    blocked_cycles = 0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      force_reroute[l] = 1'b0;
      force_timeout[l] = 1'b0;
    end
    drop_request   = 1'b0;
    close_cycle    = -1;
    reroute        = '0;
    timeout        = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      resident[b] = 0;
    end
    // Pulses registered before the reset are lost with it
    for (int unsigned e = 0; e < NumEvents; e++) begin
      expected_events[e] = seen_events[e];
    end
    steps(3);
    rst_n = 1'b1;
    steps(5);
    link_up(1'b0);
  endtask

  // Zero-load latency: head on the pins in cycle 0, shown routed in 2 (3 with a
  // lookup) and on the crossbar one cycle later
  task automatic expect_timing(input int unsigned id, input longint routed_after,
                               input string what);
    packet_t p;
    p = packets[id];
    if (p.routed_cycle != p.arrival + routed_after || p.first_out != p.routed_cycle + 1) begin
      fail($sformatf(
           "%s: head in %0d, routed in %0d, out in %0d, expected routed in %0d",
           what,
           p.arrival,
           p.routed_cycle,
           p.first_out,
           p.arrival + routed_after
           ));
    end
  endtask

  task automatic test_latency();
    node_t       far;
    int unsigned id;
    far = '{z: 4'd0, y: 4'd0, x: 4'd1};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);

    id = next_packet;
    queue_packet(LaneAdaptive, 1, far, 0, 0, 0, 0);
    drain();
    expect_timing(id, 2, "minimal head");

    id = next_packet;
    queue_packet(LaneAdaptive, 5, far, 0, 0, 0, 0);
    drain();
    if (LocalPort) begin
      if (packets[id].routed_cycle != packets[id].tail_arrival + 1) begin
        fail("local head not shown the cycle after its tail arrived");
      end
    end else begin
      expect_timing(id, 2, "minimal packet");
    end
    if (packets[id].last_out != packets[id].first_out + 4) begin
      fail("five-flit packet did not stream at one flit per cycle");
    end

    for (int unsigned l = 0; l < NumLanes; l++) begin
      id = next_packet;
      queue_packet(lane_e'(l), 1, node_cfg.self, 0, 0, 0, 0);
      drain();
      expect_timing(id, 2, "head for this node");
    end

    for (int unsigned l = 1; l < NumLanes; l++) begin
      id = next_packet;
      queue_packet(lane_e'(l), 1, far, 0, 1, 4'd5, 0);
      drain();
      if (l == LaneControl && !LocalPort && !Cfg.ControlRelay) begin
        expect_timing(id, 2, "control head for the mailbox");
      end else begin
        expect_timing(id, 3, "escape lookup");
      end
    end

    region = 1'b1;
    id = next_packet;
    queue_packet(LaneAdaptive, 1, far, 0, 0, 0, 0);
    drain();
    expect_timing(id, Cfg.DetourTable ? 3 : 2, "head in a fault region");
    region = 1'b0;
  endtask

  // A lane that owes no other credit returns a flit's credit in the cycle the
  // flit is popped, which is the cycle after its grant. A head reaching the pins
  // in cycle 0 with no contention is therefore credited in cycle 3. After
  // tx_live rises in cycle r, each lane sends its free slots one a cycle from
  // cycle r + 1.
  task automatic expect_credits(input lane_e lane, input longint expected[$], input string what);
    if (credit_log[lane] != expected) begin
      fail($sformatf("%s: lane %0d credits in cycles %p, expected %p", what, lane,
                     credit_log[lane], expected));
    end
  endtask

  task automatic test_credit_timing();
    longint      expected[$];
    longint      rise;
    int unsigned id;
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);
    drain();

    // One head, then packets streaming on each lane
    for (int unsigned l = 0; l < NumLanes; l++) begin
      credit_log[l].delete();
    end
    log_credits = 1'b1;
    id = next_packet;
    queue_packet(LaneAdaptive, 1, '{z: 4'd1, y: 4'd2, x: 4'd0}, 0, 0, 0, 0);
    drain();
    expect_credits(LaneAdaptive, '{packets[id].arrival + 3}, "one head");
    for (int unsigned l = 0; l < NumLanes; l++) begin
      credit_log[l].delete();
      out_log.delete();
      for (int unsigned n = 0; n < 4; n++) begin
        queue_packet(lane_e'(l), (l == LaneControl) ? 1 : 1 + n, random_node(0), 0, 0, 0, 0);
      end
      drain();
      expect_credits(lane_e'(l), out_log, "packets streaming");
    end

    // Free slots after a rise, with flits held on the adaptive lane
    grants_all(1'b0);
    queue_packet(LaneAdaptive, 3, random_node(0), 0, 0, 0, 0);
    send_all(20);
    link_down();
    steps(10);
    rx_live = 1'b1;
    steps(4);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      credit_log[l].delete();
    end
    rise = cycle - 1;
    tx_live = 1'b1;
    steps(Cfg.AdaptiveDepth + 4);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      expected.delete();
      for (int unsigned n = 1; n <= lane_depth(l) - ((l == LaneAdaptive) ? 3 : 0); n++) begin
        expected.push_back(rise + n);
      end
      expect_credits(lane_e'(l), expected, "rise");
    end
    log_credits = 1'b0;
    drain();
  endtask

  // Back-to-back packets on one lane leave at one flit per cycle
  task automatic expect_stream(input int unsigned flits, input string what);
    longint span;
    span = longint'(flits) - 1;
    if (out_log.size() != flits) begin
      fail($sformatf("%s: %0d flits out, expected %0d", what, out_log.size(), flits));
    end else if (out_log[flits-1] - out_log[0] != span) begin
      fail($sformatf("%s: %0d flits took %0d cycles", what, flits, out_log[flits-1] - out_log[0] + 1
           ));
    end
  endtask

  task automatic test_back_to_back();
    int unsigned flits;
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);

    out_log.delete();
    for (int unsigned n = 0; n < 40; n++) begin
      queue_packet(LaneAdaptive, 1, random_node(20), 0, 0, 0, 0);
    end
    drain();
    expect_stream(40, "one-flit minimal packets");

    out_log.delete();
    // The first head needs a lookup, or the second, routed a cycle later than a
    // head for this node, would leave a gap behind it
    for (int unsigned n = 0; n < 40; n++) begin
      queue_packet(LaneEscape, 1, random_node((n == 0) ? 0 : 20), 0, 0, 0, 0);
    end
    drain();
    expect_stream(40, "one-flit escape packets");

    region = 1'b1;
    out_log.delete();
    for (int unsigned n = 0; n < 40; n++) begin
      queue_packet(LaneAdaptive, 1, random_node(0), 0, 0, 0, 0);
    end
    drain();
    expect_stream(40, "one-flit packets in a fault region");
    region = 1'b0;

    if (!LocalPort) begin
      out_log.delete();
      flits = 0;
      for (int unsigned n = 0; n < 20; n++) begin
        int unsigned length;
        length = 1 + random_below(MaxPacketFlits);
        flits += length;
        queue_packet(LaneAdaptive, length, random_node(20), 0, 0, 0, 0);
      end
      drain();
      expect_stream(flits, "packets of 1 to 9 flits");
    end
  endtask

  task automatic test_protocol_errors();
    node_t far;
    far = '{z: 4'd2, y: 4'd3, x: 4'd0};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);

    // Body and tail with no open packet
    queue_flit(LaneAdaptive, 1'b0, 1'b0, random_data(), 1'b0, 0);
    queue_flit(LaneEscape, 1'b0, 1'b1, random_data(), 1'b0, 0);
    queue_flit(LaneControl, 1'b0, 1'b1, random_data(), 1'b0, 0);
    drain();

    // A head inside an open packet
    queue_flit(LaneEscape, 1'b1, 1'b0, head_data(far, 0, 0, 0), 1'b0, 0);
    queue_flit(LaneEscape, 1'b0, 1'b0, random_data(), 1'b0, 0);
    queue_flit(LaneEscape, 1'b1, 1'b1, head_data(far, 0, 0, 0), 1'b0, 0);
    queue_flit(LaneEscape, 1'b0, 1'b1, random_data(), 1'b0, 0);
    queue_flit(LaneAdaptive, 1'b1, 1'b0, head_data(far, 0, 0, 0), 1'b0, 0);
    queue_flit(LaneAdaptive, 1'b1, 1'b0, head_data(far, 0, 0, 0), 1'b0, 0);
    queue_flit(LaneAdaptive, 1'b0, 1'b1, random_data(), 1'b0, 0);
    drain();

    // A flit without a credit into a full lane
    for (int unsigned l = 0; l < NumLanes; l++) begin
      grants_on[l] = 1'b0;
    end
    queue_packet(LaneAdaptive, 9, far, 0, 0, 0, 0);
    queue_packet(LaneAdaptive, 7, node_cfg.self, 0, 0, 0, 0);
    queue_packet(LaneEscape, 9, far, 0, 0, 0, 0);
    queue_packet(LaneEscape, 1, far, 0, 0, 0, 0);
    queue_packet(LaneControl, 1, far, 0, 0, 0, 0);
    send_all(100);
    steps(10);
    queue_flit(LaneAdaptive, 1'b1, 1'b1, head_data(far, 0, 0, 0), 1'b1, 0);
    queue_flit(LaneEscape, 1'b0, 1'b1, random_data(), 1'b1, 0);
    queue_flit(LaneControl, 1'b1, 1'b1, head_data(far, 0, 0, 0), 1'b1, 0);
    send_all(20);
    steps(10);
    drain();
  endtask

  task automatic test_discard();
    kz_route_t route;
    node_t     far;
    far = '{z: 4'd3, y: 4'd3, x: 4'd3};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);
    route = '0;
    route.discard = 1'b1;
    route.lane = LaneEscape;
    route.stamp = 1'b1;

    // Dead destination streaming in, a live packet right behind
    forced_routes.push_back(route);
    queue_packet(LaneEscape, 9, far, 0, 0, 0, 0);
    queue_packet(LaneEscape, 3, far, 0, 0, 0, 0);
    drain();

    // Dead destination already buffered, then discarded at once
    lookup_percent = 0;
    forced_routes.push_back(route);
    queue_packet(LaneEscape, 8, far, 0, 1, 0, 0);
    queue_packet(LaneEscape, 1, far, 0, 0, 0, 0);
    send_all(100);
    steps(5);
    drain();

    // Detour lookup answering dead, on the adaptive lane
    if (!Cfg.DetourTable) begin
      return;
    end
    region = 1'b1;
    route.lane = LaneAdaptive;
    route.stamp = 1'b0;
    forced_routes.push_back(route);
    queue_packet(LaneAdaptive, 4, far, 0, 0, 0, 0);
    queue_packet(LaneAdaptive, 2, far, 0, 0, 0, 0);
    drain();
    region = 1'b0;
  endtask

  task automatic test_recovery();
    kz_route_t   route;
    node_t       far;
    int unsigned id;
    far = '{z: 4'd0, y: 4'd0, x: 4'd0};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);

    // Minimal head taken for recovery, then handed back for route compute,
    // which reads the bank it was counted in
    set_banks(bank_value(BankCurrent, 4'd0), bank_value(BankFree, 4'd0), 0);
    grants_on[LaneAdaptive] = 1'b0;
    id = next_packet;
    queue_packet(LaneAdaptive, 3, far, 0, 0, 0, 0);
    queue_packet(LaneAdaptive, 2, far, 0, 0, 0, 0);
    send_all(20);
    steps(3);
    if (!packets[id].seen_routed) begin
      fail("recovery test head not routed");
    end
    recover_percent = 100;
    steps(1);
    recover_percent = 0;
    steps(4);
    set_banks(bank_value(BankDraining, 4'd0), bank_value(BankCurrent, 4'd1), 0);
    force_reroute[LaneAdaptive] = 1'b1;
    steps(6);
    grants_on[LaneAdaptive] = 1'b1;
    drain();
    if (!packets[id].bound || packets[id].bank != 1'b0) begin
      fail("recovered head lost its bank when routed again");
    end
    if (packets[id].route.lane != LaneEscape) begin
      fail($sformatf("recovered head did not take the escape lane: %p", packets[id]));
    end

    // Recovery answered with a dead destination
    grants_on[LaneAdaptive] = 1'b0;
    queue_packet(LaneAdaptive, 5, far, 0, 0, 0, 0);
    queue_packet(LaneAdaptive, 1, far, 0, 0, 0, 0);
    send_all(20);
    steps(3);
    route = '0;
    route.discard = 1'b1;
    route.lane = LaneEscape;
    forced_routes.push_back(route);
    recover_percent = 100;
    steps(1);
    recover_percent = 0;
    steps(4);
    grants_on[LaneAdaptive] = 1'b1;
    drain();

    // Recovery while the lookup port is slow and new heads wait behind it
    grants_on[LaneAdaptive] = 1'b0;
    queue_packet(LaneAdaptive, 2, far, 0, 0, 0, 0);
    send_all(20);
    steps(3);
    lookup_percent  = 30;
    recover_percent = 100;
    steps(1);
    recover_percent = 0;
    for (int unsigned n = 0; n < 6; n++) begin
      queue_packet(LaneEscape, 1, far, 0, 0, 0, 0);
      queue_packet(LaneAdaptive, 1, random_node(30), 0, 0, 0, 0);
    end
    send_all(200);
    grants_on[LaneAdaptive] = 1'b1;
    drain();
  endtask

  task automatic test_hop_budget();
    node_t far;
    far = '{z: 4'd2, y: 4'd0, x: 4'd1};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 8, 1'b0);
    set_policy(100, 100, 100);
    queue_packet(LaneAdaptive, 2, far, 7, 0, 0, 0);
    queue_packet(LaneAdaptive, 2, far, 8, 0, 0, 0);
    queue_packet(LaneAdaptive, 1, far, 200, 0, 0, 0);
    queue_packet(LaneAdaptive, 1, node_cfg.self, 200, 0, 0, 0);
    queue_packet(LaneEscape, 1, far, 200, 1, 4'd3, 0);
    drain();
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 0, 1'b0);
    queue_packet(LaneAdaptive, 2, far, 255, 0, 0, 0);
    drain();
  endtask

  task automatic test_link();
    node_t far;
    far = '{z: 4'd2, y: 4'd2, x: 4'd2};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      grants_on[l] = 1'b0;
    end
    queue_packet(LaneAdaptive, 5, far, 0, 0, 0, 0);
    queue_packet(LaneEscape, 3, far, 0, 0, 0, 0);
    send_all(50);
    steps(5);

    // Flits while the port does not receive are ignored
    link_down();
    queue_flit(LaneAdaptive, 1'b1, 1'b1, head_data(far, 0, 0, 0), 1'b1, 0);
    queue_flit(LaneControl, 1'b0, 1'b0, random_data(), 1'b1, 0);
    send_all(10);
    steps(5);

    // Packets held keep leaving, with no credits returned
    grants_on[LaneEscape] = 1'b1;
    steps(15);
    link_up(1'b0);
    drain();

    // The rise while flits leave every cycle
    for (int unsigned l = 0; l < NumLanes; l++) begin
      grants_on[l] = 1'b0;
    end
    queue_packet(LaneAdaptive, 9, far, 0, 0, 0, 0);
    queue_packet(LaneAdaptive, 7, far, 0, 0, 0, 0);
    send_all(50);
    steps(5);
    link_down();
    for (int unsigned l = 0; l < NumLanes; l++) begin
      grants_on[l] = 1'b1;
    end
    link_up(1'b1);
    drain();
  endtask

  // The local port shows a head only once its tail is buffered
  task automatic test_slow_sender();
    node_t far;
    far = '{z: 4'd2, y: 4'd1, x: 4'd0};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);
    for (int unsigned n = 0; n < 5; n++) begin
      queue_flit(LaneAdaptive, n == 0, n == 4, (n == 0) ? head_data(far, 0, 0, 0) : random_data(),
                 1'b0, 3);
    end
    for (int unsigned n = 0; n < 9; n++) begin
      queue_flit(LaneEscape, n == 0, n == 8, (n == 0) ? head_data(far, 0, 0, 0) : random_data(),
                 1'b0, 2);
    end
    drain();
  endtask

  // Flits that reach a lane with nothing else to show are shown the next cycle,
  // so a packet sent with gaps leaves two cycles after its tail arrives
  task automatic test_gapped_packets();
    node_t       far;
    int unsigned id;
    discard_percent = 0;
    eject_percent = 0;
    far = '{z: 4'd0, y: 4'd3, x: 4'd1};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);
    for (int unsigned l = 0; l < NumLanes - 1; l++) begin
      for (int unsigned gap = 1; gap <= 3; gap++) begin
        id = next_packet;
        for (int unsigned n = 0; n < 4; n++) begin
          queue_flit(lane_e'(l), n == 0, n == 3, (n == 0) ? head_data(far, 0, 0, 0) : random_data(),
                     1'b0, (n == 0) ? 0 : gap);
        end
        drain();
        if (!LocalPort && packets[id].last_out != packets[id].tail_arrival + 2) begin
          fail($sformatf(
               "lane %0d, gaps of %0d: tail in %0d, out in %0d", l, gap, packets[id].tail_arrival,
               packets[id].last_out));
        end
        if (LocalPort && packets[id].first_out != packets[id].tail_arrival + 2) begin
          fail($sformatf(
               "lane %0d, gaps of %0d: tail in %0d, head out in %0d", l, gap,
               packets[id].tail_arrival, packets[id].first_out));
        end
      end
    end
  endtask

  // Random traffic with random partners on a fixed seed
  task automatic random_traffic(input int unsigned packet_count, input int unsigned error_percent);
    for (int unsigned n = 0; n < packet_count; n++) begin
      lane_e       lane;
      int unsigned length;
      int unsigned pick;
      node_t       dest;
      hops_t       hops;
      pick = random_below(10);
      lane = (pick < 6) ? LaneAdaptive : (pick < 9) ? LaneEscape : LaneControl;
      length = (lane == LaneControl) ? 1 : 1 + random_below(MaxPacketFlits);
      dest = random_node(15);
      hops = (node_cfg.hop_budget == 0) ? hops_t'(random_word()) :
          hops_t'(random_below(32'(node_cfg.hop_budget)));
      // Hop recoveries go to the marked plane, so a recovery lookup names its head
      if (lane == LaneAdaptive && node_cfg.hop_budget != 0 && chance(20)) begin
        hops   = node_cfg.hop_budget + hops_t'(random_below(3));
        dest.z = 4'(marker_z);
      end
      if (lane == LaneControl) begin
        queue_control(dest, chance(neighbour_percent), port_index_t'(random_word()),
                      epoch_t'(random_below(4)), chance(20) ? random_below(4) : 0);
        length = 0;
      end
      for (int unsigned f = 0; f < length; f++) begin
        queue_flit(lane, f == 0, f == length - 1, (f == 0) ? head_data(
                   dest, hops, 1'(random_word()), epoch_t'(random_below(4))) : random_data(),
                   1'b0, chance(20) ? random_below(4) : 0);
        if (f == 0 && length > 1 && chance(error_percent)) begin
          queue_flit(lane, 1'b1, chance(50), head_data(dest, 0, 0, 0), 1'b0, 0);
        end
      end
      if (chance(error_percent)) begin
        queue_flit(lane_e'(random_below(NumLanes)), 1'b0, chance(50), random_data(), 1'b0, 0);
      end
    end
  endtask

  task automatic test_random(input int unsigned seed, input int unsigned cycles);
    node_t       self;
    int unsigned kx;
    int unsigned ky;
    int unsigned kz;
    int unsigned budgets[3] = '{0, 6, 40};
    int unsigned n;
    rng  = seed;
    kx   = 1 + random_below(16);
    ky   = 1 + random_below(16);
    kz   = 2 + random_below(15);
    self = '{z: 4'(random_below(kz - 1)), y: 4'(random_below(ky)), x: 4'(random_below(kx))};
    configure(self, kx, ky, kz, budgets[random_below(3)], chance(40));
    grant_percent = 40 + random_below(61);
    lookup_percent = 30 + random_below(71);
    send_percent = 50 + random_below(51);
    recover_percent = random_below(8);
    discard_percent = 10;
    eject_percent = 10;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      grants_on[l] = 1'b1;
    end
    random_traffic(cycles / 5, 3);
    n = 0;
    while (sending() && n < cycles * 4) begin
      steps(1);
      n++;
    end
    drain();
  endtask


  // Bank state for a planned change
  function automatic kz_bank_t bank_value(input bank_state_e state, input epoch_t epoch);
    kz_bank_t value;
    value.state = state;
    value.epoch = epoch;
    value.region = 1'b0;
    return value;
  endfunction

  // Bank state from the partner cycle numbered at, or the next one when at is past
  task automatic set_banks(input kz_bank_t bank0, input kz_bank_t bank1, input longint at);
    bank_plan_t plan;
    plan.at = (at < cycle) ? cycle : at;
    plan.value[0] = bank0;
    plan.value[1] = bank1;
    bank_plans.push_back(plan);
    refresh_bank_next(cycle);
  endtask

  // The controller's next state: what the planned changes make of the banks
  // in the partner cycle numbered next. Test code runs after the partners have
  // counted their cycle, so there the next one is already the current number.
  function automatic void refresh_bank_next(input longint next);
    bank_next = bank;
    for (int unsigned k = 0; k < bank_plans.size() && bank_plans[k].at <= next; k++) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        bank_next[b] = bank_plans[k].value[b];
      end
    end
  endfunction

  task automatic grants_all(input bit on);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      grants_on[l] = on;
    end
  endtask

  // Live links change only while no head waits for route compute, so the model
  // knows the links each head is routed with
  task automatic set_links(input net_mask_t mask);
    int unsigned send_was;
    int unsigned reroute_was;
    int unsigned n;
    send_was = send_percent;
    reroute_was = reroute_percent;
    send_percent = 0;
    reroute_percent = 0;
    n = 0;
    while ((lookup_order.size() != 0 || reroute_set.size() != 0 || recovery_valid ||
            answer.valid) && n < DrainCycles) begin
      steps(1);
      n++;
    end
    steps(4);
    live_next = mask;
    steps(1);
    send_percent = send_was;
    reroute_percent = reroute_was;
  endtask

  // A packet cut by a drop: the head and count - 1 body flits now, the rest
  // (refused as framing errors) after the link returns
  task automatic queue_open(input lane_e lane, input int unsigned count, input node_t dest,
                            input epoch_t epoch);
    for (int unsigned n = 0; n < count; n++) begin
      queue_flit(lane, n == 0, 1'b0, (n == 0) ? head_data(dest, 0, 0, epoch) : random_data(),
                 1'b0, 0);
    end
  endtask

  task automatic queue_rest(input lane_e lane, input int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      queue_flit(lane, 1'b0, n == count - 1, random_data(), 1'b0, 0);
    end
  endtask

  // Drop with the open packet's flits held, or already gone, or leaving as the
  // drop lands
  task automatic test_truncate();
    node_t       far;
    int unsigned marked_was;
    int unsigned synth_was;
    far = '{z: 4'd2, y: 4'd0, x: 4'd1};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);
    set_banks(bank_value(BankCurrent, 4'd0), bank_value(BankFree, 4'd0), 0);

    // Each lane and cut position, flits held
    marked_was = marked_flits;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned count = 1; count <= ((l == LaneControl) ? 1 : 5); count++) begin
        grants_all(1'b0);
        queue_open(lane_e'(l), count, far, 0);
        send_all(50);
        steps(3);
        link_down();
        steps(2);
        grants_all(1'b1);
        link_up(1'b1);
        queue_rest(lane_e'(l), 2);
        queue_packet(lane_e'(l), (l == LaneControl) ? 1 : 2, far, 0, 0, 0, 0);
        drain();
      end
    end
    if (marked_flits - marked_was != 11) begin
      fail($sformatf("%0d held flits marked as tails, expected 11", marked_flits - marked_was));
    end

    // Every flit already gone: the tail has no slot and follows on the lane. The
    // local port shows nothing before its tail, so it is covered with the
    // full-lane case below.
    if (!LocalPort) begin
      synth_was = synth_flits;
      for (int unsigned l = 0; l < NumLanes - 1; l++) begin
        for (int unsigned count = 1; count <= 3; count++) begin
          queue_open(lane_e'(l), count, far, 0);
          send_all(50);
          steps(8);
          grants_all(1'b0);
          link_down();
          steps(3);
          grants_all(1'b1);
          link_up(1'b1);
          drain();
        end
      end
      if (synth_flits - synth_was != 6) begin
        fail($sformatf("%0d tails synthesized, expected 6", synth_flits - synth_was));
      end

      // A second drop while the first synthesized tail still waits: the next
      // packet's last flit is marked behind it
      marked_was = marked_flits;
      for (int unsigned l = 0; l < NumLanes - 1; l++) begin
        queue_open(lane_e'(l), 2, far, 0);
        send_all(50);
        steps(8);
        grants_all(1'b0);
        link_down();
        steps(3);
        link_up(1'b1);
        queue_open(lane_e'(l), 3, far, 0);
        send_all(50);
        steps(3);
        link_down();
        steps(3);
        grants_all(1'b1);
        link_up(1'b1);
        drain();
      end
      if (marked_flits - marked_was != 2) begin
        fail($sformatf("%0d flits marked behind a synthesized tail, expected 2",
                       marked_flits - marked_was));
      end
    end

    // Only the head, still waiting for its lookup
    lookup_percent = 0;
    queue_open(LaneEscape, 1, far, 0);
    send_all(20);
    steps(2);
    link_down();
    steps(3);
    lookup_percent = 100;
    link_up(1'b1);
    queue_rest(LaneEscape, 1);
    drain();

    // Full lanes
    grants_all(1'b0);
    queue_packet(LaneAdaptive, 7, far, 0, 0, 0, 0);
    queue_open(LaneAdaptive, Cfg.AdaptiveDepth - 7, far, 0);
    queue_packet(LaneEscape, 3, far, 0, 0, 0, 0);
    queue_open(LaneEscape, Cfg.EscapeDepth - 3, far, 0);
    queue_open(LaneControl, 1, far, 0);
    send_all(100);
    steps(3);
    link_down();
    steps(3);
    grants_all(1'b1);
    link_up(1'b1);
    drain();

    // Three lanes closed in one cycle, with the allocator granting at random
    for (int unsigned n = 0; n < 40; n++) begin
      grant_percent = 20 + random_below(80);
      for (int unsigned l = 0; l < NumLanes; l++) begin
        queue_open(lane_e'(l), (l == LaneControl) ? 1 : 1 + random_below(6), random_node(20),
                   0);
      end
      send_all(100);
      steps(random_below(6));
      link_down();
      steps(random_below(4));
      link_up(1'b1);
      if (chance(50)) begin
        queue_rest(lane_e'(random_below(NumLanes)), 1 + random_below(2));
      end
      drain();
    end
  endtask

  // Binding against the bank state of the cycle after the write
  task automatic bind_one(input lane_e lane, input epoch_t epoch, input longint offset,
                          input kz_bank_t bank0, input kz_bank_t bank1,
                          input bit expect_bound);
    int unsigned id;
    longint      written;
    id = next_packet;
    written = cycle;
    queue_packet(lane, 1, '{z: 4'd3, y: 4'd1, x: 4'd0}, 0, 0, epoch, 0);
    set_banks(bank0, bank1, written + offset);
    drain();
    if (packets[id].arrival != written) begin
      fail($sformatf("binding head written in %0d, planned for %0d", packets[id].arrival, written));
    end
    if (packets[id].bound != expect_bound) begin
      fail($sformatf("head of epoch %0d with a change %0d cycles after its write: bound %b",
                     epoch, offset, packets[id].bound));
    end
  endtask

  task automatic test_binding();
    node_t       far;
    far = '{z: 4'd3, y: 4'd1, x: 4'd0};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);

    // Each bank state, escape and control
    set_banks(bank_value(BankCurrent, 4'd3), bank_value(BankFree, 4'd0), 0);
    steps(1);
    for (int unsigned n = 0; n < 4; n++) begin
      queue_packet(LaneEscape, 2, far, 0, 0, 4'd3, 0);
      queue_packet(LaneEscape, 1, far, 0, 1, 4'd4, 0);
      queue_control(far, 1'b0, 3'd0, 4'd3, 0);
      queue_control(far, 1'b0, 3'd0, 4'd4, 0);
    end
    drain();
    set_banks(bank_value(BankCurrent, 4'd3), bank_value(BankLoaded, 4'd4), 0);
    for (int unsigned n = 0; n < 4; n++) begin
      queue_packet(LaneEscape, 3, far, 0, 0, 4'd3 + 4'(n % 2), 0);
      queue_control(far, 1'b0, 3'd0, 4'd4, 0);
    end
    drain();
    set_banks(bank_value(BankDraining, 4'd3), bank_value(BankCurrent, 4'd4), 0);
    for (int unsigned n = 0; n < 4; n++) begin
      queue_packet(LaneEscape, 2, far, 0, 0, 4'd3 + 4'(n % 3), 0);
      queue_control(far, 1'b0, 3'd0, 4'd3, 0);
    end
    drain();

    // Two live banks with one epoch, which the arm rule forbids: the current one
    set_banks(bank_value(BankLoaded, 4'd9), bank_value(BankCurrent, 4'd9), 0);
    queue_packet(LaneEscape, 1, far, 0, 0, 4'd9, 0);
    drain();

    // A retire or an arm landing the cycle before the binding, in it and after it
    for (int unsigned offset = 0; offset <= 2; offset++) begin
      set_banks(bank_value(BankDraining, 4'd3), bank_value(BankCurrent, 4'd4), 0);
      steps(2);
      bind_one(LaneEscape, 4'd3, offset, bank_value(BankFree, 4'd3),
               bank_value(BankCurrent, 4'd4), offset == 2);
      bind_one(LaneControl, 4'd5, offset, bank_value(BankLoaded, 4'd5),
               bank_value(BankCurrent, 4'd4), offset != 2);
    end

    // A head that matched no bank stays unbound when its epoch is armed while it
    // waits for its lookup
    set_banks(bank_value(BankFree, 4'd0), bank_value(BankCurrent, 4'd4), 0);
    lookup_percent = 0;
    queue_packet(LaneEscape, 1, far, 0, 0, 4'd5, 0);
    send_all(10);
    steps(2);
    set_banks(bank_value(BankLoaded, 4'd5), bank_value(BankCurrent, 4'd4), 0);
    steps(4);
    drain();

    // Recovery is counted in the current bank at the grant, and not at all
    // without one
    set_banks(bank_value(BankFree, 4'd0), bank_value(BankCurrent, 4'd4), 0);
    for (int unsigned with_bank = 0; with_bank <= 1; with_bank++) begin
      if (with_bank == 0) begin
        set_banks(bank_value(BankLoaded, 4'd5), bank_value(BankFree, 4'd4), 0);
      end else begin
        set_banks(bank_value(BankCurrent, 4'd5), bank_value(BankFree, 4'd4), 0);
      end
      grants_on[LaneAdaptive] = 1'b0;
      queue_packet(LaneAdaptive, 3, '{z: 4'd2, y: 4'd1, x: 4'd0}, 0, 0, 0, 0);
      send_all(20);
      steps(3);
      recover_percent = 100;
      steps(1);
      recover_percent = 0;
      steps(4);
      grants_on[LaneAdaptive] = 1'b1;
      configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 6, 1'b0);
      queue_packet(LaneAdaptive, 2, '{z: 4'(marker_z), y: 4'd1, x: 4'd0}, 9, 0, 0, 0);
      drain();
      configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    end

    // Random traffic across bank changes
    for (int unsigned n = 0; n < 30; n++) begin
      grant_percent = 30 + random_below(70);
      lookup_percent = 30 + random_below(70);
      recover_percent = random_below(5);
      for (int unsigned k = 0; k < 6; k++) begin
        queue_packet(LaneEscape, 1 + random_below(3), random_node(10), 0, 1'(random_word()),
                     epoch_t'(random_below(4)), random_below(3));
        queue_control(random_node(10), 1'b0, 3'd0, epoch_t'(random_below(4)), random_below(3));
        queue_packet(LaneAdaptive, 1 + random_below(3), random_node(10), 0, 0, 0, 0);
      end
      for (int unsigned k = 0; k < 4; k++) begin
        set_banks(bank_value(bank_state_e'(random_below(4)), epoch_t'(random_below(4))),
                  bank_value(bank_state_e'(random_below(4)), epoch_t'(random_below(4))),
                  cycle + longint'(random_below(12)));
      end
      send_all(400);
      drain();
    end
  endtask

  // Heads handed back by the allocator route again with the links of now
  task automatic test_reroute();
    node_t       one_way;
    node_t       two_ways;
    int unsigned id;
    one_way = '{z: 4'd1, y: 4'd2, x: 4'd0};
    two_ways = '{z: 4'd1, y: 4'd0, x: 4'd1};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);
    set_banks(bank_value(BankCurrent, 4'd2), bank_value(BankFree, 4'd0), 0);

    // Minimal head: the same route, then without one of its ports, then with
    // none live, when it keeps the whole minimal set
    grants_all(1'b0);
    id = next_packet;
    queue_packet(LaneAdaptive, 3, two_ways, 0, 0, 0, 0);
    send_all(20);
    steps(4);
    force_reroute[LaneAdaptive] = 1'b1;
    steps(5);
    set_links(6'b111_110);
    force_reroute[LaneAdaptive] = 1'b1;
    steps(5);
    set_links(6'b110_000);
    force_reroute[LaneAdaptive] = 1'b1;
    steps(8);
    if (!packets[id].seen_routed || packets[id].route.ports != 7'b001_1110) begin
      fail($sformatf("head with no live minimal port routed to %b, expected its minimal set",
                     packets[id].route.ports));
    end
    force_reroute[LaneAdaptive] = 1'b1;
    steps(8);
    grants_all(1'b1);
    drain();
    set_links('1);

    // Escape and control heads read their bound bank again after a commit
    grants_all(1'b0);
    queue_packet(LaneEscape, 2, one_way, 0, 1, 4'd2, 0);
    queue_control(one_way, 1'b0, 3'd0, 4'd2, 0);
    send_all(20);
    steps(4);
    set_banks(bank_value(BankDraining, 4'd2), bank_value(BankCurrent, 4'd3), 0);
    force_reroute[LaneEscape] = 1'b1;
    force_reroute[LaneControl] = 1'b1;
    steps(8);
    force_reroute[LaneEscape] = 1'b1;
    steps(8);
    grants_all(1'b1);
    drain();

    // Random reroutes
    set_banks(bank_value(BankCurrent, 4'd2), bank_value(BankLoaded, 4'd3), 0);
    for (int unsigned n = 0; n < 20; n++) begin
      grant_percent = 20 + random_below(60);
      lookup_percent = 40 + random_below(60);
      reroute_percent = 5 + random_below(20);
      random_traffic(20, 0);
      send_all(1000);
      reroute_percent = 0;
      drain();
    end
  endtask

  task automatic test_timeout();
    node_t far;
    far = '{z: 4'd0, y: 4'd3, x: 4'd2};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);
    set_banks(bank_value(BankCurrent, 4'd1), bank_value(BankDraining, 4'd0), 0);

    // Bound and unbound heads on both lanes
    for (int unsigned n = 0; n < 2; n++) begin
      grants_all(1'b0);
      queue_packet(LaneEscape, 4, far, 0, 0, epoch_t'(n * 7), 0);
      queue_control(far, 1'b0, 3'd0, epoch_t'(n * 7), 0);
      send_all(20);
      steps(5);
      force_timeout[LaneEscape] = 1'b1;
      steps(1);
      force_timeout[LaneControl] = 1'b1;
      steps(3);
      grants_all(1'b1);
      drain();
    end

    // Both lanes in one cycle, and random timeouts
    grants_all(1'b0);
    queue_packet(LaneEscape, 2, far, 0, 0, 4'd1, 0);
    queue_control(far, 1'b0, 3'd0, 4'd0, 0);
    send_all(20);
    steps(5);
    force_timeout[LaneEscape] = 1'b1;
    force_timeout[LaneControl] = 1'b1;
    steps(3);
    grants_all(1'b1);
    drain();
    for (int unsigned n = 0; n < 10; n++) begin
      grant_percent = 20 + random_below(60);
      timeout_percent = 2 + random_below(15);
      random_traffic(30, 0);
      send_all(1000);
      drain();
    end
  endtask

  // A routed adaptive head waiting for a port that drops goes back to route
  // compute at once and leaves by the minimal port still live, long before the
  // threshold. A head whose set keeps a live port keeps its route, and a parked
  // head, routed while no minimal port was live, is not handed back when one of
  // them comes up and drops again.
  task automatic test_dead_handback();
    node_t       corner;
    int unsigned id;
    longint      drop;
    corner = '{z: 4'd1, y: 4'd3, x: 4'd0};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);
    dead_aware = 1'b1;

    // Routed to X+ alone while Y+ is down, then Y+ up and X+ down
    set_links(6'b111_011);
    grants_all(1'b0);
    id = next_packet;
    queue_packet(LaneAdaptive, 1, corner, 0, 0, 0, 0);
    send_all(20);
    steps(4);
    set_links('1);
    steps(2);
    if (packets[id].rerouted || packets[id].route.ports != 7'b000_0010) begin
      fail($sformatf("head routed to %b, expected X+ alone", packets[id].route.ports));
    end
    handback_cycle = -1;
    drop = cycle;
    live_next = 6'b111_110;
    grants_all(1'b1);
    for (int unsigned n = 0; n < 20 && packets[id].first_out < 0; n++) begin
      steps(1);
    end
    $display("port %0d: head on a dead port handed back %0d and on the crossbar %0d cycles after the drop",
             PortIndex, handback_cycle - drop, packets[id].first_out - drop);
    if (handback_cycle != drop) begin
      fail($sformatf("head on a dead port handed back %0d cycles after the drop",
                     handback_cycle - drop));
    end
    if (packets[id].route.ports != 7'b000_1000) begin
      fail($sformatf("head handed back routed to %b, expected Y+", packets[id].route.ports));
    end
    if (packets[id].first_out < 0 || packets[id].first_out - drop > 4) begin
      fail($sformatf("head handed back left %0d cycles after the drop",
                     packets[id].first_out - drop));
    end
    drain();
    set_links('1);

    // X+ drops under a head that can still take Y+
    grants_all(1'b0);
    id = next_packet;
    queue_packet(LaneAdaptive, 2, corner, 0, 0, 0, 0);
    send_all(20);
    steps(4);
    live_next = 6'b111_110;
    steps(8);
    if (packets[id].rerouted || packets[id].route.ports != 7'b000_1010) begin
      fail($sformatf("head with a live port left handed back or rerouted to %b",
                     packets[id].route.ports));
    end
    drain();
    set_links('1);

    // Parked on X+ and Y+, then X+ up and down again
    set_links(6'b111_010);
    grants_all(1'b0);
    id = next_packet;
    queue_packet(LaneAdaptive, 1, corner, 0, 0, 0, 0);
    send_all(20);
    steps(4);
    if (parked[LaneAdaptive] !== 1'b1) begin
      fail("head routed with no live minimal port not parked");
    end
    live_next = 6'b111_011;
    steps(3);
    live_next = 6'b111_010;
    steps(8);
    if (packets[id].rerouted) begin
      fail("parked head handed back");
    end
    set_links('1);
    drain();
    dead_aware = 1'b0;
  endtask

  // Route compute over live links, and detour answers with no live port, which
  // are shown as answered until the head is recovered
  task automatic test_dead_outputs();
    node_t       target;
    kz_route_t   empty;
    int unsigned id;
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);
    set_banks(bank_value(BankCurrent, 4'd6), bank_value(BankFree, 4'd0), 0);
    for (int unsigned n = 0; n < 24; n++) begin
      set_links(6'(random_word()));
      for (int unsigned k = 0; k < 8; k++) begin
        target = random_node(5);
        queue_packet(LaneAdaptive, 1 + random_below(3), target, 0, 0, 0, 0);
      end
      drain();
    end
    set_links('1);

    // Empty detour answers, one and two in a row, and while recovering
    if (!Cfg.DetourTable) begin
      return;
    end
    region = 1'b1;
    empty = '0;
    empty.lane = LaneAdaptive;
    forced_routes.push_back(empty);
    id = next_packet;
    queue_packet(LaneAdaptive, 2, '{z: 4'd0, y: 4'd0, x: 4'd1}, 0, 0, 0, 0);
    drain();
    if (packets[id].kind != RouteBlocked || packets[id].route.lane != LaneEscape) begin
      fail($sformatf("head with an empty detour answer not recovered: %p", packets[id]));
    end
    forced_routes.push_back(empty);
    forced_routes.push_back(empty);
    queue_packet(LaneAdaptive, 1, '{z: 4'd0, y: 4'd0, x: 4'd1}, 0, 0, 0, 0);
    queue_packet(LaneAdaptive, 1, '{z: 4'd0, y: 4'd1, x: 4'd1}, 0, 0, 0, 0);
    queue_packet(LaneAdaptive, 1, '{z: 4'd0, y: 4'd2, x: 4'd1}, 0, 0, 0, 0);
    drain();
    empty_percent = 20;
    for (int unsigned n = 0; n < 6; n++) begin
      lookup_percent = 50 + random_below(50);
      for (int unsigned k = 0; k < 10; k++) begin
        queue_packet(LaneAdaptive, 1 + random_below(2), random_node(0), 0, 0, 0, 0);
      end
      send_all(400);
      drain();
    end
    empty_percent = 0;
    region = 1'b0;
  endtask

  // Control-lane heads: to this node, to the mailbox, to a neighbour, or relayed
  task automatic test_control();
    node_t far;
    far = '{z: 4'd2, y: 4'd3, x: 4'd0};
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    set_policy(100, 100, 100);
    set_banks(bank_value(BankCurrent, 4'd8), bank_value(BankFree, 4'd0), 0);
    for (int unsigned port = 0; port < 8; port++) begin
      queue_control(far, 1'b1, port_index_t'(port), 4'd8, 0);
      queue_control(node_cfg.self, 1'b1, port_index_t'(port), 4'd8, 0);
    end
    queue_control(far, 1'b0, 3'd2, 4'd8, 0);
    queue_control(far, 1'b0, 3'd2, 4'd7, 0);
    queue_control(node_cfg.self, 1'b0, 3'd0, 4'd8, 0);
    drain();
    for (int unsigned n = 0; n < 12; n++) begin
      set_links(6'(random_word()));
      for (int unsigned k = 0; k < 6; k++) begin
        queue_control(random_node(20), 1'(random_word()), port_index_t'(random_word()),
                      epoch_t'(8 + random_below(2)), random_below(3));
      end
      drain();
    end
    set_links('1);
  endtask

  // Random traffic with drops, bank changes, dead links, reroutes and timeouts
  task automatic test_random_faults(input int unsigned seed, input int unsigned rounds);
    node_t       self;
    int unsigned kx;
    int unsigned ky;
    int unsigned kz;
    rng  = seed;
    kx   = 2 + random_below(6);
    ky   = 1 + random_below(6);
    kz   = 2 + random_below(6);
    self = '{z: 4'(random_below(kz - 1)), y: 4'(random_below(ky)), x: 4'(random_below(kx))};
    configure(self, kx, ky, kz, chance(50) ? 0 : 6, chance(30));
    discard_percent = 5;
    eject_percent = 5;
    empty_percent = 5;
    neighbour_percent = 30;
    for (int unsigned round = 0; round < rounds; round++) begin
      grant_percent = 30 + random_below(71);
      lookup_percent = 30 + random_below(71);
      send_percent = 50 + random_below(51);
      recover_percent = random_below(6);
      reroute_percent = random_below(6);
      timeout_percent = random_below(6);
      grants_all(1'b1);
      if (chance(30)) begin
        set_links(6'(random_word() | random_word()));
      end
      set_banks(bank_value(bank_state_e'(random_below(4)), epoch_t'(random_below(3))),
                bank_value(bank_state_e'(random_below(4)), epoch_t'(random_below(3))),
                cycle + longint'(random_below(40)));
      random_traffic(25, 2);
      for (int unsigned n = 0; n < 60 + random_below(60) && sending(); n++) begin
        steps(1);
      end
      if (chance(50)) begin
        link_down();
        steps(random_below(5));
        link_up(1'b1);
      end
      send_all(3000);
      drain();
    end
    neighbour_percent = 0;
    empty_percent = 0;
  endtask

  task automatic test_reset_in_traffic();
    rng = 32'h5eed_0005;
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 8, 1'b0);
    set_policy(70, 60, 90);
    recover_percent = 5;
    random_traffic(60, 3);
    steps(150);
    reset_port();
    set_policy(70, 60, 90);
    random_traffic(60, 3);
    send_all(2000);
    drain();
  endtask

  initial begin
    done_o = 1'b0;
    errors = 0;
    cycle = 0;
    next_packet = 0;
    idle_cycles = 0;
    lookup_idle = 0;
    rng = 32'h1234_5678 + PortIndex;
    for (int unsigned e = 0; e < NumEvents; e++) begin
      seen_events[e] = 0;
      expected_events[e] = 0;
    end
    recover_percent = 0;
    discard_percent = 0;
    eject_percent   = 0;
    reroute_percent = 0;
    timeout_percent = 0;
    neighbour_percent = 0;
    empty_percent = 0;
    blocked_cycles = 0;
    reroute_count = 0;
    dead_aware = 1'b0;
    handback_cycle = -1;
    log_credits = 1'b0;
    timeout_count = 0;
    truncate_flits = 0;
    synth_flits = 0;
    marked_flits = 0;
    bound_heads = 0;
    dec_seen = 0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank[b] = '{state: BankFree, epoch: '0, region: 1'b0};
    end
    refresh_bank_next(cycle);
    link_live = '1;
    live_next = '1;
    set_policy(100, 100, 100);
    configure('{z: 4'd1, y: 4'd2, x: 4'd3}, 4, 4, 4, 64, 1'b0);
    reset_port();

    test_latency();
    test_back_to_back();
    test_credit_timing();
    test_protocol_errors();
    test_discard();
    test_recovery();
    test_hop_budget();
    test_link();
    test_slow_sender();
    for (int unsigned s = 1; s <= 6; s++) begin
      test_random(32'h0001_0000 * s + 32'h77, 2500);
    end
    test_reset_in_traffic();
    test_gapped_packets();
    test_truncate();
    test_binding();
    test_reroute();
    test_timeout();
    test_dead_outputs();
    test_dead_handback();
    test_control();
    for (int unsigned s = 1; s <= 6; s++) begin
      test_random_faults(32'h00c0_ffee * s + PortIndex, 8);
    end
    $display("port %0d: %0d poisoned tails (%0d marked, %0d synthesized), %0d reroutes, %0d timeouts, %0d heads bound, %0d bound tails left",
             PortIndex, truncate_flits, marked_flits, synth_flits, reroute_count, timeout_count,
             bound_heads, dec_seen);

    $display("port %0d: %0d cycles, %0d packets, events %p, %0d errors", PortIndex, cycle,
             next_packet, seen_events, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
