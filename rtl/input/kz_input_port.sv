// Input port: three lanes, route compute and the lookup handshake
//
// Each lane buffers its flits and keeps a record per packet, and presents its
// next flit to the allocator from a register. Heads are routed one per cycle in
// arrival order from a registered copy of the oldest unrouted header: to the local
// port when the destination is this node, minimal over live links on the adaptive
// lane outside a fault region, by the control-message rules on the control lane,
// and through the shared table lookup otherwise. Escape and control heads are
// bound to the bank of their epoch in the cycle after they are written, and the
// port reports every binding, recovery and bound tail that leaves as a resident
// count change. Heads taken for recovery and heads handed back by the allocator
// go to route compute ahead of new heads.
module kz_input_port
  import kz_pkg::*;
#(
  parameter kz_cfg_t     Cfg       = KzDefaultCfg,
  parameter type         flit_t    = kz_flit_t,
  parameter type         credit_t  = kz_credit_t,
  parameter int unsigned PortIndex = 0
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  flit_t                             flit_i,
  output credit_t                           credit_o,
  input  logic                              rx_live_i,
  input  logic                              tx_live_i,
  // The port reads the node address, the radices and the hop budget only
  /* verilator lint_off UNUSEDSIGNAL */
  input  kz_node_cfg_t                      node_cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                              region_i,
  input  kz_bank_t           [NumBanks-1:0] bank_i,
  input  kz_bank_t           [NumBanks-1:0] bank_next_i,
  input  net_mask_t                         link_live_i,
  output kz_lookup_req_t                    lookup_req_o,
  input  logic                              lookup_gnt_i,
  input  kz_lookup_rsp_t                    lookup_rsp_i,
  output kz_vc_front_t       [NumLanes-1:0] front_o,
  output logic               [NumLanes-1:0] parked_o,
  input  logic               [NumLanes-1:0] grant_i,
  input  logic               [NumLanes-1:0] recover_i,
  input  logic               [NumLanes-1:0] reroute_i,
  input  logic               [NumLanes-1:0] timeout_i,
  output kz_resident_delta_t                count_o,
  output flit_t                             xbar_flit_o,
  output kz_port_events_t                   events_o
);

  function automatic int unsigned lane_depth(input int unsigned lane);
    if (lane == 32'(LaneAdaptive)) begin
      return Cfg.AdaptiveDepth;
    end else if (lane == 32'(LaneEscape)) begin
      return Cfg.EscapeDepth;
    end
    return Cfg.ControlDepth;
  endfunction

  function automatic int unsigned max_depth();
    int unsigned depth = 1;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (lane_depth(l) > depth) begin
        depth = lane_depth(l);
      end
    end
    return depth;
  endfunction

  localparam int unsigned IndexWidth = (max_depth() > 1) ? $clog2(max_depth()) : 1;
  localparam int unsigned OrderDepth = Cfg.AdaptiveDepth + Cfg.EscapeDepth + Cfg.ControlDepth;
  localparam bit WaitForTail = PortIndex == PortLocal;
  localparam bit FromNetwork = PortIndex != PortLocal;

  typedef logic [IndexWidth-1:0] index_t;

  // A head waiting for route compute
  typedef struct packed {
    lane_e  lane;
    index_t packet;
  } order_t;

  // Registered header of the oldest unrouted head, with the self compare, the
  // control-message rule and the lookup kind ready for route compute. A head
  // loaded in the cycle it was written takes its binding from the binding stage
  // next cycle (fresh).
  typedef struct packed {
    logic         valid;
    lane_e        lane;
    index_t       packet;
    node_t        dest;
    logic         phase;
    epoch_t       epoch;
    logic         at_self;
    logic         mailbox;
    logic         neighbour;
    net_mask_t    neighbour_port;
    lookup_kind_e kind;
    logic         escape_lane;
    logic         fresh;
    logic         bound;
    logic         bank;
  } candidate_t;

  // Head taken for recovery by the deadlock detector
  typedef struct packed {
    logic   valid;
    index_t packet;
    node_t  dest;
  } recovery_t;

  typedef enum logic [1:0] {
    CauseNone    = 2'd0,
    CauseHops    = 2'd1,
    CauseBlocked = 2'd2
  } recover_cause_e;

  // Lookup granted last cycle, answered this cycle, with the binding the route
  // must carry
  typedef struct packed {
    logic           valid;
    lane_e          lane;
    index_t         packet;
    recover_cause_e cause;
    logic           escape_lane;
    logic           bound;
    logic           bank;
  } flight_t;

  // Escape or control head written last cycle, bound this cycle
  typedef struct packed {
    logic   valid;
    lane_e  lane;
    index_t packet;
    logic   bound;
    logic   bank;
  } binding_t;

  // Lane signals
  logic       [NumLanes-1:0]                lane_write;
  logic       [NumLanes-1:0]                head_accept;
  index_t     [NumLanes-1:0]                head_packet;
  logic       [NumLanes-1:0]                lane_error;
  logic       [NumLanes-1:0]                lane_credit;
  logic       [NumLanes-1:0]                truncate;
  // Route compute reads the destination, phase, epoch and neighbour fields only
  /* verilator lint_off UNUSEDSIGNAL */
  kz_header_t [NumLanes-1:0]                read_header;
  kz_header_t [NumLanes-1:0]                front_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NumLanes-1:0]                read_at_self;
  logic       [NumLanes-1:0]                read_over_budget;
  logic       [NumLanes-1:0]                read_bound;
  logic       [NumLanes-1:0]                read_bank;
  index_t     [NumLanes-1:0]                front_packet;
  logic       [NumLanes-1:0]                front_at_self;
  logic       [NumLanes-1:0]                front_over_budget;
  logic       [NumLanes-1:0]                front_bound;
  logic       [NumLanes-1:0]                front_bank;
  logic       [NumLanes-1:0]                compute_valid;
  logic       [NumLanes-1:0]                response_valid;
  logic       [NumLanes-1:0]                bind_valid;
  logic       [NumLanes-1:0]                lane_timeout;
  logic       [NumLanes-1:0]                pop;
  logic       [NumLanes-1:0]                pop_head;
  logic       [NumLanes-1:0]                pop_tail;
  logic       [NumLanes-1:0]                pop_poison;
  logic       [NumLanes-1:0][DataWidth-1:0] pop_data;
  logic       [NumLanes-1:0]                leave;
  logic       [NumLanes-1:0]                leave_bank;

  // Receive side. A drop closes the open packets in the next cycle, which takes
  // no write, so every lane closes from settled state.
  logic rx_live_q;
  logic close_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_live_q <= 1'b0;
      close_q   <= 1'b0;
    end else begin
      rx_live_q <= rx_live_i;
      close_q   <= rx_live_q && !rx_live_i;
    end
  end

  // Lane decode
  logic flit_in;
  logic bad_lane;

  assign flit_in = flit_i.valid && rx_live_i && !close_q;
  assign bad_lane = flit_in && (flit_i.lane != LaneAdaptive) && (flit_i.lane != LaneEscape) &&
                    (flit_i.lane != LaneControl);

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_write
    assign lane_write[l] = flit_in && (flit_i.lane == lane_e'(l));
  end

  // Binding. A head is bound by the bank state of the cycle after its write, so
  // we compare its epoch at the write with the controller's next state and
  // register the result, which keeps the bank state off the route-compute
  // paths. Two live banks never share an epoch, and should they, the current
  // one is taken.
  binding_t                binding_q;
  logic     [NumBanks-1:0] next_match;
  logic                    next_bound;
  logic                    next_bank;
  logic                    bind_bound;
  logic                    bind_bank;
  logic     [NumBanks-1:0] bank_current;
  logic                    current_valid;
  logic                    current_bank;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign bank_current[b] = bank_i[b].state == BankCurrent;
  end

  assign bind_bound = binding_q.valid && binding_q.bound;
  assign bind_bank = binding_q.valid && binding_q.bank;
  assign current_valid = |bank_current;
  assign current_bank = bank_current[1];

  for (genvar l = 0; l < NumLanes; l++) begin : g_bind
    assign bind_valid[l] = binding_q.valid && (binding_q.lane == lane_e'(l));
  end

  // Route compute on the registered candidate
  candidate_t candidate_q;
  recovery_t  recovery_q;
  flight_t    flight_q;
  net_mask_t  minimal_ports;
  net_mask_t  live_minimal;
  logic       in_region;
  logic       direct;
  logic       needs_lookup;
  logic       neighbour_dead;
  logic       candidate_bound;
  logic       candidate_bank;
  kz_route_t  compute_route;
  logic       compute_parked;

  kz_route_minimal u_minimal (
    .self_i   (node_cfg_i.self),
    .dest_i   (candidate_q.dest),
    .radix_x_i(node_cfg_i.radix_x),
    .radix_y_i(node_cfg_i.radix_y),
    .radix_z_i(node_cfg_i.radix_z),
    .ports_o  (minimal_ports)
  );

  // The region flag may change under a waiting head, so it is read live, and so
  // are the live links. A minimal head with every minimal link down keeps the
  // whole minimal set and waits for a link or for the deadlock detector. Its
  // route is marked parked, so that the allocator does not hand it back for
  // dead outputs it was never meant to leave by yet.
  assign in_region = Cfg.DetourTable && region_i;
  assign direct = candidate_q.at_self || candidate_q.mailbox || candidate_q.neighbour;
  assign needs_lookup = !direct && ((candidate_q.kind != LookupDetour) || in_region);
  assign live_minimal = minimal_ports & link_live_i;
  assign neighbour_dead = (candidate_q.neighbour_port & link_live_i) == '0;
  assign candidate_bound = candidate_q.fresh ? bind_bound : candidate_q.bound;
  assign candidate_bank = candidate_q.fresh ? bind_bank : candidate_q.bank;

  always_comb begin
    compute_route       = '0;
    compute_route.bound = candidate_bound;
    compute_route.bank  = candidate_bank;
    if (candidate_q.at_self || candidate_q.mailbox) begin
      compute_route.ports    = port_mask_t'(1) << PortLocal;
      compute_route.lane     = candidate_q.lane;
      compute_route.to_local = 1'b1;
    end else if (candidate_q.neighbour && neighbour_dead) begin
      compute_route.ports       = port_mask_t'(1) << PortLocal;
      compute_route.lane        = LaneControl;
      compute_route.eject       = 1'b1;
      compute_route.eject_cause = EjectLostPath;
      compute_route.to_local    = 1'b1;
    end else if (candidate_q.neighbour) begin
      compute_route.ports = {candidate_q.neighbour_port, 1'b0};
      compute_route.lane  = LaneControl;
    end else begin
      compute_route.ports = {(live_minimal != '0) ? live_minimal : minimal_ports, 1'b0};
      compute_route.lane  = LaneAdaptive;
    end
  end

  assign compute_parked = !direct && (live_minimal == '0);

  // Lookup request, recovery first
  logic candidate_request;
  logic candidate_done;
  logic granted;
  logic recover_grant;

  assign candidate_request = candidate_q.valid && needs_lookup && !recovery_q.valid;

  always_comb begin
    lookup_req_o = '0;
    if (recovery_q.valid) begin
      lookup_req_o.valid = 1'b1;
      lookup_req_o.kind  = LookupRecover;
      lookup_req_o.lane  = LaneAdaptive;
      lookup_req_o.dest  = recovery_q.dest;
    end else begin
      lookup_req_o.valid = candidate_q.valid && needs_lookup;
      lookup_req_o.kind  = candidate_q.kind;
      lookup_req_o.lane  = candidate_q.lane;
      lookup_req_o.dest  = candidate_q.dest;
      lookup_req_o.phase = candidate_q.phase;
      // A recovered head routed again carries no stamp of its own yet, so it
      // asks with the epoch of the bank it is bound to
      lookup_req_o.epoch = candidate_q.escape_lane ? bank_i[candidate_bank].epoch :
          candidate_q.epoch;
      lookup_req_o.bound = candidate_bound;
      lookup_req_o.bank  = candidate_bank;
    end
  end

  assign granted = lookup_req_o.valid && lookup_gnt_i;
  assign recover_grant = granted && (lookup_req_o.kind == LookupRecover);
  assign candidate_done = candidate_q.valid &&
                          (!needs_lookup || (candidate_request && lookup_gnt_i));

  // Route results: the binding is the port's own, and a recovered head routed
  // again keeps the escape lane. A detour answer with no live port comes back
  // parked, and the head waits with the whole detour set.
  kz_route_t response_route;
  logic      response_store;

  always_comb begin
    response_route       = lookup_rsp_i.route;
    response_route.bound = flight_q.bound;
    response_route.bank  = flight_q.bank;
    if (flight_q.escape_lane) begin
      response_route.lane = LaneEscape;
    end
  end

  assign response_store = flight_q.valid && lookup_rsp_i.valid;

  for (genvar l = 0; l < NumLanes; l++) begin : g_route_write
    assign compute_valid[l] = candidate_q.valid && !needs_lookup &&
                              (candidate_q.lane == lane_e'(l));
    assign response_valid[l] = response_store && (flight_q.lane == lane_e'(l));
  end

  // Heads handed back by the allocator, one pending flag per lane
  logic   [NumLanes-1:0] reroute_q;
  logic   [NumLanes-1:0] reroute_pick;
  logic                  reroute_any;
  lane_e                 reroute_lane;

  always_comb begin
    reroute_pick = '0;
    reroute_lane = LaneAdaptive;
    for (int l = NumLanes - 1; l >= 0; l--) begin
      if (reroute_q[l]) begin
        reroute_pick = '0;
        reroute_pick[l] = 1'b1;
        reroute_lane = lane_e'(l);
      end
    end
  end

  assign reroute_any = |reroute_q;

  // Heads waiting behind the candidate, in arrival order
  logic candidate_free;
  logic new_head;
  order_t new_order;
  // Route compute reads the destination, hop count, phase, epoch and neighbour
  // fields only
  /* verilator lint_off UNUSEDSIGNAL */
  kz_header_t new_header;
  kz_header_t order_header;
  kz_header_t reroute_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic new_at_self;
  logic new_over_budget;
  logic order_at_self;
  logic order_over_budget;
  logic order_bound;
  logic order_bank;
  logic reroute_at_self;
  logic reroute_over_budget;
  logic reroute_bound;
  logic reroute_bank;
  index_t reroute_packet;
  logic order_push;
  logic order_pop;
  order_t order_head;
  logic order_empty;
  logic order_full;
  logic load_from_reroute;
  logic load_from_order;
  logic load_from_write;
  logic order_bound_now;
  index_t new_packet;
  logic [$clog2(OrderDepth+1)-1:0] order_count;

  // Lane selects as muxes, so a lane value of 3 never reads past the arrays
  always_comb begin
    new_packet          = '0;
    order_header        = read_header[LaneAdaptive];
    order_at_self       = read_at_self[LaneAdaptive];
    order_over_budget   = read_over_budget[LaneAdaptive];
    order_bound         = read_bound[LaneAdaptive];
    order_bank          = read_bank[LaneAdaptive];
    reroute_header      = front_header[LaneAdaptive];
    reroute_at_self     = front_at_self[LaneAdaptive];
    reroute_over_budget = front_over_budget[LaneAdaptive];
    reroute_bound       = front_bound[LaneAdaptive];
    reroute_bank        = front_bank[LaneAdaptive];
    reroute_packet      = front_packet[LaneAdaptive];
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (head_accept[l]) begin
        new_packet = head_packet[l];
      end
      if (order_head.lane == lane_e'(l)) begin
        order_header      = read_header[l];
        order_at_self     = read_at_self[l];
        order_over_budget = read_over_budget[l];
        order_bound       = read_bound[l];
        order_bank        = read_bank[l];
      end
      if (reroute_pick[l]) begin
        reroute_header      = front_header[l];
        reroute_at_self     = front_at_self[l];
        reroute_over_budget = front_over_budget[l];
        reroute_bound       = front_bound[l];
        reroute_bank        = front_bank[l];
        reroute_packet      = front_packet[l];
      end
    end
  end

  // Self and hop budget compares, made once as a head arrives and kept with it
  assign new_at_self = new_header.dest == node_cfg_i.self;
  assign new_over_budget = (node_cfg_i.hop_budget != '0) &&
                           (new_header.hops >= node_cfg_i.hop_budget);

  assign new_head = |head_accept;
  assign new_header = kz_header_t'(flit_i.data[HeaderWidth-1:0]);

  for (genvar b = 0; b < NumBanks; b++) begin : g_next_bank
    assign next_match[b] = (bank_next_i[b].state != BankFree) &&
        (bank_next_i[b].epoch == new_header.epoch);
  end

  assign next_bound = |next_match;
  assign next_bank = next_match[1] && (!next_match[0] || bank_next_i[1].state == BankCurrent);
  assign new_order = '{lane: flit_i.lane, packet: new_packet};
  assign candidate_free = !candidate_q.valid || candidate_done;
  assign load_from_reroute = candidate_free && reroute_any;
  assign load_from_order = candidate_free && !reroute_any && !order_empty;
  assign load_from_write = candidate_free && !reroute_any && order_empty && new_head;
  assign order_push = new_head && !load_from_write;
  assign order_pop = load_from_order;

  // The head written last cycle is bound in this one, so its record does not
  // have the binding yet
  assign order_bound_now = binding_q.valid && (binding_q.lane == order_head.lane) &&
                           (binding_q.packet == order_head.packet);

  kz_fifo #(
    .Depth (OrderDepth),
    .data_t(order_t)
  ) u_order (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (order_push),
    .wdata_i(new_order),
    .pop_i  (order_pop),
    .rdata_o(order_head),
    .empty_o(order_empty),
    .full_o (order_full),
    .count_o(order_count)
  );

  // The route-compute class of a head, from the compares made as it arrived.
  // A control head that arrived on a network port goes to the mailbox when it is
  // a neighbour message or the relay is not built. A neighbour message from the
  // local port leaves on the port it names, unbound. An adaptive head that is
  // bound was recovered before and is routed again on its bank's escape tree.
  // The header's source, hop count and flag bits are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic candidate_t candidate_of(input lane_e lane, input index_t packet,
                                              input kz_header_t header, input logic at_self,
                                              input logic over_budget, input logic fresh,
                                              input logic bound, input logic bank);
    candidate_t candidate;
    logic       escape;
    logic       control;
    logic       recovered;
    net_mask_t  neighbour_port;
    escape = lane != LaneAdaptive;
    control = lane == LaneControl;
    recovered = !escape && bound;
    neighbour_port = '0;
    for (int unsigned p = 1; p < NumPorts; p++) begin
      if (header.nbr_port == port_index_t'(p)) begin
        neighbour_port[p-1] = 1'b1;
      end
    end
    candidate = '{
        valid: 1'b1,
        lane: lane,
        packet: packet,
        dest: header.dest,
        phase: escape && header.phase,
        epoch: escape ? header.epoch : '0,
        at_self: at_self,
        mailbox: control && FromNetwork && (header.neighbour || !Cfg.ControlRelay),
        neighbour: control && !FromNetwork && header.neighbour,
        neighbour_port: neighbour_port,
        kind: (escape || recovered) ? LookupEscape : over_budget ? LookupRecover : LookupDetour,
        escape_lane: recovered,
        fresh: fresh,
        bound: bound,
        bank: bank
    };
    return candidate;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A head bound from the binding stage keeps the result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '0;
    end else if (load_from_reroute) begin
      candidate_q <= candidate_of(reroute_lane, reroute_packet, reroute_header, reroute_at_self,
                                  reroute_over_budget, 1'b0, reroute_bound, reroute_bank);
    end else if (load_from_order) begin
      candidate_q <= candidate_of(order_head.lane, order_head.packet, order_header, order_at_self,
                                  order_over_budget, 1'b0,
                                  order_bound_now ? bind_bound : order_bound,
                                  order_bound_now ? bind_bank : order_bank);
    end else if (load_from_write) begin
      candidate_q <= candidate_of(flit_i.lane, new_packet, new_header, new_at_self,
                                  new_over_budget, 1'b1, 1'b0, 1'b0);
    end else if (candidate_done) begin
      candidate_q.valid <= 1'b0;
    end else begin
      candidate_q.fresh <= 1'b0;
      candidate_q.bound <= candidate_bound;
      candidate_q.bank  <= candidate_bank;
    end
  end

  // Binding stage, recovery and the lookup in flight
  logic bindable;

  assign bindable = (flit_i.lane == LaneEscape) ||
                    ((flit_i.lane == LaneControl) && (FromNetwork || !new_header.neighbour));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      binding_q  <= '0;
      reroute_q  <= '0;
      recovery_q <= '0;
      flight_q   <= '0;
    end else begin
      binding_q <= '{
          valid: new_head && bindable,
          lane: flit_i.lane,
          packet: new_packet,
          bound: next_bound,
          bank: next_bank
      };
      reroute_q <= (reroute_q & ~(load_from_reroute ? reroute_pick : '0)) | reroute_i;
      if (recover_i[LaneAdaptive]) begin
        recovery_q <= '{
            valid: 1'b1,
            packet: front_packet[LaneAdaptive],
            dest: front_header[LaneAdaptive].dest
        };
      end else if (recovery_q.valid && lookup_gnt_i) begin
        recovery_q.valid <= 1'b0;
      end
      flight_q.valid <= granted;
      if (granted) begin
        flight_q.bound <= current_valid;
        flight_q.bank  <= current_bank;
        if (recovery_q.valid) begin
          flight_q.lane        <= LaneAdaptive;
          flight_q.packet      <= recovery_q.packet;
          flight_q.cause       <= CauseBlocked;
          flight_q.escape_lane <= 1'b0;
        end else begin
          flight_q.lane        <= candidate_q.lane;
          flight_q.packet      <= candidate_q.packet;
          flight_q.cause       <= (candidate_q.kind == LookupRecover) ? CauseHops : CauseNone;
          flight_q.escape_lane <= candidate_q.escape_lane;
          if (candidate_q.kind != LookupRecover) begin
            flight_q.bound <= candidate_bound;
            flight_q.bank  <= candidate_bank;
          end
        end
      end
    end
  end

  // Lanes
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    localparam int unsigned LaneDepth = lane_depth(l);
    localparam int unsigned LaneWidth = (LaneDepth > 1) ? $clog2(LaneDepth) : 1;

    logic [LaneWidth-1:0] lane_head_packet;
    logic [LaneWidth-1:0] lane_front_packet;

    assign head_packet[l]  = index_t'(lane_head_packet);
    assign front_packet[l] = index_t'(lane_front_packet);
    assign lane_timeout[l] = (l != LaneAdaptive) && timeout_i[l];

    kz_input_lane #(
      .Depth      (LaneDepth),
      .WaitForTail(WaitForTail)
    ) u_lane (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_i            (lane_write[l]),
      .write_head_i       (flit_i.head),
      .write_tail_i       (flit_i.tail),
      .write_poison_i     (flit_i.poison),
      .write_data_i       (flit_i.data),
      .write_dest_i       (new_header.dest),
      .write_phase_i      (new_header.phase),
      .write_epoch_i      (new_header.epoch),
      .write_at_self_i    (new_at_self),
      .write_over_budget_i(new_over_budget),
      .write_neighbour_i  (new_header.neighbour),
      .write_nbr_port_i   (new_header.nbr_port),
      .head_accept_o      (head_accept[l]),
      .head_packet_o      (lane_head_packet),
      .error_o            (lane_error[l]),
      .close_i            (close_q),
      .truncate_o         (truncate[l]),
      .tx_live_i          (tx_live_i),
      .credit_o           (lane_credit[l]),
      .read_packet_i      (order_head.packet[LaneWidth-1:0]),
      .read_header_o      (read_header[l]),
      .read_at_self_o     (read_at_self[l]),
      .read_over_budget_o (read_over_budget[l]),
      .read_bound_o       (read_bound[l]),
      .read_bank_o        (read_bank[l]),
      .front_packet_o     (lane_front_packet),
      .front_header_o     (front_header[l]),
      .front_at_self_o    (front_at_self[l]),
      .front_over_budget_o(front_over_budget[l]),
      .front_bound_o      (front_bound[l]),
      .front_bank_o       (front_bank[l]),
      .bind_valid_i       (bind_valid[l]),
      .bind_packet_i      (binding_q.packet[LaneWidth-1:0]),
      .bind_bound_i       (bind_bound),
      .bind_bank_i        (bind_bank),
      .compute_valid_i    (compute_valid[l]),
      .compute_packet_i   (candidate_q.packet[LaneWidth-1:0]),
      .compute_route_i    (compute_route),
      .compute_parked_i   (compute_parked),
      .response_valid_i   (response_valid[l]),
      .response_packet_i  (flight_q.packet[LaneWidth-1:0]),
      .response_route_i   (response_route),
      .response_parked_i  (lookup_rsp_i.parked),
      .recover_i          ((l == LaneAdaptive) && recover_i[l]),
      .reroute_i          (reroute_i[l]),
      .timeout_i          (lane_timeout[l]),
      .front_o            (front_o[l]),
      .front_parked_o     (parked_o[l]),
      .grant_i            (grant_i[l]),
      .pop_o              (pop[l]),
      .pop_head_o         (pop_head[l]),
      .pop_tail_o         (pop_tail[l]),
      .pop_poison_o       (pop_poison[l]),
      .pop_data_o         (pop_data[l]),
      .leave_o            (leave[l]),
      .leave_bank_o       (leave_bank[l])
    );
  end

  // Crossbar input, at most one lane pops per cycle
  always_comb begin
    xbar_flit_o = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (pop[l]) begin
        xbar_flit_o.valid  = 1'b1;
        xbar_flit_o.lane   = lane_e'(l);
        xbar_flit_o.head   = pop_head[l];
        xbar_flit_o.tail   = pop_tail[l];
        xbar_flit_o.poison = pop_poison[l];
        xbar_flit_o.data   = pop_data[l];
      end
    end
  end

  // Credit return
  always_comb begin
    credit_o = '0;
    credit_o.credit = lane_credit;
  end

  // Resident counts: a binding and a recovery grant count in, a bound tail that
  // leaves counts out
  always_comb begin
    count_o = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      count_o.inc[b] = DeltaWidth'(bind_bound && (bind_bank == 1'(b))) +
                       DeltaWidth'(recover_grant && current_valid && (current_bank == 1'(b)));
      for (int unsigned l = 0; l < NumLanes; l++) begin
        count_o.dec[b] = count_o.dec[b] + DeltaWidth'(leave[l] && (leave_bank[l] == 1'(b)));
      end
    end
  end

  // Events. Packets closed together and ejections that coincide are owed and
  // pulsed one per cycle.
  localparam int unsigned OwedWidth = 3;

  typedef logic [OwedWidth-1:0] owed_t;

  function automatic owed_t count_ones(input logic [NumLanes-1:0] bits);
    owed_t ones = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      ones = ones + owed_t'(bits[l]);
    end
    return ones;
  endfunction

  kz_port_events_t events_q;
  owed_t           truncate_owed_q;
  owed_t           timeout_owed_q;
  owed_t           eject_owed_q;
  owed_t           truncate_due;
  owed_t           timeout_due;
  owed_t           eject_due;
  logic            compute_eject;
  logic            response_eject;

  assign compute_eject = (|compute_valid) && compute_route.eject;
  assign response_eject = response_store && lookup_rsp_i.route.eject;
  assign truncate_due = truncate_owed_q + count_ones(truncate);
  assign timeout_due = timeout_owed_q + count_ones(lane_timeout);
  assign eject_due = eject_owed_q + owed_t'(compute_eject) + owed_t'(response_eject);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q        <= '0;
      truncate_owed_q <= '0;
      timeout_owed_q  <= '0;
      eject_owed_q    <= '0;
    end else begin
      events_q.link_error <= (|lane_error) || bad_lane;
      events_q.dead_dest <= response_store && lookup_rsp_i.route.discard;
      events_q.recover_hops <= response_store && (flight_q.cause == CauseHops);
      events_q.recover_blocked <= response_store && (flight_q.cause == CauseBlocked);
      events_q.truncate <= truncate_due != '0;
      events_q.eject_timeout <= timeout_due != '0;
      events_q.eject <= eject_due != '0;
      truncate_owed_q <= truncate_due - owed_t'(truncate_due != '0);
      timeout_owed_q <= timeout_due - owed_t'(timeout_due != '0);
      eject_owed_q <= eject_due - owed_t'(eject_due != '0);
    end
  end

  assign events_o = events_q;

  // Assertions
