// Network scoreboard: follows every packet from injection over each hop to delivery or loss

class kz_tb_scoreboard;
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

  kz_tb_packet packets[int unsigned];
  bit          finished_ids[int unsigned];
  bit          lost_ids[int unsigned];
  int unsigned next_id = 1;

  // Open packet per link end and lane, for framing and body checks
  int unsigned open_id   [kz_tb_pkg::MaxEnds][kz_pkg::NumLanes];
  int          open_beat [kz_tb_pkg::MaxEnds][kz_pkg::NumLanes];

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
    this.tables = tables;
    this.model = model;
    this.threshold = threshold;
    this.hop_budget = hop_budget;
    this.epoch = epoch;
    hop_limit = hop_budget + tables.diameter();
  endfunction

  function void error(string text);
    kz_tb_pkg::tb_error(text);
  endfunction

  function kz_tb_packet create(int src, int dest, int length, int unsigned cycle);
    kz_tb_packet packet = new(next_id, src, dest, length, cycle);
    next_id++;
    created++;
    packets[packet.id] = packet;
    return packet;
  endfunction

  function void on_inject(kz_tb_packet packet, int index, int unsigned cycle);
    if (packet.state != PacketQueued) begin
      error($sformatf("%s injected twice", packet.describe()));
      return;
    end
    packet.state = PacketInFlight;
    packet.inject_cycle = cycle;
    injected++;

    // A packet to a dead node is dropped by its source router and counted there
    if (model.dest_dead(packet.dest)) begin
      packet.state = PacketLost;
      dead_drops++;
      dead_drops_at[packet.src]++;
      lost_ids[packet.id] = 1;
      packets.delete(packet.id);
      return;
    end
    if (trace) inject_cycles[index].push_back(cycle);
  endfunction

  // Every flit that enters a link
  function void on_link_flit(int index, int port, kz_pkg::kz_flit_t flit, int unsigned cycle);
    int link_end = index * kz_pkg::NumNetPorts + port - 1;
    int lane = int'(flit.lane);
    int node = node_of[index];

    if (lane >= kz_pkg::NumLanes) begin
      error($sformatf("node %03h port %0d: flit on lane %0d", node, port, lane));
      return;
    end
    if (flit.poison)
      error($sformatf("node %03h port %0d: poisoned flit on lane %0d", node, port, lane));

    if (flit.head) begin
      int unsigned id = flit.data[kz_tb_packet::IdLsb+:32];
      if (open_id[link_end][lane] != 0)
        error($sformatf("node %03h port %0d lane %0d: head of %0d inside packet %0d", node, port,
                        lane, id, open_id[link_end][lane]));
      if (trace) head_cycles[link_end].push_back(cycle);
      check_hop(index, port, flit, cycle);
      open_id[link_end][lane] = flit.tail ? 0 : id;
      open_beat[link_end][lane] = 1;
      return;
    end

    if (open_id[link_end][lane] == 0) begin
      error($sformatf("node %03h port %0d lane %0d: body flit with no open packet", node, port,
                      lane));
      return;
    end
    begin
      int unsigned id = open_id[link_end][lane];
      int beat = open_beat[link_end][lane];
      int length = packets.exists(id) ? packets[id].length : 0;
      if (flit.data != kz_tb_packet::body_beat(id, beat))
        error($sformatf("node %03h port %0d: beat %0d of packet %0d corrupted", node, port, beat,
                        id));
      if (beat >= length || flit.tail != (beat == length - 1))
        error($sformatf("node %03h port %0d: packet %0d framed as %0s at beat %0d of %0d", node,
                        port, id, flit.tail ? "tail" : "body", beat, length));
      open_beat[link_end][lane] = beat + 1;
      if (flit.tail) open_id[link_end][lane] = 0;
    end
  endfunction

  function void on_link_dropped(int index, int port);
    int link_end = index * kz_pkg::NumNetPorts + port - 1;
    for (int lane = 0; lane < kz_pkg::NumLanes; lane++) open_id[link_end][lane] = 0;
  endfunction

  function string set_text(bit [20:0] set);
    string text = "";
    for (int port = 0; port < kz_pkg::NumPorts; port++)
      for (int lane = 0; lane < kz_pkg::NumLanes; lane++)
        if (set[port*3+lane]) text = {text, $sformatf(" p%0d/l%0d", port, lane)};
    return text == "" ? " none" : text;
  endfunction

  function void check_hop(int index, int port, kz_pkg::kz_flit_t flit, int unsigned cycle);
    kz_pkg::kz_header_t header = kz_pkg::header_of(flit.data);
    int unsigned id = flit.data[kz_tb_packet::IdLsb+:32];
    int node = node_of[index];
    int lane = int'(flit.lane);
    int link_end = index * kz_pkg::NumNetPorts + port - 1;
    kz_tb_packet packet;
    bit recovery_allowed;
    bit [20:0] legal;
    bit expected_phase;

    if (!packets.exists(id)) begin
      error($sformatf("node %03h port %0d: head of unknown or finished packet %0d", node, port,
                      id));
      return;
    end
    packet = packets[id];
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
    if (header.control || header.neighbour || header.eject_cause != kz_pkg::EjectNone ||
        header.reinject != packet.reinject)
      error($sformatf("%s: header flags %0b%0b cause %0d reinject %0b at %03h",
                      packet.describe(), header.control, header.neighbour, header.eject_cause,
                      header.reinject, node));
    if (int'(header.epoch) != epoch)
      error($sformatf("%s: epoch %0d at %03h, expected %0d", packet.describe(), header.epoch,
                      node, epoch));

    // Legal hop
    recovery_allowed = packet.in_lane == int'(kz_pkg::LaneAdaptive) &&
        (threshold != 0 || (hop_budget != 0 && packet.hops >= hop_budget));
    legal = model.legal_set(node, packet.dest, packet.in_lane, packet.phase, recovery_allowed);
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
      bit down = tables.is_down_link(node, port);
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
      expected_phase = packet.phase | model.sets_phase(node, packet.dest, port);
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

    packet.hops++;
    packet.in_lane = lane;
    packet.phase = header.phase;
    packet.at_node = topo.neighbour(node, port);
    packet.by_link = 1;
    packet.arrive_cycle = cycle + kz_tb_pkg::net_vif.latency[link_end];
    packet.path.push_back(packet.at_node);
    packet.lanes.push_back(lane);
  endfunction

  function void on_egress(int index, bit [127:0] beats[$], kz_pkg::kz_axis_out_user_t users[$],
                          int unsigned cycle);
    kz_pkg::kz_header_t header = kz_pkg::header_of(beats[0]);
    int unsigned id = beats[0][kz_tb_packet::IdLsb+:32];
    int node = node_of[index];
    kz_tb_packet packet;
    bit at_dest;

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
    at_dest = node == packet.dest;

    if (packet.state != PacketInFlight)
      error($sformatf("%s: delivered at %03h while %s", packet.describe(), node,
                      packet.state.name()));
    if (packet.at_node != node)
      error($sformatf("%s: delivered at %03h, last seen entering %03h", packet.describe(), node,
                      packet.at_node));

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
        int'(header.hops) != packet.hops || int'(header.epoch) != epoch ||
        header.phase != packet.phase)
      error($sformatf("%s: delivered header dest %03h src %03h hops %0d epoch %0d phase %0b, expected hops %0d phase %0b",
                      packet.describe(), header.dest, header.src, header.hops, header.epoch,
                      header.phase, packet.hops, packet.phase));

    // Delivery or ejection, and TUSER
    if (at_dest) begin
      if (users[0].reinject || users[0].cause != kz_pkg::EjectNone || users[0].control)
        error($sformatf("%s: delivered with TUSER reinject %0b cause %0d control %0b",
                        packet.describe(), users[0].reinject, users[0].cause, users[0].control));
      packet.state = PacketDelivered;
      delivered++;
    end else begin
      bit [20:0] legal = model.legal_set(node, packet.dest, packet.in_lane, packet.phase,
                                         packet.in_lane == int'(kz_pkg::LaneAdaptive));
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

  // Everything a reset of the whole network destroys
  function void lose_in_flight();
    int unsigned ids[$];
    foreach (packets[id]) if (packets[id].state == PacketInFlight) ids.push_back(id);
    foreach (ids[i]) begin
      lost_ids[ids[i]] = 1;
      packets.delete(ids[i]);
      lost++;
    end
    for (int link_end = 0; link_end < kz_tb_pkg::MaxEnds; link_end++)
      for (int lane = 0; lane < kz_pkg::NumLanes; lane++) open_id[link_end][lane] = 0;
  endfunction

  function int unsigned in_flight();
    int unsigned count = 0;
    foreach (packets[id]) if (packets[id].state == PacketInFlight) count++;
    return count;
  endfunction

  function void report_stuck(int limit);
    int shown = 0;
    foreach (packets[id]) begin
      kz_tb_packet packet = packets[id];
      if (packet.state != PacketInFlight) continue;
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
  endfunction
endclass
