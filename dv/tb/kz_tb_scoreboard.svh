// Network scoreboard: follows every packet from injection over each hop to delivery or loss

// Router counters the scoreboard predicts, each as a range
typedef enum int {
  ExpectTruncate,
  ExpectDrain,
  ExpectDrainFlit,
  ExpectPoison,
  ExpectDeadDest,
  ExpectEject,
  ExpectTimeout
} kz_tb_expect_e;

localparam int NumExpect = 7;

// What link faults, resets and node deaths did to one packet. A struct, because objects made in
// the agents' process would change its random stream.
typedef struct {
  // A flit was lost or cut off, so the packet is never delivered whole
  bit broken;
  // Nothing of it reaches an egress, so no poison discard is counted for it
  bit vanished;
  // A poisoned tail may come at any beat up to this one
  int cut_beat;
  // Router whose output went down while the head waited inside it, and which drop that was
  int exposed_at;
  int exposed_drop;
  bit to_dead;
  bit control;
  // The head is inside at_node, not on the link toward it
  bit arrived;
  int tail_node;
  int unsigned tail_cycle;
  int epoch;
} kz_tb_fate;

class kz_tb_scoreboard;
  localparam int MaxHiddenHeads = 3;

  kz_topology     topo;
  kz_fw_tables    tables;
  kz_route_model  model;
  int             node_of[];
  int             index_of[int];

  // Router settings the checks depend on
  int threshold;
  int hop_budget;
  int epoch;
  int hop_limit;

  // Tables of every epoch a router may still use
  kz_fw_tables    epoch_tables[int];
  kz_route_model  epoch_models[int];
  bit             epoch_changing;

  kz_tb_packet packets[int unsigned];
  kz_tb_fate   fates[int unsigned];
  bit          finished_ids[int unsigned];
  bit          lost_ids[int unsigned];
  int          lost_length[int unsigned];
  int unsigned next_id = 1;

  // Open packet per link end and lane at the sender's pins, for framing and body checks
  int unsigned open_id    [kz_tb_pkg::MaxEnds][kz_pkg::NumLanes];
  int          open_beat  [kz_tb_pkg::MaxEnds][kz_pkg::NumLanes];
  bit          open_broken[kz_tb_pkg::MaxEnds][kz_pkg::NumLanes];

  // Packet being drained after the sender's link_up fell, for the flits still shown
  int unsigned drain_id   [kz_tb_pkg::MaxEnds][kz_pkg::NumLanes];
  int          drain_beat [kz_tb_pkg::MaxEnds][kz_pkg::NumLanes];
  int unsigned drained_ids[kz_tb_pkg::MaxEnds][$];
  int          drained_rest[kz_tb_pkg::MaxEnds][$];
  int unsigned down_cycle[kz_tb_pkg::MaxEnds];

  // Drained packets whose tail was still on its way to the sender when the link came back
  int          awaiting_tail[int unsigned];

  // Flits on the wire, and the packet open at the receiver, per sending end
  int unsigned flight_id  [kz_tb_pkg::MaxEnds][$];
  int          flight_beat[kz_tb_pkg::MaxEnds][$];
  int unsigned recv_id    [kz_tb_pkg::MaxEnds][kz_pkg::NumLanes];
  int          recv_beat  [kz_tb_pkg::MaxEnds][kz_pkg::NumLanes];

  // Router state seen by the fault model
  bit [5:0]    down_ever[int];
  int unsigned drops_at_end[int];
  bit          in_reset[int];
  bit          bitmap_stale[int];
  int unsigned expect_lo[int];
  int unsigned expect_hi[int];

  // Outcomes
  int unsigned created;
  int unsigned injected;
  int unsigned delivered;
  int unsigned ejected;
  int unsigned lost;
  int unsigned flits_delivered;
  int unsigned hops_seen;
  int unsigned escape_hops;
  int unsigned recoveries;
  int unsigned recoveries_at[int];
  int unsigned ejections_at[int];
  int unsigned dead_drops;
  int unsigned dead_drops_at[int];

  // Fault outcomes
  int unsigned truncations;
  int unsigned drains;
  int unsigned hidden_drains;
  int unsigned reset_losses;
  int unsigned dead_losses;
  int unsigned broken_losses;
  int unsigned exposures;
  int unsigned escape_exposures;
  int unsigned drains_over_return;
  int unsigned mailbox_delivered;
  int unsigned trips;
  int unsigned last_trip_cycle;
  int unsigned trip_ids[$];
  int unsigned last_activity;
  bit          fault_trace;

  // Set by a test to catch the next escape head that arrives at a router with a network port to
  // take, which is then recorded
  bit          watch_escape;
  int          watch_node;
  int          watch_port;
  int unsigned watch_id;

  // Per-hop head latency at routers the head entered from a link: plain route or table route
  int unsigned hop_latency_plain[int];
  int unsigned hop_latency_table[int];
  bit          check_hop_latency;

  // Measurement window
  bit          measuring;
  int unsigned window_flits;
  int unsigned window_packets;
  longint      window_latency_sum;
  int unsigned window_latency_max;

  // Traces for directed tests
  bit          trace;
  int unsigned head_cycles[int][$];
  int unsigned egress_cycles[int][$];
  int unsigned inject_cycles[int][$];

  function new(kz_topology topo, int node_of[]);
    this.topo = topo;
    this.node_of = node_of;
    foreach (node_of[i]) index_of[node_of[i]] = i;
  endfunction

  function void use_tables(kz_fw_tables tables, kz_route_model model, int threshold,
                           int hop_budget, int epoch);
    this.threshold = threshold;
    this.hop_budget = hop_budget;
    epoch_tables.delete();
    epoch_models.delete();
    epoch_changing = 0;
    add_epoch(tables, model, epoch);
  endfunction

  // A new epoch becomes the current one, and the older ones stay usable
  function void add_epoch(kz_fw_tables tables, kz_route_model model, int epoch);
    this.tables = tables;
    this.model = model;
    this.epoch = epoch;
    epoch_tables[epoch] = tables;
    epoch_models[epoch] = model;
    hop_limit = 0;
    foreach (epoch_tables[e])
      if (hop_budget + epoch_tables[e].diameter() > hop_limit)
        hop_limit = hop_budget + epoch_tables[e].diameter();
  endfunction

  function void error(string text);
    kz_tb_pkg::tb_error(text);
  endfunction

  function int end_of(int index, int port);
    return index * kz_pkg::NumNetPorts + port - 1;
  endfunction

  function kz_tb_fate fate_of(int unsigned id);
    if (!fates.exists(id)) begin
      kz_tb_fate fate;
      fate.broken = 0;
      fate.vanished = 0;
      fate.cut_beat = kz_pkg::MaxPacketFlits;
      fate.exposed_at = -1;
      fate.exposed_drop = -1;
      fate.to_dead = 0;
      fate.control = 0;
      fate.arrived = 0;
      fate.tail_node = -1;
      fate.tail_cycle = 0;
      fate.epoch = -1;
      fates[id] = fate;
    end
    return fates[id];
  endfunction

  function kz_tb_packet create(int src, int dest, int length, int unsigned cycle);
    kz_tb_packet packet = new(next_id, src, dest, length, cycle);
    next_id++;
    created++;
    packets[packet.id] = packet;
    return packet;
  endfunction

  // A one-flit control message, sent through the mailbox with the packet's head payload
  function kz_tb_packet create_control(int src, int dest, int unsigned cycle);
    kz_tb_packet packet = create(src, dest, 1, cycle);
    void'(fate_of(packet.id));
    packet.in_lane = int'(kz_pkg::LaneControl);
    fates[packet.id].control = 1;
    return packet;
  endfunction

  function void on_inject(kz_tb_packet packet, int index, int unsigned cycle);
    void'(fate_of(packet.id));
    if (packet.state != PacketQueued) begin
      error($sformatf("%s injected twice", packet.describe()));
      return;
    end
    packet.state = PacketInFlight;
    packet.inject_cycle = cycle;
    injected++;
    fates[packet.id].arrived = 1;
    fates[packet.id].tail_node = packet.src;
    fates[packet.id].tail_cycle = cycle;
    last_activity = cycle;

    // A packet to a dead node is dropped by its source router and counted there, once the
    // source holds the bitmap that marks the node
    if (model.dest_dead(packet.dest)) begin
      if (bitmap_stale.exists(packet.src)) begin
        fates[packet.id].to_dead = 1;
      end else begin
        packet.state = PacketLost;
        dead_drops++;
        dead_drops_at[packet.src]++;
        expect_count(packet.src, ExpectDeadDest, 1, 1);
        lost_ids[packet.id] = 1;
        packets.delete(packet.id);
        return;
      end
    end
    if (trace) inject_cycles[index].push_back(cycle);
  endfunction

  // Counter expectations, per router and cause
  function void expect_count(int node, kz_tb_expect_e what, int unsigned low, int unsigned high);
    int key = node * 8 + int'(what);
    if (in_reset.exists(node)) return;
    if (!expect_lo.exists(key)) begin
      expect_lo[key] = 0;
      expect_hi[key] = 0;
    end
    expect_lo[key] += low;
    expect_hi[key] += high;
  endfunction

  function void expected_range(int node, kz_tb_expect_e what, output int unsigned low,
                               output int unsigned high);
    int key = node * 8 + int'(what);
    low = expect_lo.exists(key) ? expect_lo[key] : 0;
    high = expect_hi.exists(key) ? expect_hi[key] : 0;
  endfunction

  function void clear_expected(int node);
    for (int what = 0; what < NumExpect; what++) begin
      expect_lo.delete(node * 8 + what);
      expect_hi.delete(node * 8 + what);
    end
  endfunction

  // A packet still counted as in flight: not one that a fault may have taken
  function bit excused(int unsigned id);
    kz_tb_fate fate;
    if (!fates.exists(id)) return 0;
    fate = fates[id];
    return fate.broken || fate.to_dead || fate.exposed_at >= 0;
  endfunction

  function void lose(int unsigned id);
    lost_ids[id] = 1;
    lost_length[id] = packets[id].length;
    packets[id].state = PacketLost;
    packets.delete(id);
    lost++;
  endfunction

  // Flits at the sender's pins: while its link_up is high a flit is sent, though it is lost
  // when the link has already broken. After link_up falls it belongs to a drained packet.
  function void on_link_pin(int index, int port, kz_pkg::kz_flit_t flit, bit up, bit entered,
                            int unsigned cycle);
    int link_end = end_of(index, port);
    int lane = int'(flit.lane);
    int node = node_of[index];

    last_activity = cycle;
    if (lane >= kz_pkg::NumLanes) begin
      error($sformatf("node %03h port %0d: flit on lane %0d", node, port, lane));
      return;
    end
    if (!up) begin
      on_grace_flit(index, port, flit, cycle);
      return;
    end

    if (flit.head) begin
      int unsigned id = flit.data[kz_tb_packet::IdLsb+:32];
      if (open_id[link_end][lane] != 0)
        error($sformatf("node %03h port %0d lane %0d: head of %0d inside packet %0d", node, port,
                        lane, id, open_id[link_end][lane]));
      if (trace) head_cycles[link_end].push_back(cycle);
      open_broken[link_end][lane] = fates.exists(id) && fates[id].broken;
      check_hop(index, port, flit, cycle);
      open_id[link_end][lane] = flit.tail ? 0 : id;
      open_beat[link_end][lane] = 1;
      carry_flit(link_end, id, 0, entered);
      return;
    end

    if (open_id[link_end][lane] == 0) begin
      error($sformatf("node %03h port %0d lane %0d: body flit with no open packet", node, port,
                      lane));
      carry_flit(link_end, 0, -1, entered);
      return;
    end
    begin
      int unsigned id = open_id[link_end][lane];
      int beat = open_beat[link_end][lane];
      check_body(node, port, id, beat, flit);
      open_beat[link_end][lane] = beat + 1;
      if (flit.tail) open_id[link_end][lane] = 0;
      carry_flit(link_end, id, beat, entered);
    end
  endfunction

  // Kept for the link hook of the package
  function void on_link_flit(int index, int port, kz_pkg::kz_flit_t flit, int unsigned cycle);
    on_link_pin(index, port, flit, 1'b1, 1'b1, cycle);
  endfunction

  function void check_body(int node, int port, int unsigned id, int beat, kz_pkg::kz_flit_t flit);
    int length = packets.exists(id) ? packets[id].length : 0;
    bit broken = fates.exists(id) && fates[id].broken;

    // The rest of a packet lost with a reset router still leaves its upstream neighbour
    if (!packets.exists(id) && lost_length.exists(id)) return;
    if (flit.poison) begin
      if (!flit.tail)
        error($sformatf("node %03h port %0d: poisoned flit of packet %0d at beat %0d is no tail",
                        node, port, id, beat));
      else if (!broken)
        error($sformatf("node %03h port %0d: poisoned tail of packet %0d, which lost no flit",
                        node, port, id));
      else if (beat > fates[id].cut_beat)
        error($sformatf("node %03h port %0d: poisoned tail of packet %0d at beat %0d, cut after %0d flits",
                        node, port, id, beat, fates[id].cut_beat));
      return;
    end
    if (flit.data != kz_tb_packet::body_beat(id, beat) && broken)
      error($sformatf("node %03h port %0d: beat %0d of packet %0d is another packet's flit; it was cut by a link drop and never closed with a poisoned tail",
                      node, port, beat, id));
    else if (flit.data != kz_tb_packet::body_beat(id, beat))
      error($sformatf("node %03h port %0d: beat %0d of packet %0d corrupted", node, port, beat, id));
    if (beat >= length || flit.tail != (beat == length - 1))
      error($sformatf("node %03h port %0d: packet %0d framed as %0s at beat %0d of %0d", node, port,
                      id, flit.tail ? "tail" : "body", beat, length));
  endfunction

  function void carry_flit(int link_end, int unsigned id, int beat, bit entered);
    if (entered) begin
      flight_id[link_end].push_back(id);
      flight_beat[link_end].push_back(beat);
    end else begin
      mark_broken(id, beat == 0);
    end
  endfunction

  function void mark_broken(int unsigned id, bit head_lost);
    if (!packets.exists(id)) return;
    void'(fate_of(id));
    fates[id].broken = 1;
    if (head_lost) fates[id].vanished = 1;
  endfunction

  // Shown after link_up fell: the router discards it and counts it as drained
  function void on_grace_flit(int index, int port, kz_pkg::kz_flit_t flit, int unsigned cycle);
    int link_end = end_of(index, port);
    int lane = int'(flit.lane);
    int node = node_of[index];

    if (flit.head) begin
      int unsigned id = flit.data[kz_tb_packet::IdLsb+:32];
      bit was_broken = fates.exists(id) && fates[id].broken;
      if (drain_id[link_end][lane] != 0)
        error($sformatf("node %03h port %0d lane %0d: head of %0d inside drained packet %0d", node,
                        port, lane, id, drain_id[link_end][lane]));
      check_hop(index, port, flit, cycle);
      if (!packets.exists(id)) return;
      count_drain(node, link_end, id, 0, was_broken);
      mark_broken(id, 1'b1);
      drain_id[link_end][lane] = flit.tail ? 0 : id;
      drain_beat[link_end][lane] = 1;
      return;
    end
    if (drain_id[link_end][lane] == 0) begin
      error($sformatf("node %03h port %0d lane %0d: body flit after link_up fell, with no packet open",
                      node, port, lane));
      return;
    end
    check_body(node, port, drain_id[link_end][lane], drain_beat[link_end][lane], flit);
    drain_beat[link_end][lane]++;
    if (flit.tail) drain_id[link_end][lane] = 0;
  endfunction

  // The rest of a packet whose tail was not sent is discarded at the sender
  function void count_drain(int node, int link_end, int unsigned id, int shown, bit was_broken);
    int rest;
    if (in_reset.exists(node)) return;
    if (packets.exists(id)) rest = packets[id].length - shown;
    else if (lost_length.exists(id)) rest = lost_length[id] - shown;
    else return;
    if (rest < 1) rest = 1;
    drains++;
    expect_count(node, ExpectDrain, 1, 1);
    if (was_broken) expect_count(node, ExpectDrainFlit, 1, rest);
    else expect_count(node, ExpectDrainFlit, rest, rest);
    drained_ids[link_end].push_back(id);
    drained_rest[link_end].push_back(rest);
  endfunction

  function void on_link_arrive(int index, int port, kz_pkg::kz_flit_t flit);
    int link_end = end_of(index, port);
    int lane = int'(flit.lane) % kz_pkg::NumLanes;
    int peer = topo.neighbour(node_of[index], port);
    int unsigned id;
    int beat;

    last_activity = kz_tb_pkg::net_vif.cycle;
    if (flight_id[link_end].size() == 0) begin
      error($sformatf("link from node %03h port %0d: a flit arrived that was never sent",
                      node_of[index], port));
      return;
    end
    id = flight_id[link_end].pop_front();
    beat = flight_beat[link_end].pop_front();
    if (beat < 0) return;
    if (flit.head != (beat == 0) || (flit.head && flit.data[kz_tb_packet::IdLsb+:32] != id)) begin
      error($sformatf("link from node %03h port %0d: flit of packet %0d beat %0d arrived out of order",
                      node_of[index], port, id, beat));
      return;
    end
    if (flit.head) begin
      recv_id[link_end][lane] = flit.tail ? 0 : id;
      recv_beat[link_end][lane] = 1;
      if (packets.exists(id) && packets[id].at_node == peer) begin
        void'(fate_of(id));
        fates[id].arrived = 1;
        if (watch_escape && lane == int'(kz_pkg::LaneEscape)) catch_escape(peer, packets[id]);
      end
    end else begin
      recv_beat[link_end][lane]++;
      if (flit.tail) recv_id[link_end][lane] = 0;
    end
    if (flit.tail && awaiting_tail.exists(id) && awaiting_tail[id] == peer) begin
      drains_over_return++;
      awaiting_tail.delete(id);
    end
    if (flit.tail && packets.exists(id)) begin
      void'(fate_of(id));
      fates[id].tail_node = peer;
      fates[id].tail_cycle = kz_tb_pkg::net_vif.cycle;
    end
  endfunction

  function void catch_escape(int node, kz_tb_packet packet);
    bit [20:0] set;
    if (packet.dest == node) return;
    set = rule_set(node, packet, -1, 1'b0);
    for (int port = 1; port <= kz_pkg::NumNetPorts; port++)
      if (set[port*3+int'(kz_pkg::LaneEscape)]) begin
        watch_node = node;
        watch_port = port;
        watch_id = packet.id;
        watch_escape = 0;
        return;
      end
  endfunction

  // The link broke: flits on the wire are lost, and the receiver closes every open packet with
  // a poisoned tail
  function void on_link_dropped(int index, int port);
    int link_end = end_of(index, port);
    int peer = topo.neighbour(node_of[index], port);

    if (fault_trace)
      $display("fault trace: cycle %0d link %03h port %0d broke, %0d flits on the wire, open at the receiver %0d %0d %0d, at the sender %0d %0d %0d",
               kz_tb_pkg::net_vif.cycle, node_of[index], port, flight_id[link_end].size(),
               recv_id[link_end][0], recv_id[link_end][1], recv_id[link_end][2],
               open_id[link_end][0], open_id[link_end][1], open_id[link_end][2]);

    while (flight_id[link_end].size() > 0) begin
      int unsigned id = flight_id[link_end].pop_front();
      int beat = flight_beat[link_end].pop_front();
      mark_broken(id, beat == 0);
    end
    for (int lane = 0; lane < kz_pkg::NumLanes; lane++) begin
      int unsigned id = recv_id[link_end][lane];
      recv_id[link_end][lane] = 0;
      if (open_id[link_end][lane] != 0) mark_broken(open_id[link_end][lane], 1'b0);
      if (id == 0) continue;
      if (!in_reset.exists(peer)) begin
        truncations++;
        expect_count(peer, ExpectTruncate, 1, 1);
      end
      if (!packets.exists(id)) continue;
      mark_broken(id, 1'b0);
      begin
        if (recv_beat[link_end][lane] < fates[id].cut_beat) fates[id].cut_beat = recv_beat[link_end][lane];
      end
    end
  endfunction

  // The sender's link_up fell: what it had not sent is drained, and heads waiting for this
  // port may be drained too
  function void on_end_down(int index, int port);
    int link_end = end_of(index, port);
    int node = node_of[index];

    down_ever[node] = (down_ever.exists(node) ? down_ever[node] : 6'b0) | 6'(1 << (port - 1));
    drops_at_end[link_end] = drops_at_end.exists(link_end) ? drops_at_end[link_end] + 1 : 1;
    down_cycle[link_end] = kz_tb_pkg::net_vif.cycle;
    drained_ids[link_end].delete();
    drained_rest[link_end].delete();
    for (int lane = 0; lane < kz_pkg::NumLanes; lane++) begin
      int unsigned id = open_id[link_end][lane];
      drain_id[link_end][lane] = 0;
      if (id == 0) continue;
      open_id[link_end][lane] = 0;
      if (!packets.exists(id) && !lost_length.exists(id)) continue;
      count_drain(node, link_end, id, open_beat[link_end][lane], open_broken[link_end][lane]);
      mark_broken(id, 1'b0);
      drain_id[link_end][lane] = id;
      drain_beat[link_end][lane] = open_beat[link_end][lane];
    end
    if (in_reset.exists(node)) return;

    foreach (packets[id]) begin
      kz_tb_packet packet = packets[id];
      bit [20:0] set;
      if (packet.state != PacketInFlight || packet.at_node != node || packet.dest == node) continue;
      if (!fates.exists(id) || !fates[id].arrived) continue;
      set = rule_set(node, packet, -1, 1'b1);
      if (set[port*3+:3] == '0) continue;
      fates[id].exposed_at = node;
      fates[id].exposed_drop = link_end * 65536 + int'(drops_at_end[link_end] % 65536);
      if (fault_trace)
        $display("fault trace: cycle %0d packet %0d waits at %03h for port %0d, which went down",
                 kz_tb_pkg::net_vif.cycle, id, node, port);
      exposures++;
      if (packet.in_lane != int'(kz_pkg::LaneAdaptive)) escape_exposures++;
    end
  endfunction

  // The link is back at this sender. A drain is still going on when it had more flits to
  // discard than cycles have passed, at one flit per cycle, or when its tail reaches the sender
  // later than two cycles before the return.
  function void on_end_up(int index, int port);
    int link_end = end_of(index, port);
    int node = node_of[index];
    int unsigned now = kz_tb_pkg::net_vif.cycle;
    for (int k = 0; k < drained_ids[link_end].size(); k++) begin
      int unsigned id = drained_ids[link_end][k];
      if (!fates.exists(id)) continue;
      if (drained_rest[link_end][k] > int'(now - down_cycle[link_end])) drains_over_return++;
      else if (fates[id].tail_node != node) awaiting_tail[id] = node;
      else if (fates[id].tail_cycle + 2 >= now) drains_over_return++;
    end
    drained_ids[link_end].delete();
    drained_rest[link_end].delete();
    for (int lane = 0; lane < kz_pkg::NumLanes; lane++) begin
      open_id[link_end][lane] = 0;
      drain_id[link_end][lane] = 0;
    end
  endfunction

  function void on_trip(int index, int port, kz_pkg::kz_flit_t flit);
    int link_end = end_of(index, port);
    int lane = int'(flit.lane) % kz_pkg::NumLanes;
    trips++;
    last_trip_cycle = kz_tb_pkg::net_vif.cycle;
    if (flit.head) trip_ids.push_back(flit.data[kz_tb_packet::IdLsb+:32]);
    else if (open_id[link_end][lane] != 0) trip_ids.push_back(open_id[link_end][lane]);
    else trip_ids.push_back(drain_id[link_end][lane]);
  endfunction

  function string set_text(bit [20:0] set);
    string text = "";
    for (int port = 0; port < kz_pkg::NumPorts; port++)
      for (int lane = 0; lane < kz_pkg::NumLanes; lane++)
        if (set[port*3+lane]) text = {text, $sformatf(" p%0d/l%0d", port, lane)};
    return text == "" ? " none" : text;
  endfunction

  function string epoch_text();
    string text = "";
    foreach (epoch_models[e]) text = {text, $sformatf(" %0d", e)};
    return text;
  endfunction

  // Every (port, lane) the head may take here under the rules of any usable epoch, whatever the
  // link states: a port it leaves on is live by then. A recovered head reads out_epoch.
  function bit [20:0] rule_set(int node, kz_tb_packet packet, int out_epoch, bit recovery_allowed);
    bit [20:0] set = '0;
    int built = model.built_ports(node);
    int packet_epoch = fates.exists(packet.id) ? fates[packet.id].epoch : -1;
    if (packet.in_lane == int'(kz_pkg::LaneAdaptive)) begin
      foreach (epoch_models[e])
        set |= epoch_models[e].legal_set(node, packet.dest, packet.in_lane, 1'b0, 1'b0, built);
      if (recovery_allowed) begin
        if (epoch_models.exists(out_epoch))
          set |= epoch_models[out_epoch].escape_set(node, packet.dest, 1'b0,
                                                    int'(kz_pkg::LaneEscape), built);
        else
          foreach (epoch_models[e])
            set |= epoch_models[e].escape_set(node, packet.dest, 1'b0, int'(kz_pkg::LaneEscape),
                                              built);
      end
      return set;
    end
    if (epoch_models.exists(packet_epoch))
      return epoch_models[packet_epoch].legal_set(node, packet.dest, packet.in_lane, packet.phase,
                                                  1'b0, built);
    foreach (epoch_models[e])
      set |= epoch_models[e].legal_set(node, packet.dest, packet.in_lane, packet.phase, 1'b0, built);
    return set;
  endfunction

  function void check_hop(int index, int port, kz_pkg::kz_flit_t flit, int unsigned cycle);
    kz_pkg::kz_header_t header = kz_pkg::header_of(flit.data);
    int unsigned id = flit.data[kz_tb_packet::IdLsb+:32];
    int node = node_of[index];
    int lane = int'(flit.lane);
    int link_end = index * kz_pkg::NumNetPorts + port - 1;
    int out_epoch = int'(header.epoch);
    kz_tb_packet packet;
    kz_tb_fate fate;
    kz_fw_tables hop_tables;
    kz_route_model hop_model;
    bit recovery_allowed;
    bit [20:0] legal;
    bit expected_phase;

    if (!packets.exists(id)) begin
      error($sformatf("node %03h port %0d: head of unknown or finished packet %0d", node, port,
                      id));
      return;
    end
    packet = packets[id];
    fate = fate_of(id);
    hops_seen++;

    // Position and header
    if (packet.state != PacketInFlight)
      error($sformatf("%s: head on a link while %s", packet.describe(), packet.state.name()));
    if (packet.at_node != node)
      error($sformatf("%s: head leaves %03h, last seen entering %03h", packet.describe(), node,
                      packet.at_node));
    if (flit.data[127:48] != packet.head_payload())
      error($sformatf("%s: head payload changed at %03h", packet.describe(), node));
    if (int'(header.dest) != packet.dest || int'(header.src) != packet.src)
      error($sformatf("%s: header dest %03h src %03h at %03h", packet.describe(), header.dest,
                      header.src, node));
    if (int'(header.hops) != packet.hops + 1)
      error($sformatf("%s: hop count %0d leaving %03h, expected %0d", packet.describe(),
                      header.hops, node, packet.hops + 1));
    if (header.control != fate.control || header.neighbour ||
        header.eject_cause != kz_pkg::EjectNone || header.reinject != packet.reinject)
      error($sformatf("%s: header flags %0b%0b cause %0d reinject %0b at %03h",
                      packet.describe(), header.control, header.neighbour, header.eject_cause,
                      header.reinject, node));
    if (flit.poison && !(flit.tail && fate.broken))
      error($sformatf("%s: poisoned head at %03h port %0d", packet.describe(), node, port));

    // Epoch: a usable one, kept on every hop except the one that recovers the packet
    if (!epoch_models.exists(out_epoch)) begin
      error($sformatf("%s: epoch %0d at %03h, usable epochs%s", packet.describe(), header.epoch,
                      node, epoch_text()));
      out_epoch = epoch;
    end else if (fate.epoch >= 0 && out_epoch != fate.epoch && lane == packet.in_lane) begin
      error($sformatf("%s: epoch %0d at %03h, it carried %0d", packet.describe(), out_epoch, node,
                      fate.epoch));
    end
    hop_tables = epoch_tables[out_epoch];
    hop_model = epoch_models[out_epoch];

    // Legal hop
    recovery_allowed = packet.in_lane == int'(kz_pkg::LaneAdaptive) &&
        (threshold != 0 || (hop_budget != 0 && packet.hops >= hop_budget));
    legal = rule_set(node, packet, out_epoch, recovery_allowed);
    if (!legal[port*3+lane])
      error($sformatf("%s: left %03h on port %0d lane %0d (arrived on lane %0d phase %0b), legal:%s",
                      packet.describe(), node, port, lane, packet.in_lane, packet.phase,
                      set_text(legal)));
    if (hop_budget != 0 && packet.in_lane == int'(kz_pkg::LaneAdaptive) &&
        packet.hops >= hop_budget && lane == int'(kz_pkg::LaneAdaptive))
      error($sformatf("%s: stays adaptive at %03h with %0d hops, budget %0d", packet.describe(),
                      node, packet.hops, hop_budget));
    if (packet.in_lane != int'(kz_pkg::LaneAdaptive) && lane != packet.in_lane)
      error($sformatf("%s: changed from lane %0d to %0d at %03h", packet.describe(),
                      packet.in_lane, lane, node));

    // Up*/down* order and the phase bit on escape hops
    if (lane != int'(kz_pkg::LaneAdaptive)) begin
      bit down = hop_tables.is_down_link(node, port);
      escape_hops++;
      if (packet.in_lane == int'(kz_pkg::LaneAdaptive)) begin
        recoveries++;
        recoveries_at[node]++;
        packet.recovered_at = node;
        packet.went_down = 0;
        packet.phase = 0;
      end
      if (packet.went_down && !down)
        error($sformatf("%s: up link from %03h port %0d after a down link", packet.describe(),
                        node, port));
      packet.went_down |= down;
      expected_phase = packet.phase | hop_model.sets_phase(node, packet.dest, port);
    end else begin
      expected_phase = 0;
    end
    if (header.phase != expected_phase)
      error($sformatf("%s: phase %0b leaving %03h on port %0d, expected %0b", packet.describe(),
                      header.phase, node, port, expected_phase));

    if (hop_budget != 0 && packet.hops + 1 > hop_limit)
      error($sformatf("%s: %0d hops, beyond the bound of %0d", packet.describe(), packet.hops + 1,
                      hop_limit));

    // Head latency through this router
    if (packet.by_link) begin
      int latency = int'(cycle) - int'(packet.arrive_cycle);
      bit by_table = model.uses_table(node, packet.dest, packet.in_lane, lane != packet.in_lane);
      if (by_table) hop_latency_table[latency]++;
      else hop_latency_plain[latency]++;
      if (check_hop_latency && latency != (by_table ? 5 : 4))
        error($sformatf("%s: head took %0d cycles through %03h (%0s route), expected %0d",
                        packet.describe(), latency, node, by_table ? "table" : "minimal",
                        by_table ? 5 : 4));
    end

    fates[id].epoch = out_epoch;
    fates[id].arrived = 0;
    packet.hops++;
    packet.in_lane = lane;
    packet.phase = header.phase;
    packet.at_node = topo.neighbour(node, port);
    packet.by_link = 1;
    packet.arrive_cycle = cycle + kz_tb_pkg::net_vif.latency[link_end];
    packet.path.push_back(packet.at_node);
    packet.lanes.push_back(lane);
  endfunction

  // An ejection is legal where no escape port was ever live during the run, in the epoch the
  // packet carries, or for a recovering head in any usable epoch
  function bit [20:0] eject_set(int node, kz_tb_packet packet);
    int packet_epoch = fates.exists(packet.id) ? fates[packet.id].epoch : -1;
    bit [5:0] down = down_ever.exists(node) ? down_ever[node] : 6'b0;
    bit [5:0] up = topo.live_mask(node) & ~down;
    int live = int'(up);
    bit [20:0] set = '0;
    if (packet.in_lane != int'(kz_pkg::LaneAdaptive) && epoch_models.exists(packet_epoch))
      return epoch_models[packet_epoch].legal_set(node, packet.dest, packet.in_lane, packet.phase,
                                                  1'b0, live);
    foreach (epoch_models[e])
      set |= epoch_models[e].legal_set(node, packet.dest, packet.in_lane, packet.phase,
                                       packet.in_lane == int'(kz_pkg::LaneAdaptive), live);
    return set;
  endfunction

  function void on_egress(int index, bit [127:0] beats[$], kz_pkg::kz_axis_out_user_t users[$],
                          int unsigned cycle);
    kz_pkg::kz_header_t header = kz_pkg::header_of(beats[0]);
    int unsigned id = beats[0][kz_tb_packet::IdLsb+:32];
    int node = node_of[index];
    kz_tb_packet packet;
    kz_tb_fate fate;
    bit at_dest;

    last_activity = cycle;
    if (trace) egress_cycles[index].push_back(cycle);
    if (!packets.exists(id)) begin
      if (finished_ids.exists(id))
        error($sformatf("egress %03h: packet %0d delivered again", node, id));
      else if (lost_ids.exists(id))
        error($sformatf("egress %03h: packet %0d delivered after it was lost", node, id));
      else error($sformatf("egress %03h: unknown packet %0d", node, id));
      return;
    end
    packet = packets[id];
    fate = fate_of(id);
    at_dest = node == packet.dest;

    if (packet.state != PacketInFlight)
      error($sformatf("%s: delivered at %03h while %s", packet.describe(), node,
                      packet.state.name()));
    if (packet.at_node != node)
      error($sformatf("%s: delivered at %03h, last seen entering %03h", packet.describe(), node,
                      packet.at_node));
    if (fate.broken)
      error($sformatf("%s: delivered at %03h, though a link fault cut it", packet.describe(), node));

    // Content
    if (beats.size() != packet.length)
      error($sformatf("%s: %0d beats delivered at %03h", packet.describe(), beats.size(), node));
    if (beats[0][127:48] != packet.head_payload())
      error($sformatf("%s: head payload changed", packet.describe()));
    for (int beat = 1; beat < beats.size() && beat < packet.length; beat++)
      if (beats[beat] != kz_tb_packet::body_beat(id, beat))
        error($sformatf("%s: beat %0d corrupted at %03h", packet.describe(), beat, node));
    begin
      bit [31:0] sum = kz_tb_packet::mix(id ^ 32'(beats.size() << 24));
      for (int beat = 1; beat < beats.size(); beat++)
        for (int word = 0; word < 4; word++) sum = kz_tb_packet::mix(sum ^ beats[beat][32*word+:32]);
      if (sum != beats[0][kz_tb_packet::ChecksumLsb+:32])
        error($sformatf("%s: checksum mismatch at %03h", packet.describe(), node));
    end

    // Header as delivered
    if (int'(header.dest) != packet.dest || int'(header.src) != packet.src ||
        int'(header.hops) != packet.hops || (fate.epoch >= 0 && int'(header.epoch) != fate.epoch) ||
        header.phase != packet.phase)
      error($sformatf("%s: delivered header dest %03h src %03h hops %0d epoch %0d phase %0b, expected hops %0d epoch %0d phase %0b",
                      packet.describe(), header.dest, header.src, header.hops, header.epoch,
                      header.phase, packet.hops, fate.epoch, packet.phase));

    // Delivery or ejection, and TUSER
    if (at_dest) begin
      if (users[0].reinject || users[0].cause != kz_pkg::EjectNone || users[0].control)
        error($sformatf("%s: delivered with TUSER reinject %0b cause %0d control %0b",
                        packet.describe(), users[0].reinject, users[0].cause, users[0].control));
      packet.state = PacketDelivered;
      delivered++;
    end else if (users[0].cause == kz_pkg::EjectTimeout) begin
      if (!epoch_changing || packet.in_lane == int'(kz_pkg::LaneAdaptive) || !users[0].reinject ||
          header.eject_cause != kz_pkg::EjectTimeout)
        error($sformatf("%s: ejected at %03h for a timeout on lane %0d, epoch change %0b, reinject %0b header cause %0d",
                        packet.describe(), node, packet.in_lane, epoch_changing,
                        users[0].reinject, header.eject_cause));
      packet.state = PacketEjected;
      ejected++;
      expect_count(node, ExpectTimeout, 1, 1);
    end else begin
      bit [20:0] legal = eject_set(node, packet);
      if (legal[2:0] == '0)
        error($sformatf("%s: ejected at %03h on lane %0d, the model has%s", packet.describe(),
                        node, packet.in_lane, set_text(legal)));
      if (!users[0].reinject || users[0].cause != kz_pkg::EjectLostPath ||
          header.eject_cause != kz_pkg::EjectLostPath)
        error($sformatf("%s: ejected with TUSER reinject %0b cause %0d, header cause %0d",
                        packet.describe(), users[0].reinject, users[0].cause,
                        header.eject_cause));
      packet.state = PacketEjected;
      ejected++;
      ejections_at[node]++;
      expect_count(node, ExpectEject, 1, 1);
    end
    for (int beat = 0; beat < users.size(); beat++)
      if (users[beat].control)
        error($sformatf("%s: TUSER control set on beat %0d", packet.describe(), beat));

    packet.deliver_cycle = cycle;
    flits_delivered += beats.size();
    if (measuring) begin
      int unsigned latency = cycle - packet.inject_cycle;
      window_flits += beats.size();
      window_packets++;
      window_latency_sum += longint'(latency);
      if (latency > window_latency_max) window_latency_max = latency;
    end
    finished_ids[id] = 1;
    packets.delete(id);
  endfunction

  // A control message read from a mailbox
  function void on_mailbox(int index, bit [127:0] data, int unsigned cycle);
    kz_pkg::kz_header_t header = kz_pkg::header_of(data);
    int unsigned id = data[kz_tb_packet::IdLsb+:32];
    int node = node_of[index];
    kz_tb_packet packet;

    last_activity = cycle;
    if (!packets.exists(id)) begin
      error($sformatf("mailbox %03h: %s control message %0d", node,
                      finished_ids.exists(id) ? "repeated" : "unknown", id));
      return;
    end
    packet = packets[id];
    if (!fate_of(id).control) error($sformatf("%s: read from the mailbox at %03h", packet.describe(), node));
    if (data[127:48] != packet.head_payload())
      error($sformatf("%s: payload changed on the way to the mailbox at %03h", packet.describe(), node));
    if (!header.control || int'(header.dest) != packet.dest || int'(header.src) != packet.src ||
        int'(header.hops) != packet.hops)
      error($sformatf("%s: mailbox header control %0b dest %03h src %03h hops %0d, expected hops %0d",
                      packet.describe(), header.control, header.dest, header.src, header.hops,
                      packet.hops));
    if (node != packet.dest && header.eject_cause == kz_pkg::EjectNone)
      error($sformatf("%s: in the mailbox of %03h without an ejection cause", packet.describe(), node));
    packet.state = node == packet.dest ? PacketDelivered : PacketEjected;
    packet.deliver_cycle = cycle;
    mailbox_delivered++;
    finished_ids[id] = 1;
    packets.delete(id);
  endfunction

  // Everything a reset of the whole network destroys
  function void lose_in_flight();
    int unsigned ids[$];
    foreach (packets[id]) if (packets[id].state == PacketInFlight) ids.push_back(id);
    foreach (ids[i]) lose(ids[i]);
    for (int link_end = 0; link_end < kz_tb_pkg::MaxEnds; link_end++) begin
      for (int lane = 0; lane < kz_pkg::NumLanes; lane++) begin
        open_id[link_end][lane] = 0;
        drain_id[link_end][lane] = 0;
        recv_id[link_end][lane] = 0;
      end
      flight_id[link_end].delete();
      flight_beat[link_end].delete();
      drained_ids[link_end].delete();
    end
    expect_lo.delete();
    expect_hi.delete();
  endfunction

  // One router goes into reset: every packet whose head is in it or on its way into it is lost
  function void reset_node(int node);
    int unsigned ids[$];
    in_reset[node] = 1;
    clear_expected(node);
    foreach (packets[id]) if (packets[id].state == PacketInFlight && packets[id].at_node == node) ids.push_back(id);
    foreach (ids[i]) lose(ids[i]);
    reset_losses += ids.size();
  endfunction

  function void release_node(int node);
    in_reset.delete(node);
    clear_expected(node);
  endfunction

  // A node dies for good: its router stays in reset and nothing reaches it again
  function void node_died(int node);
    reset_node(node);
    foreach (packets[id])
      if (packets[id].dest == node) begin
        void'(fate_of(id));
        fates[id].to_dead = 1;
      end
    foreach (node_of[i]) bitmap_stale[node_of[i]] = 1;
  endfunction

  function void bitmap_written(int node);
    bitmap_stale.delete(node);
  endfunction

  function int unsigned in_flight();
    int unsigned count = 0;
    foreach (packets[id]) if (packets[id].state == PacketInFlight && !excused(id)) count++;
    return count;
  endfunction

  // After the network is quiet: every packet left must be explained by a fault, and what each
  // fault left behind is added to the counter expectations
  function void resolve_losses(int limit = 20);
    int unsigned ids[$];
    int shown = 0;
    int unsigned hidden_per_drop[int];
    foreach (packets[id]) if (packets[id].state == PacketInFlight) ids.push_back(id);
    foreach (ids[i]) begin
      int unsigned id = ids[i];
      kz_tb_packet packet = packets[id];
      kz_tb_fate fate = fate_of(id);
      int at = packet.at_node;
      bit drained_here = fate.exposed_at == at && fate.arrived;
      if (in_reset.exists(at)) begin
        reset_losses++;
      end else if (fate.broken) begin
        broken_losses++;
        if (!fate.vanished && fate.arrived) begin
          // Its poisoned rest is discarded where the head stopped, unless it was drained there
          bit ends_here = at == packet.dest && !fate.to_dead && !drained_here;
          expect_count(at, ExpectPoison, ends_here ? 1 : 0, 1);
          if (at != packet.dest) begin
            expect_count(at, ExpectEject, 0, 1);
            expect_count(at, ExpectTimeout, 0, 1);
          end
          if (fate.to_dead) expect_count(at, ExpectDeadDest, 0, 1);
          if (drained_here) begin
            expect_count(at, ExpectDrain, 0, 1);
            expect_count(at, ExpectDrainFlit, 0, packet.length);
          end
        end
      end else if (fate.to_dead) begin
        dead_losses++;
        expect_count(at, ExpectDeadDest, 0, 1);
        if (drained_here) begin
          expect_count(at, ExpectDrain, 0, 1);
          expect_count(at, ExpectDrainFlit, 0, packet.length);
        end
      end else if (drained_here) begin
        hidden_drains++;
        hidden_per_drop[fate.exposed_drop] = hidden_per_drop.exists(fate.exposed_drop) ?
            hidden_per_drop[fate.exposed_drop] + 1 : 1;
        expect_count(at, ExpectDrain, 1, 1);
        expect_count(at, ExpectDrainFlit, packet.length, packet.length);
      end else begin
        if (shown < limit)
          error($sformatf("%s: not delivered, head last entered %03h on lane %0d with %0d hops%s",
                          packet.describe(), at, packet.in_lane, packet.hops,
                          fate.exposed_at >= 0 ? $sformatf(", exposed at %03h", fate.exposed_at) : ""));
        shown++;
        continue;
      end
      lose(id);
    end
    if (shown > limit) error($sformatf("%0d more packets not delivered", shown - limit));

    // Only heads already granted the switch toward the port when it went down are drained, and
    // the stages between the grant and the pins hold a few flits. The others must be routed again.
    foreach (hidden_per_drop[key])
      if (hidden_per_drop[key] > MaxHiddenHeads)
        error($sformatf("%0d heads waiting at %03h for port %0d were lost when it went down, at most %0d can have been granted it",
                        hidden_per_drop[key], node_of[(key / 65536) / kz_pkg::NumNetPorts],
                        (key / 65536) % kz_pkg::NumNetPorts + 1, MaxHiddenHeads));
  endfunction

  function void report_stuck(int limit);
    int shown = 0;

    // A head that never left a router whose output went down is the likely cause
    foreach (packets[id]) begin
      kz_tb_packet packet = packets[id];
      if (packet.state != PacketInFlight || !fates.exists(id)) continue;
      if (fates[id].exposed_at != packet.at_node || !fates[id].arrived || fates[id].broken) continue;
      if (shown < limit)
        error($sformatf("%s: head still at %03h, where it waited for an output that went down",
                        packet.describe(), packet.at_node));
      shown++;
    end
    foreach (packets[id]) begin
      kz_tb_packet packet = packets[id];
      if (packet.state != PacketInFlight || excused(id)) continue;
      if (shown < limit)
        error($sformatf("%s: not delivered, head last entered %03h on lane %0d with %0d hops",
                        packet.describe(), packet.at_node, packet.in_lane, packet.hops));
      shown++;
    end
    if (shown > limit) error($sformatf("%0d more packets not delivered", shown - limit));
  endfunction

  function string latency_text(int unsigned histogram[int]);
    string text = "";
    foreach (histogram[latency]) text = {text, $sformatf(" %0d:%0d", latency, histogram[latency])};
    return text == "" ? " none" : text;
  endfunction

  function void summary();
    $display("scoreboard: created %0d injected %0d delivered %0d ejected %0d lost %0d dead %0d flits %0d",
             created, injected, delivered, ejected, lost, dead_drops, flits_delivered);
    $display("scoreboard: hops %0d escape hops %0d recoveries %0d", hops_seen, escape_hops,
             recoveries);
    $display("scoreboard: head cycles per hop, minimal route:%s", latency_text(hop_latency_plain));
    $display("scoreboard: head cycles per hop, table route:%s", latency_text(hop_latency_table));
    if (trips + truncations + drains + reset_losses + dead_losses + exposures > 0)
      $display("scoreboard: faults: trips %0d truncated %0d drained %0d (hidden heads %0d, over a return %0d) exposed %0d (escape %0d) lost to resets %0d to dead nodes %0d cut %0d mailbox %0d",
               trips, truncations, drains, hidden_drains, drains_over_return, exposures,
               escape_exposures, reset_losses, dead_losses, broken_losses, mailbox_delivered);
  endfunction
endclass

// Hooks of the link models for the fault model
function automatic void fault_link_pin(int index, int port, kz_pkg::kz_flit_t flit, bit up,
                                       bit entered);
  if (epoch_monitor != null && monitors_on && epoch_monitor.take_link_pin(index, port, flit, up))
    return;
  if (scoreboard != null && monitors_on)
    scoreboard.on_link_pin(index, port, flit, up, entered, net_vif.cycle);
endfunction

function automatic void fault_link_arrive(int index, int port, kz_pkg::kz_flit_t flit);
  if (epoch_monitor != null && monitors_on && epoch_monitor.takes(flit)) return;
  if (scoreboard != null && monitors_on) scoreboard.on_link_arrive(index, port, flit);
endfunction

function automatic void fault_link_tripped(int index, int port, kz_pkg::kz_flit_t flit);
  if (scoreboard != null && monitors_on) scoreboard.on_trip(index, port, flit);
endfunction

function automatic void fault_end_down(int index, int port);
  if (scoreboard != null && monitors_on) scoreboard.on_end_down(index, port);
endfunction

function automatic void fault_end_up(int index, int port);
  if (scoreboard != null && monitors_on) scoreboard.on_end_up(index, port);
endfunction