`ifndef SYNTHESIS
  // Bound packets held per bank, to check the releases against
  int unsigned resident[NumBanks];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        resident[b] <= 0;
      end
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        resident[b] <= resident[b] + 32'(count_o.inc[b]) - 32'(count_o.dec[b]);
      end
    end
  end

  // verilog_format: off
  a_one_grant : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(grant_i));
  a_recover_adaptive_only : assert property (@(posedge clk_i) disable iff (!rst_ni)
    recover_i[NumLanes-1:1] == '0);
  a_one_recovery : assert property (@(posedge clk_i) disable iff (!rst_ni)
    recover_i[LaneAdaptive] |-> !recovery_q.valid);
  a_grant_requested : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_gnt_i |-> lookup_req_o.valid);
  a_response_follows_grant : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_rsp_i.valid == flight_q.valid);
  a_response_lane : assert property (@(posedge clk_i) disable iff (!rst_ni)
    flight_q.valid |-> lookup_rsp_i.lane == flight_q.lane);
  a_one_head : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(head_accept));
  a_order_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_push |-> !order_full || order_pop);
  a_order_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(order_count) + 32'(candidate_q.valid) <= OrderDepth);
  a_one_pop : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(pop));
  a_pop_follows_grant : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop == $past(grant_i));
  // Reroute, timeout and counts
  a_no_reroute_granted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reroute_i & grant_i) == '0);
  a_reroute_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reroute_i & reroute_q) == '0);
  a_timeout_escape_only : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !timeout_i[LaneAdaptive]);
  a_bank_next : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ##1 bank_i == $past(bank_next_i));
  a_no_timeout_granted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (timeout_i & grant_i) == '0);
  a_release_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_o.dec[0]) <= resident[0] + 32'(count_o.inc[0]) &&
    32'(count_o.dec[1]) <= resident[1] + 32'(count_o.inc[1]));
  a_owed_fits : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(truncate_due) < 2 ** OwedWidth - 1 && 32'(timeout_due) < 2 ** OwedWidth - 1 &&
    32'(eject_due) < 2 ** OwedWidth - 1);
  // verilog_format: on
`endif

endmodule
