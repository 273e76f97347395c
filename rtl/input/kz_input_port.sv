// Input port: three lanes, route compute and the lookup handshake
//
// Each lane buffers its flits and keeps a record per packet, and presents its
// next flit to the allocator from a register. Heads are routed one per cycle in
// arrival order from a registered copy of the oldest unrouted header: to the local
// port when the destination is this node, minimal on the adaptive lane outside a
// fault region, and through the shared table lookup otherwise. A head taken for
// recovery goes back to the lookup ahead of new heads.
module kz_input_port
  import kz_pkg::*;
#(
  parameter kz_cfg_t     Cfg       = KzDefaultCfg,
  parameter type         flit_t    = kz_flit_t,
  parameter type         credit_t  = kz_credit_t,
  parameter int unsigned PortIndex = 0
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  flit_t                          flit_i,
  output credit_t                        credit_o,
  input  logic                           rx_live_i,
  input  logic                           tx_live_i,
  // The port reads the node address, the radices and the hop budget only
  /* verilator lint_off UNUSEDSIGNAL */
  input  kz_node_cfg_t                   node_cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                           region_i,
  // Binding and dead outputs are not used yet
  /* verilator lint_off UNUSEDSIGNAL */
  input  kz_bank_t        [NumBanks-1:0] bank_i,
  input  net_mask_t                      link_live_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output kz_lookup_req_t                 lookup_req_o,
  input  logic                           lookup_gnt_i,
  input  kz_lookup_rsp_t                 lookup_rsp_i,
  output kz_vc_front_t    [NumLanes-1:0] front_o,
  input  logic            [NumLanes-1:0] grant_i,
  input  logic            [NumLanes-1:0] recover_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic            [NumLanes-1:0] reroute_i,
  input  logic            [NumLanes-1:0] timeout_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output kz_resident_delta_t             count_o,
  output flit_t                          xbar_flit_o,
  output kz_port_events_t                events_o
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

  typedef logic [IndexWidth-1:0] index_t;

  // A head waiting for route compute
  typedef struct packed {
    lane_e  lane;
    index_t packet;
  } order_t;

  // Registered header of the oldest unrouted head, with the self compare and the
  // lookup kind ready for route compute. Phase and epoch are kept for escape
  // lookups only.
  typedef struct packed {
    logic         valid;
    lane_e        lane;
    index_t       packet;
    node_t        dest;
    logic         phase;
    epoch_t       epoch;
    logic         at_self;
    lookup_kind_e kind;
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

  // Lookup granted last cycle, answered this cycle
  typedef struct packed {
    logic           valid;
    lane_e          lane;
    index_t         packet;
    recover_cause_e cause;
  } flight_t;

  // Lane signals
  logic       [NumLanes-1:0]                lane_write;
  logic       [NumLanes-1:0]                head_accept;
  index_t     [NumLanes-1:0]                head_packet;
  logic       [NumLanes-1:0]                lane_error;
  logic       [NumLanes-1:0]                lane_credit;
  kz_header_t [NumLanes-1:0]                read_header;
  logic       [NumLanes-1:0]                read_at_self;
  logic       [NumLanes-1:0]                read_over_budget;
  // Recovery reads the front packet of the adaptive lane only
  /* verilator lint_off UNUSEDSIGNAL */
  index_t     [NumLanes-1:0]                front_packet;
  node_t      [NumLanes-1:0]                front_dest;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NumLanes-1:0]                compute_valid;
  logic       [NumLanes-1:0]                response_valid;
  logic       [NumLanes-1:0]                pop;
  logic       [NumLanes-1:0]                pop_head;
  logic       [NumLanes-1:0]                pop_tail;
  logic       [NumLanes-1:0]                pop_poison;
  logic       [NumLanes-1:0][DataWidth-1:0] pop_data;

  // Lane decode
  logic                                     flit_in;
  logic                                     bad_lane;

  assign flit_in = flit_i.valid && rx_live_i;
  assign bad_lane = flit_in && (flit_i.lane != LaneAdaptive) && (flit_i.lane != LaneEscape) &&
                    (flit_i.lane != LaneControl);

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_write
    assign lane_write[l] = flit_in && (flit_i.lane == lane_e'(l));
  end

  // Route compute on the registered candidate
  candidate_t candidate_q;
  recovery_t  recovery_q;
  flight_t    flight_q;
  net_mask_t  minimal_ports;
  logic       in_region;
  logic       needs_lookup;
  kz_route_t  compute_route;

  kz_route_minimal u_minimal (
    .self_i   (node_cfg_i.self),
    .dest_i   (candidate_q.dest),
    .radix_x_i(node_cfg_i.radix_x),
    .radix_y_i(node_cfg_i.radix_y),
    .radix_z_i(node_cfg_i.radix_z),
    .ports_o  (minimal_ports)
  );

  // The region flag may change under a waiting head, so it is read live
  assign in_region = Cfg.DetourTable && region_i;
  assign needs_lookup = !candidate_q.at_self && ((candidate_q.kind != LookupDetour) || in_region);

  always_comb begin
    compute_route = '0;
    if (candidate_q.at_self) begin
      compute_route.ports    = port_mask_t'(1) << PortLocal;
      compute_route.lane     = candidate_q.lane;
      compute_route.to_local = 1'b1;
    end else begin
      compute_route.ports = {minimal_ports, 1'b0};
      compute_route.lane  = LaneAdaptive;
    end
  end

  // Lookup request, recovery first
  logic candidate_request;
  logic candidate_done;
  logic granted;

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
      lookup_req_o.epoch = candidate_q.epoch;
    end
  end

  assign granted = lookup_req_o.valid && lookup_gnt_i;
  assign candidate_done = candidate_q.valid &&
                          (!needs_lookup || (candidate_request && lookup_gnt_i));

  for (genvar l = 0; l < NumLanes; l++) begin : g_route_write
    assign compute_valid[l] = candidate_q.valid && !needs_lookup &&
                              (candidate_q.lane == lane_e'(l));
    assign response_valid[l] = flight_q.valid && lookup_rsp_i.valid &&
                               (flight_q.lane == lane_e'(l));
  end

  // Heads waiting behind the candidate, in arrival order
  logic candidate_free;
  logic new_head;
  order_t new_order;
  // Route compute reads the destination, hop count, phase and epoch only
  /* verilator lint_off UNUSEDSIGNAL */
  kz_header_t new_header;
  kz_header_t order_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic new_at_self;
  logic new_over_budget;
  logic order_at_self;
  logic order_over_budget;
  logic order_push;
  logic order_pop;
  order_t order_head;
  logic order_empty;
  logic order_full;
  logic load_from_order;
  logic load_from_write;
  index_t new_packet;
  logic [$clog2(OrderDepth+1)-1:0] order_count;

  // Lane selects as muxes, so a lane value of 3 never reads past the arrays
  always_comb begin
    new_packet        = '0;
    order_header      = read_header[LaneAdaptive];
    order_at_self     = read_at_self[LaneAdaptive];
    order_over_budget = read_over_budget[LaneAdaptive];
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (head_accept[l]) begin
        new_packet = head_packet[l];
      end
      if (order_head.lane == lane_e'(l)) begin
        order_header      = read_header[l];
        order_at_self     = read_at_self[l];
        order_over_budget = read_over_budget[l];
      end
    end
  end

  // Self and hop budget compares, made once as a head arrives and kept with it
  assign new_at_self = new_header.dest == node_cfg_i.self;
  assign new_over_budget = (node_cfg_i.hop_budget != '0) &&
                           (new_header.hops >= node_cfg_i.hop_budget);

  assign new_head = |head_accept;
  assign new_header = kz_header_t'(flit_i.data[HeaderWidth-1:0]);
  assign new_order = '{lane: flit_i.lane, packet: new_packet};
  assign candidate_free = !candidate_q.valid || candidate_done;
  assign load_from_order = candidate_free && !order_empty;
  assign load_from_write = candidate_free && order_empty && new_head;
  assign order_push = new_head && !load_from_write;
  assign order_pop = load_from_order;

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

  // The lookup kind, from the compares made as the head arrived. The header's
  // source, hop count and flag bits are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic candidate_t candidate_of(input lane_e lane, input index_t packet,
                                              input kz_header_t header, input logic at_self,
                                              input logic over_budget);
    candidate_t candidate;
    logic       escape;
    escape = lane != LaneAdaptive;
    candidate = '{
        valid: 1'b1,
        lane: lane,
        packet: packet,
        dest: header.dest,
        phase: escape && header.phase,
        epoch: escape ? header.epoch : '0,
        at_self: at_self,
        kind: escape ? LookupEscape : over_budget ? LookupRecover : LookupDetour
    };
    return candidate;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '0;
    end else if (load_from_order) begin
      candidate_q <= candidate_of(order_head.lane, order_head.packet, order_header, order_at_self,
                                  order_over_budget);
    end else if (load_from_write) begin
      candidate_q <= candidate_of(flit_i.lane, new_packet, new_header, new_at_self,
                                  new_over_budget);
    end else if (candidate_done) begin
      candidate_q.valid <= 1'b0;
    end
  end

  // Recovery and the lookup in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovery_q <= '0;
      flight_q   <= '0;
    end else begin
      if (recover_i[LaneAdaptive]) begin
        recovery_q <= '{
            valid: 1'b1,
            packet: front_packet[LaneAdaptive],
            dest: front_dest[LaneAdaptive]
        };
      end else if (recovery_q.valid && lookup_gnt_i) begin
        recovery_q.valid <= 1'b0;
      end
      flight_q.valid <= granted;
      if (granted) begin
        if (recovery_q.valid) begin
          flight_q.lane   <= LaneAdaptive;
          flight_q.packet <= recovery_q.packet;
          flight_q.cause  <= CauseBlocked;
        end else begin
          flight_q.lane   <= candidate_q.lane;
          flight_q.packet <= candidate_q.packet;
          flight_q.cause  <= (candidate_q.kind == LookupRecover) ? CauseHops : CauseNone;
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
      .head_accept_o      (head_accept[l]),
      .head_packet_o      (lane_head_packet),
      .error_o            (lane_error[l]),
      .tx_live_i          (tx_live_i),
      .credit_o           (lane_credit[l]),
      .read_packet_i      (order_head.packet[LaneWidth-1:0]),
      .read_header_o      (read_header[l]),
      .read_at_self_o     (read_at_self[l]),
      .read_over_budget_o (read_over_budget[l]),
      .front_packet_o     (lane_front_packet),
      .front_dest_o       (front_dest[l]),
      .compute_valid_i    (compute_valid[l]),
      .compute_packet_i   (candidate_q.packet[LaneWidth-1:0]),
      .compute_route_i    (compute_route),
      .response_valid_i   (response_valid[l]),
      .response_packet_i  (flight_q.packet[LaneWidth-1:0]),
      .response_route_i   (lookup_rsp_i.route),
      .recover_i          ((l == LaneAdaptive) && recover_i[l]),
      .front_o            (front_o[l]),
      .grant_i            (grant_i[l]),
      .pop_o              (pop[l]),
      .pop_head_o         (pop_head[l]),
      .pop_tail_o         (pop_tail[l]),
      .pop_poison_o       (pop_poison[l]),
      .pop_data_o         (pop_data[l])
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

  // Events
  logic            response_store;
  kz_port_events_t events_q;

  assign response_store = flight_q.valid && lookup_rsp_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q.link_error <= (|lane_error) || bad_lane;
      events_q.dead_dest <= response_store && lookup_rsp_i.route.discard;
      events_q.eject <= response_store && lookup_rsp_i.route.eject;
      events_q.recover_hops <= response_store && (flight_q.cause == CauseHops);
      events_q.recover_blocked <= response_store && (flight_q.cause == CauseBlocked);
    end
  end

  assign events_o = events_q;

  // Resident counts
  assign count_o = '0;

  // Assertions
`ifndef SYNTHESIS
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
  // verilog_format: on
`endif

endmodule
