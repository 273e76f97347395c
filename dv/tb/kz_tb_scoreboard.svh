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

// Cycles over which a router held a bank of one epoch, had one committed, or was in a change
typedef enum int {
  SpanLive,
  SpanCommitted,
  SpanChange
} kz_tb_span_e;

typedef struct {
  kz_tb_span_e kind;
  int          epoch;
  int unsigned from;
  int unsigned upto;
} kz_tb_span;

// What a lost-path ejection met at its router, by the tables written there and the link pins
typedef enum int {
  LostUnbound,
  LostNoEntry,
  LostLinksDown,
  LostLinksChanged,
  LostPathLive
} kz_tb_lost_e;

localparam int NumLost = 5;

// Sees every head on a link before the scoreboard checks it; packet is null when unknown
virtual class kz_tb_hop_observer;
  pure virtual function void on_hop(int node, int link_end, kz_pkg::kz_flit_t flit,
                                    kz_tb_packet packet, int unsigned cycle);
endclass

class kz_tb_scoreboard;
  localparam int MaxHiddenHeads = 3;

  // Bank command notices come from the register agent once the access completes, a cycle or
  // two after the bank logic took the command
  localparam int unsigned NoticeSlack = 4;

  // Open span
  localparam int unsigned Open = 32'hFFFF_FFFF;
  // Cycles from a link_up rise at the pins to the port's first flit or credit
  localparam int unsigned LiveDelay = kz_pkg::KzDefaultCfg.LinkHoldCycles +
                                      kz_pkg::KzDefaultCfg.LinkSettleCycles + 1;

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

  kz_tb_packet packets[int unsigned];
  kz_tb_fate   fates[int unsigned];

  // Control messages by what no router changes: source, destination and payload
  int unsigned control_ids[string][$];
  bit          control_relay = kz_pkg::KzDefaultCfg.ControlRelay;

  // Banks of every router as its accepted bank commands left them, and their history
  int          bank_state[int][2];
  int          bank_epoch[int][2];
  kz_tb_span   spans[int][$];

  // Ejected packets go back to the user at the ejecting node, who sends them again. A user
  // whose store is full drops the packet, and the drop is kept here by its ejection cause.
  kz_tb_ingress ingress[];
  bit          reinject_ejected = 1;
  int unsigned user_drops[3];
  int unsigned dropped;
  kz_pkg::eject_cause_e dropped_ids[int unsigned];

  // Table entries as written over APB, by node, bank and index, and as armed, by node and epoch
  int          table_index[int];
  int          table_bank[int];
  bit [17:0]   table_written[int][int][int];
  bit [17:0]   armed_entries[int][int][int];
  int          armed_bank[int][int];

  // link_up at each router pin (reset counts as down), as cycles it rose and fell
  bit          pin_up[kz_tb_pkg::MaxEnds];
  int unsigned pin_rises[kz_tb_pkg::MaxEnds][$];
  int unsigned pin_falls[kz_tb_pkg::MaxEnds][$];
  // Earliest cycle a router's own report can have been made, by packet id
  int unsigned report_made_at[int unsigned];

  // Lost-path ejections by what the router had, and how often one packet was ejected
  int unsigned lost_kinds[NumLost];
  int unsigned lost_recovered;
  int unsigned lost_reinjected;
  int unsigned ejections_of[int unsigned];
  bit          lost_trace;

  kz_tb_hop_observer observer;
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
  int unsigned lost_paths;
  int unsigned timeouts;
  int unsigned timeouts_at[int];
  int unsigned control_ejections_at[int];
  int unsigned reinjects_at[int];
  int unsigned reinjects_unsure_at[int];
  int unsigned mailbox_pops_at[int];
  int unsigned controls_sent;
  int unsigned reports;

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

  // Every flit of one packet on one link end, for directed tests
  int unsigned flit_watch_id;
  int          flit_watch_end = -1;
  int unsigned flit_watch_cycles[$];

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

  // Tables that firmware is about to arm, under their epoch number
  function void add_epoch_tables(kz_fw_tables tables, int epoch);
    kz_route_model next = new(topo, tables);
    next.detour_table = model.detour_table;
    add_epoch(tables, next, epoch);
  endfunction

  // Bank model of each router, from the bank commands it accepted
  function void open_span(int node, kz_tb_span_e kind, int epoch, int unsigned cycle);
    kz_tb_span span;
    span.kind = kind;
    span.epoch = epoch;
    span.from = cycle;
    span.upto = Open;
    spans[node].push_back(span);
  endfunction

  function void close_span(int node, kz_tb_span_e kind, int epoch, int unsigned cycle);
    if (!spans.exists(node)) return;
    foreach (spans[node][k])
      if (spans[node][k].kind == kind && spans[node][k].upto == Open &&
          (kind == SpanChange || spans[node][k].epoch == epoch))
        spans[node][k].upto = cycle;
  endfunction

  function bit has_current(int node);
    if (!bank_state.exists(node)) return 1;
    foreach (bank_state[node][bank]) if (bank_state[node][bank] == kz_pkg::BankCurrent) return 1;
    return 0;
  endfunction

  function bit changing(int node);
    if (!bank_state.exists(node)) return 0;
    foreach (bank_state[node][bank])
      if (bank_state[node][bank] inside {kz_pkg::BankLoaded, kz_pkg::BankDraining}) return 1;
    return 0;
  endfunction

  function void on_bank_command(int node, bit [31:0] command, int unsigned cycle);
    int bank = int'(command[4]);
    int epoch = int'(command[11:8]);
    bit was_changing;
    if (!bank_state.exists(node)) begin
      bank_state[node] = '{0, 0};
      bank_epoch[node] = '{0, 0};
    end
    was_changing = changing(node);
    case (command[1:0])
      2'(kz_pkg::BankCmdArm): begin
        bank_state[node][bank] = kz_pkg::BankLoaded;
        bank_epoch[node][bank] = epoch;
        open_span(node, SpanLive, epoch, cycle);
        if (armed_entries.exists(node) && armed_entries[node].exists(epoch))
          armed_entries[node][epoch].delete();
        armed_bank[node][epoch] = bank;
        if (table_written.exists(node) && table_written[node].exists(bank))
          foreach (table_written[node][bank][index])
            armed_entries[node][epoch][index] = table_written[node][bank][index];
      end
      2'(kz_pkg::BankCmdCommit): begin
        int loaded = -1;
        foreach (bank_state[node][b]) if (bank_state[node][b] == kz_pkg::BankLoaded) loaded = loaded < 0 ? b : bank;
        if (loaded < 0) begin
          error($sformatf("node %03h: commit accepted without a loaded bank", node));
          return;
        end
        foreach (bank_state[node][b])
          if (bank_state[node][b] == kz_pkg::BankCurrent) bank_state[node][b] = kz_pkg::BankDraining;
        bank_state[node][loaded] = kz_pkg::BankCurrent;
        open_span(node, SpanCommitted, bank_epoch[node][loaded], cycle);
      end
      2'(kz_pkg::BankCmdRetire): begin
        if (bank_state[node][bank] != kz_pkg::BankDraining)
          error($sformatf("node %03h: retire of bank %0d accepted in state %0d", node, bank,
                          bank_state[node][bank]));
        bank_state[node][bank] = kz_pkg::BankFree;
        close_span(node, SpanLive, bank_epoch[node][bank], cycle);
        close_span(node, SpanCommitted, bank_epoch[node][bank], cycle);
      end
      default: error($sformatf("node %03h: bank command %08h accepted", node, command));
    endcase
    if (!was_changing && changing(node)) open_span(node, SpanChange, 0, cycle);
    if (was_changing && !changing(node)) close_span(node, SpanChange, 0, cycle);
  endfunction

  function void banks_reset(int node, int unsigned cycle);
    forget_tables(node);
    if (!bank_state.exists(node)) return;
    foreach (bank_state[node][bank]) begin
      if (bank_state[node][bank] != kz_pkg::BankFree) begin
        close_span(node, SpanLive, bank_epoch[node][bank], cycle);
        close_span(node, SpanCommitted, bank_epoch[node][bank], cycle);
      end
      bank_state[node][bank] = kz_pkg::BankFree;
    end
    close_span(node, SpanChange, 0, cycle);
  endfunction

  // Some span of this kind met the cycles from..upto at the router; a router with no bank
  // history yet allows anything
  function bit span_met(int node, kz_tb_span_e kind, int epoch, int unsigned from,
                        int unsigned upto);
    if (!spans.exists(node)) return 1;
    foreach (spans[node][k]) begin
      kz_tb_span span = spans[node][k];
      if (span.kind != kind || (kind != SpanChange && span.epoch != epoch)) continue;
      if (span.from <= upto + NoticeSlack && (span.upto == Open || span.upto + NoticeSlack >= from))
        return 1;
    end
    return 0;
  endfunction

  // Held without a break over the cycles around `at`, so a head written then was bound to it
  function bit live_at(int node, int epoch, int unsigned at);
    if (!spans.exists(node)) return 1;
    foreach (spans[node][k]) begin
      kz_tb_span span = spans[node][k];
      if (span.kind != SpanLive || span.epoch != epoch) continue;
      if (span.from + NoticeSlack <= at && (span.upto == Open || span.upto >= at + NoticeSlack))
        return 1;
    end
    return 0;
  endfunction

  function int unsigned stay_start(kz_tb_packet packet);
    return packet.by_link ? packet.arrive_cycle : packet.inject_cycle;
  endfunction

  // Table entries as the router took them over APB. A reset leaves the banks unknown.
  function void on_table_write(int node, bit [11:0] addr, bit [31:0] data);
    if (!table_index.exists(node)) begin
      table_index[node] = 0;
      table_bank[node] = 0;
    end
    if (addr == kz_pkg::RegTableAddr) begin
      table_index[node] = int'(data[11:0]);
      table_bank[node] = int'(data[16]);
      return;
    end
    table_written[node][table_bank[node]][table_index[node]] = data[17:0];
    table_index[node] = (table_index[node] + 1) % 4096;
  endfunction

  function void forget_tables(int node);
    table_index.delete(node);
    table_bank.delete(node);
    table_written.delete(node);
    armed_entries.delete(node);
    armed_bank.delete(node);
  endfunction

  // link_up at every router pin, once per cycle
  function void sample_pins(int unsigned cycle);
    foreach (node_of[i]) begin
      bit running = kz_tb_pkg::node_vif[i].rst_n === 1'b1;
      for (int port = 1; port <= kz_pkg::NumNetPorts; port++) begin
        int link_end = end_of(i, port);
        bit up = running && kz_tb_pkg::net_vif.link_up[link_end] === 1'b1;
        if (up == pin_up[link_end]) continue;
        pin_up[link_end] = up;
        if (up) pin_rises[link_end].push_back(cycle);
        else pin_falls[link_end].push_back(cycle);
      end
    end
  endfunction

  // Ports that could send in every cycle from..upto (every = 1) or in some cycle of it. A port
  // sends from the hold and settle time after its link_up rose until the cycle it falls. The
  // window is widened by a cycle each way, because the pins are sampled between edges.
  function bit [5:0] ports_live(int index, int unsigned from, int unsigned upto, bit every);
    bit [5:0] mask = '0;
    for (int port = 1; port <= kz_pkg::NumNetPorts; port++) begin
      int link_end = end_of(index, port);
      foreach (pin_rises[link_end][k]) begin
        int unsigned live_from = pin_rises[link_end][k] + LiveDelay;
        int unsigned live_upto = k < pin_falls[link_end].size() ? pin_falls[link_end][k] : Open;
        if (every ? (live_from + 1 <= from && live_upto > upto + 1)
                  : (live_from <= upto + 1 && (live_upto == Open || live_upto + 1 >= from)))
          mask[port-1] = 1;
      end
    end
    return mask;
  endfunction

  // A committed bank at the router in every cycle from..upto, by the accepted bank commands
  function bit committed_throughout(int node, int unsigned from, int unsigned upto);
    int unsigned reach = from;
    bit moved = 1;
    if (!spans.exists(node)) return 1;
    while (moved && reach <= upto) begin
      moved = 0;
      foreach (spans[node][k])
        if (spans[node][k].kind == SpanCommitted && spans[node][k].from <= reach &&
            (spans[node][k].upto == Open || spans[node][k].upto > reach)) begin
          reach = spans[node][k].upto == Open ? upto + 1 : spans[node][k].upto;
          moved = 1;
        end
    end
    return reach > upto;
  endfunction

  // A lost-path ejection against the entries its bank was armed with and the links the router
  // saw. An escape or control head used the bank of its header epoch. An ejected header keeps
  // the epoch it arrived with, so for a recovery every bank current during the stay is tried,
  // and the router only missed a path when each of them had a legal port live throughout.
  function void record_lost_path(int node, kz_tb_packet packet, kz_pkg::kz_header_t header,
                                 int unsigned cycle);
    int index = index_of[node];
    int unsigned from = report_made_at.exists(packet.id) && report_made_at[packet.id] < stay_start(packet) ?
                        report_made_at[packet.id] : stay_start(packet);
    bit recovered = packet.in_lane == int'(kz_pkg::LaneAdaptive);
    bit phase = !recovered && packet.phase;
    bit [5:0] built = 6'(model.built_ports(node));
    bit [5:0] always_up = ports_live(index, from, cycle, 1'b1);
    bit [5:0] sometimes_up = ports_live(index, from, cycle, 1'b0);
    int epochs[$];
    string text = "";
    kz_tb_lost_e kind = LostPathLive;

    if (!recovered && armed_entries.exists(node) && armed_entries[node].exists(int'(header.epoch)) &&
        live_at(node, int'(header.epoch), from))
      epochs.push_back(int'(header.epoch));
    if (recovered && armed_entries.exists(node) && committed_throughout(node, from, cycle))
      foreach (armed_entries[node][e]) if (span_met(node, SpanCommitted, e, from, cycle)) epochs.push_back(e);
    if (epochs.size() == 0) kind = LostUnbound;

    foreach (epochs[k]) begin
      int e = epochs[k];
      bit [17:0] entry = armed_entries[node][e].exists(packet.dest) ? armed_entries[node][e][packet.dest] : '0;
      bit [17:0] planned = epoch_tables.exists(e) ? epoch_tables[e].entry(node, packet.dest) : entry;
      bit [5:0] legal = phase ? entry[5:0] : entry[11:6] | entry[5:0];
      kz_tb_lost_e bank_kind;
      if ((legal & built) == '0) bank_kind = LostNoEntry;
      else if ((legal & always_up) != '0) bank_kind = LostPathLive;
      else if ((legal & sometimes_up) != '0) bank_kind = LostLinksChanged;
      else bank_kind = LostLinksDown;
      if (bank_kind < kind) kind = bank_kind;
      text = {text, $sformatf(", epoch %0d bank %0d up %06b down %06b", e, armed_bank[node][e],
                              entry[11:6], entry[5:0])};
      if (entry[11:0] != planned[11:0])
        error($sformatf("%s: bank %0d of %03h holds up %06b down %06b for epoch %0d, the firmware planned up %06b down %06b",
                        packet.describe(), armed_bank[node][e], node, entry[11:6], entry[5:0], e,
                        planned[11:6], planned[5:0]));
    end

    lost_kinds[kind]++;
    if (recovered) lost_recovered++;
    if (packet.reinject) lost_reinjected++;
    ejections_of[packet.id] = ejections_of.exists(packet.id) ? ejections_of[packet.id] + 1 : 1;

    if (lost_trace || kind == LostPathLive)
      $display("lost path: cycle %0d node %03h packet %0d dest %03h lane %0d%s ejection %0d, stay from %0d, phase %0b%s, live throughout %06b, live at times %06b: %s",
               cycle, node, packet.id, packet.dest, packet.in_lane, recovered ? " recovered" : "",
               ejections_of[packet.id], from, phase, text, always_up, sometimes_up, kind.name());
    if (kind == LostPathLive)
      error($sformatf("%s: ejected at %03h for a lost path while its bank had a legal port live",
                      packet.describe(), node));
  endfunction

  // A user whose store is full drops the ejected packet, which is kept here by its cause
  function void drop_by_user(int index, kz_tb_packet packet, kz_pkg::eject_cause_e cause);
    user_drops[int'(cause)]++;
    dropped++;
    dropped_ids[packet.id] = cause;
    ingress[index].dropped++;
    packet.state = PacketLost;
    packets.delete(packet.id);
  endfunction

  // Control messages
  function string control_key(int src, int dest, bit [79:0] payload);
    return $sformatf("%03h>%03h:%020h", src, dest, payload);
  endfunction

  function string key_of(kz_tb_packet packet);
    return control_key(packet.src, packet.dest, packet.head_payload());
  endfunction

  function void forget_control(int unsigned id);
    string key;
    if (!packets.exists(id) || !packets[id].control) return;
    key = key_of(packets[id]);
    if (!control_ids.exists(key)) return;
    foreach (control_ids[key][k])
      if (control_ids[key][k] == id) begin
        control_ids[key].delete(k);
        break;
      end
    if (control_ids[key].size() == 0) control_ids.delete(key);
  endfunction

  // The message of this content whose head is at the router, 0 when none
  function int unsigned control_at(int node, bit [127:0] data, output int elsewhere);
    kz_pkg::kz_header_t header = kz_pkg::header_of(data);
    string key = control_key(int'(header.src), int'(header.dest), data[127:48]);
    elsewhere = -1;
    if (!control_ids.exists(key)) return 0;
    foreach (control_ids[key][k]) begin
      int unsigned id = control_ids[key][k];
      if (!packets.exists(id) || packets[id].state != PacketInFlight) continue;
      if (packets[id].at_node == node) return id;
      elsewhere = packets[id].at_node;
    end
    return 0;
  endfunction

  // A fault report: routed, from the reporting node, kind and port and nothing else
  function bit is_report(bit [127:0] data);
    kz_pkg::kz_header_t header = kz_pkg::header_of(data);
    return header.control && !header.neighbour && data[51:48] inside {kz_pkg::ReportLinkDown,
        kz_pkg::ReportLinkUp} && data[54:52] inside {[1:6]} && data[66:55] == header.src &&
        data[127:67] == '0;
  endfunction

  // A message that entered port 0 of its source router: a mailbox send, or a report
  function kz_tb_packet new_control(int src, int dest, bit [79:0] payload, bit neighbour,
                                    int port, int unsigned cycle);
    string key = control_key(src, dest, payload);
    kz_tb_packet packet = null;
    if (control_ids.exists(key))
      foreach (control_ids[key][k])
        if (packets.exists(control_ids[key][k]) && packets[control_ids[key][k]].state == PacketQueued)
          packet = packets[control_ids[key][k]];
    if (packet == null) begin
      packet = create(src, dest, 1, cycle);
      packet.fixed_payload = 1;
      packet.payload = payload;
      control_ids[key].push_back(packet.id);
    end
    void'(fate_of(packet.id));
    packet.control = 1;
    packet.in_lane = int'(kz_pkg::LaneControl);
    packet.neighbour = neighbour;
    packet.nbr_port = neighbour ? port : 0;
    fates[packet.id].control = 1;
    on_inject(packet, index_of[src], cycle);
    return packet;
  endfunction

  // MBOX_TX_CMD accepted
  function void on_mailbox_send(int node, bit [79:0] payload, bit [31:0] command,
                                int unsigned cycle);
    controls_sent++;
    void'(new_control(node, int'(command[11:0]), payload, command[16], int'(command[14:12]), cycle));
  endfunction

  function kz_tb_packet report_seen(int node, bit [127:0] data, int unsigned cycle);
    kz_pkg::kz_header_t header = kz_pkg::header_of(data);
    int port = int'(data[54:52]);
    kz_tb_packet packet;
    reports++;
    if (topo.neighbour(node, port) < 0)
      error($sformatf("node %03h: fault report names port %0d, which has no link", node, port));
    else if (data[51:48] == kz_pkg::ReportLinkDown && !(down_ever.exists(node) &&
             down_ever[node][port-1]))
      error($sformatf("node %03h: link-down report for port %0d, which never went down", node,
                      port));
    packet = new_control(node, int'(header.dest), data[127:48], 1'b0, 0,
                         cycle > 0 ? cycle - 1 : 0);
    report_made_at[packet.id] = report_made(node, port, data[51:48] == kz_pkg::ReportLinkDown,
                                            cycle);
    return packet;
  endfunction

  // The router makes a report no earlier than its port goes live or drops, which the testbench
  // sees only at the pins. The lost-path check starts a report's stay there, because the links
  // of one router can come up cycles apart, and a report made before its legal port is live is
  // ejected at its source, as it may be.
  function int unsigned report_made(int node, int port, bit down, int unsigned cycle);
    int unsigned seen = cycle > 0 ? cycle - 1 : 0;
    int unsigned made = seen;
    int link_end;
    if (port < 1 || port > kz_pkg::NumNetPorts || topo.neighbour(node, port) < 0) return seen;
    link_end = end_of(index_of[node], port);
    if (down) begin
      foreach (pin_falls[link_end][k])
        if (pin_falls[link_end][k] <= seen) made = pin_falls[link_end][k];
    end else begin
      foreach (pin_rises[link_end][k])
        if (pin_rises[link_end][k] + LiveDelay <= seen) made = pin_rises[link_end][k] + LiveDelay;
    end
    return made;
  endfunction

  // Record of a head on a link: a control message by its content, a packet by its id
  function int unsigned head_id(int index, kz_pkg::kz_flit_t flit, int unsigned cycle);
    kz_pkg::kz_header_t header = kz_pkg::header_of(flit.data);
    int node = node_of[index];
    int elsewhere;
    int unsigned id;
    if (flit.lane != kz_pkg::LaneControl && !header.control) return flit.data[kz_tb_packet::IdLsb+:32];
    id = control_at(node, flit.data, elsewhere);
    if (id != 0) return id;
    if (elsewhere < 0 && is_report(flit.data) && int'(header.src) == node && header.hops == 1)
      return report_seen(node, flit.data, cycle).id;
    error($sformatf("node %03h: control head %0s (dest %03h src %03h payload %020h)", node,
                    elsewhere >= 0 ? $sformatf("of a message last seen entering %03h", elsewhere) :
                    "of no message sent", header.dest, header.src, flit.data[127:48]));
    return 0;
  endfunction

  function bit same_head(kz_pkg::kz_flit_t flit, int unsigned id);
    kz_pkg::kz_header_t header = kz_pkg::header_of(flit.data);
    if (id == 0) return 1;
    if (packets.exists(id) && packets[id].control)
      return key_of(packets[id]) == control_key(int'(header.src), int'(header.dest), flit.data[127:48]);
    return flit.data[kz_tb_packet::IdLsb+:32] == id;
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
    packet.control = 1;
    fates[packet.id].control = 1;
    control_ids[key_of(packet)].push_back(packet.id);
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
    packet.at_node = node_of[index];
    packet.no_epoch = !has_current(packet.at_node);
    injected++;

    // A reinjected packet counts when it is written, which one for a dead node is not once the
    // bitmap marks the node
    if (packet.reinject && !model.dest_dead(packet.dest)) reinjects_at[node_of[index]]++;
    else if (packet.reinject && bitmap_stale.exists(node_of[index])) reinjects_unsure_at[node_of[index]]++;
    fates[packet.id].arrived = 1;
    fates[packet.id].tail_node = node_of[index];
    fates[packet.id].tail_cycle = cycle;
    last_activity = cycle;

    // A packet to a dead node is dropped by its source router and counted there, once the
    // source holds the bitmap that marks the node
    if (model.dest_dead(packet.dest)) begin
      if (bitmap_stale.exists(packet.at_node)) begin
        fates[packet.id].to_dead = 1;
      end else begin
        packet.state = PacketLost;
        dead_drops++;
        dead_drops_at[packet.at_node]++;
        expect_count(packet.at_node, ExpectDeadDest, 1, 1);
        if (kz_tb_pkg::coverage != null) kz_tb_pkg::coverage.drop(CoverDeadAtIngress, int'(kz_pkg::LaneAdaptive));
        forget_control(packet.id);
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
    forget_control(id);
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
      int unsigned id = head_id(index, flit, cycle);
      if (open_id[link_end][lane] != 0)
        error($sformatf("node %03h port %0d lane %0d: head of %0d inside packet %0d", node, port,
                        lane, id, open_id[link_end][lane]));
      if (trace) head_cycles[link_end].push_back(cycle);
      if (id == flit_watch_id && link_end == flit_watch_end) flit_watch_cycles.push_back(cycle);
      if (observer != null)
        observer.on_hop(node, link_end, flit, packets.exists(id) ? packets[id] : null, cycle);
      open_broken[link_end][lane] = fates.exists(id) && fates[id].broken;
      check_hop(index, port, flit, id, cycle);
      open_id[link_end][lane] = flit.tail ? 0 : id;
      open_beat[link_end][lane] = 1;
      if (kz_tb_pkg::coverage != null && !entered) kz_tb_pkg::coverage.head_at_drop(lane);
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
      if (id == flit_watch_id && link_end == flit_watch_end) flit_watch_cycles.push_back(cycle);
      check_body(node, port, id, beat, flit);
      open_beat[link_end][lane] = beat + 1;
      if (flit.tail) open_id[link_end][lane] = 0;
      if (kz_tb_pkg::coverage != null && !entered && packets.exists(id)) kz_tb_pkg::coverage.cut(lane, beat, packets[id].length);
      carry_flit(link_end, id, beat, entered);
    end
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

  // Port 0 stopped while the packet's head was in an egress buffer and `rest` of its flits,
  // tail included, still waited in an input lane. The rest is drained at port 0, and the part
  // in the buffer is closed as a poisoned packet and discarded there.
  function void cut_at_egress(int unsigned id, int rest);
    int node;
    if (!packets.exists(id)) return;
    node = packets[id].at_node;
    mark_broken(id, 1'b1);
    drains++;
    expect_count(node, ExpectDrain, 1, 1);
    expect_count(node, ExpectDrainFlit, rest, rest);
    expect_count(node, ExpectPoison, 1, 1);
  endfunction

  // Shown after link_up fell: the router discards it and counts it as drained
  function void on_grace_flit(int index, int port, kz_pkg::kz_flit_t flit, int unsigned cycle);
    int link_end = end_of(index, port);
    int lane = int'(flit.lane);
    int node = node_of[index];

    if (flit.head) begin
      int unsigned id = head_id(index, flit, cycle);
      bit was_broken = fates.exists(id) && fates[id].broken;
      if (drain_id[link_end][lane] != 0)
        error($sformatf("node %03h port %0d lane %0d: head of %0d inside drained packet %0d", node,
                        port, lane, id, drain_id[link_end][lane]));
      if (observer != null)
        observer.on_hop(node, link_end, flit, packets.exists(id) ? packets[id] : null, cycle);
      check_hop(index, port, flit, id, cycle);
      if (!packets.exists(id)) return;
      count_drain(node, link_end, id, 0, was_broken);
      if (kz_tb_pkg::coverage != null) kz_tb_pkg::coverage.drop(CoverDrainHeadInRegister, lane);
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
    if (flit.head != (beat == 0) || (flit.head && !same_head(flit, id))) begin
      error($sformatf("link from node %03h port %0d: flit of packet %0d beat %0d arrived out of order",
                      node_of[index], port, id, beat));
      return;
    end
    if (flit.head) begin
      if (kz_tb_pkg::coverage != null) kz_tb_pkg::coverage.link_head(peer, flit);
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
      if (kz_tb_pkg::coverage != null && beat == 0 && packets.exists(id)) kz_tb_pkg::coverage.cut(packets[id].in_lane, 0, packets[id].length);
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
      if (kz_tb_pkg::coverage != null) kz_tb_pkg::coverage.cut(lane, recv_beat[link_end][lane], packets[id].length);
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
      if (kz_tb_pkg::coverage != null) kz_tb_pkg::coverage.drop(CoverDrain, lane);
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
    int unsigned from = stay_start(packet);
    int unsigned upto = kz_tb_pkg::net_vif.cycle;
    bit usable[int];

    // A neighbour message leaves only from its sender, on its port, and without the relay a
    // routed message stops at the first mailbox it reaches
    if (packet.control && packet.dest != node) begin
      if (packet.neighbour) begin
        if (!packet.by_link && packet.nbr_port inside {[1:kz_pkg::NumNetPorts]})
          set[packet.nbr_port*3+int'(kz_pkg::LaneControl)] = 1;
        set[int'(kz_pkg::LaneControl)] = 1;
        return set;
      end
      if (packet.by_link && !control_relay) begin
        set[int'(kz_pkg::LaneControl)] = 1;
        return set;
      end
    end

    if (packet.in_lane == int'(kz_pkg::LaneAdaptive)) begin
      // Epochs committed at this router while the head was in it, or any when none was
      foreach (epoch_models[e]) if (span_met(node, SpanCommitted, e, from, upto)) usable[e] = 1;
      if (usable.size() == 0) foreach (epoch_models[e]) usable[e] = 1;
      foreach (usable[e])
        set |= epoch_models[e].legal_set(node, packet.dest, packet.in_lane, 1'b0, 1'b0, built);
      if (recovery_allowed) begin
        if (epoch_models.exists(out_epoch))
          set |= epoch_models[out_epoch].escape_set(node, packet.dest, 1'b0,
                                                    int'(kz_pkg::LaneEscape), built);
        else
          foreach (usable[e])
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

  function void check_hop(int index, int port, kz_pkg::kz_flit_t flit, int unsigned id,
                          int unsigned cycle);
    kz_pkg::kz_header_t header = kz_pkg::header_of(flit.data);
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
    if (header.control != fate.control || header.neighbour != packet.neighbour ||
        int'(header.nbr_port) != packet.nbr_port || header.eject_cause != kz_pkg::EjectNone ||
        header.reinject != packet.reinject || header.reserved != '0)
      error($sformatf("%s: header flags %0b%0b port %0d cause %0d reinject %0b reserved %0d at %03h",
                      packet.describe(), header.control, header.neighbour, header.nbr_port,
                      header.eject_cause, header.reinject, header.reserved, node));
    if (packet.control && lane != int'(kz_pkg::LaneControl))
      error($sformatf("%s: control message on lane %0d at %03h", packet.describe(), lane, node));
    if (packet.control && !flit.tail)
      error($sformatf("%s: control head without a tail at %03h", packet.describe(), node));
    if (flit.poison && !(flit.tail && fate.broken))
      error($sformatf("%s: poisoned head at %03h port %0d", packet.describe(), node, port));

    // Epoch: a usable one, kept on every hop except the one that recovers the packet. A
    // neighbour message is routed by no table and keeps what its sender stamped.
    if (packet.neighbour) begin
      if (fate.epoch >= 0 && out_epoch != fate.epoch)
        error($sformatf("%s: epoch %0d at %03h, it carried %0d", packet.describe(), out_epoch,
                        node, fate.epoch));
      if (!epoch_models.exists(out_epoch)) out_epoch = epoch;
    end else if (!epoch_models.exists(out_epoch) && packet.no_epoch && out_epoch == 0 &&
                 lane == int'(kz_pkg::LaneAdaptive)) begin
      out_epoch = epoch;
    end else if (!epoch_models.exists(out_epoch)) begin
      error($sformatf("%s: epoch %0d at %03h, usable epochs%s", packet.describe(), header.epoch,
                      node, epoch_text()));
      out_epoch = epoch;
    end else if (fate.epoch >= 0 && out_epoch != fate.epoch && lane == packet.in_lane) begin
      error($sformatf("%s: epoch %0d at %03h, it carried %0d", packet.describe(), out_epoch, node,
                      fate.epoch));
    end
    hop_tables = epoch_tables[out_epoch];
    hop_model = epoch_models[out_epoch];

    // A table hop reads a bank of its epoch here: an escape or control head the bank it was
    // bound to when it was written, a recovered head the current bank
    if (lane != int'(kz_pkg::LaneAdaptive) && !packet.neighbour && out_epoch == int'(header.epoch)) begin
      int unsigned from = stay_start(packet);
      if (packet.in_lane == int'(kz_pkg::LaneAdaptive)) begin
        if (!span_met(node, SpanCommitted, out_epoch, from, cycle))
          error($sformatf("%s: recovered at %03h into epoch %0d, which was not committed there while the head waited",
                          packet.describe(), node, out_epoch));
      end else if (!span_met(node, SpanLive, out_epoch, from, from) ||
                   !span_met(node, SpanLive, out_epoch, cycle, cycle)) begin
        error($sformatf("%s: leaves %03h with epoch %0d, which had no bank there from its arrival in cycle %0d on",
                        packet.describe(), node, out_epoch, from));
      end
    end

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
      bit down = !packet.neighbour && hop_tables.is_down_link(node, port);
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
      expected_phase = packet.phase | (!packet.neighbour && hop_model.sets_phase(node, packet.dest, port));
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

    fates[id].epoch = int'(header.epoch);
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
    int unsigned from = stay_start(packet);

    // Bound to no bank: written while no bank of its epoch was live, or a recovery with no
    // current bank
    if (packet.in_lane != int'(kz_pkg::LaneAdaptive) && !live_at(node, packet_epoch, from)) begin
      set[packet.in_lane] = 1;
      return set;
    end
    if (packet.in_lane == int'(kz_pkg::LaneAdaptive)) begin
      bit committed = 0;
      foreach (epoch_models[e]) if (span_met(node, SpanCommitted, e, from, from)) committed = 1;
      if (!committed) set[int'(kz_pkg::LaneEscape)] = 1;
    end
    if (packet.in_lane != int'(kz_pkg::LaneAdaptive) && epoch_models.exists(packet_epoch))
      return set | epoch_models[packet_epoch].legal_set(node, packet.dest, packet.in_lane,
                                                        packet.phase, 1'b0, live);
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
      else if (dropped_ids.exists(id))
        error($sformatf("egress %03h: packet %0d delivered after the user dropped it", node, id));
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
    if (!epoch_models.exists(int'(header.epoch)) && !(packet.no_epoch && header.epoch == 0))
      error($sformatf("%s: delivered at %03h with epoch %0d, usable epochs%s", packet.describe(),
                      node, header.epoch, epoch_text()));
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
      bit change = span_met(node, SpanChange, 0, stay_start(packet), cycle);
      if (!change || packet.in_lane == int'(kz_pkg::LaneAdaptive) || !users[0].reinject ||
          header.eject_cause != kz_pkg::EjectTimeout)
        error($sformatf("%s: ejected at %03h for a timeout on lane %0d, epoch change %0b, reinject %0b header cause %0d",
                        packet.describe(), node, packet.in_lane, change,
                        users[0].reinject, header.eject_cause));
      packet.state = PacketEjected;
      ejected++;
      timeouts++;
      timeouts_at[node]++;
      expect_count(node, ExpectTimeout, 1, 1);
      if (kz_tb_pkg::coverage != null) kz_tb_pkg::coverage.drop(CoverTimeout, packet.in_lane);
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
      record_lost_path(node, packet, header, cycle);
      packet.state = PacketEjected;
      ejected++;
      lost_paths++;
      ejections_at[node]++;
      expect_count(node, ExpectEject, 1, 1);
      if (kz_tb_pkg::coverage != null) kz_tb_pkg::coverage.drop(CoverLostPath, packet.in_lane);
    end
    for (int beat = 0; beat < users.size(); beat++)
      if (users[beat].control || users[beat].reinject != users[0].reinject ||
          users[beat].cause != users[0].cause)
        error($sformatf("%s: TUSER control %0b reinject %0b cause %0d on beat %0d",
                        packet.describe(), users[beat].control, users[beat].reinject,
                        users[beat].cause, beat));

    // The user keeps an ejected packet and sends it again from this node, with its own source
    if (!at_dest && reinject_ejected && ingress.size() > 0) begin
      if (ingress[index].full()) begin
        drop_by_user(index, packet, users[0].cause);
        return;
      end
      packet.state = PacketQueued;
      packet.reinject = 1;
      packet.hops = 0;
      packet.in_lane = int'(kz_pkg::LaneAdaptive);
      packet.phase = 0;
      packet.went_down = 0;
      packet.by_link = 0;
      packet.at_node = node;
      packet.recovered_at = -1;
      fates.delete(id);
      ingress[index].store(packet);
      return;
    end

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

  // A control flit popped from a mailbox: delivered, or ejected there, exactly once
  function void on_mailbox(int index, bit [127:0] data, int unsigned cycle);
    kz_pkg::kz_header_t header = kz_pkg::header_of(data);
    int node = node_of[index];
    int elsewhere;
    int unsigned id;
    int unsigned from;
    kz_tb_packet packet;
    kz_tb_fate fate;
    bit by_rule;

    last_activity = cycle;
    mailbox_pops_at[node] = mailbox_pops_at.exists(node) ? mailbox_pops_at[node] + 1 : 1;
    id = control_at(node, data, elsewhere);
    if (id == 0 && elsewhere < 0 && is_report(data) && int'(header.src) == node && header.hops == 0)
      id = report_seen(node, data, cycle).id;
    if (id == 0) begin
      error($sformatf("mailbox %03h: control flit %0s (dest %03h src %03h hops %0d cause %0d payload %020h)",
                      node, elsewhere >= 0 ? $sformatf("of a message last seen entering %03h", elsewhere) :
                      "of no message in flight", header.dest, header.src, header.hops,
                      header.eject_cause, data[127:48]));
      return;
    end
    packet = packets[id];
    fate = fate_of(id);
    from = stay_start(packet);

    if (!header.control || header.neighbour != packet.neighbour || int'(header.hops) != packet.hops ||
        int'(header.nbr_port) != packet.nbr_port || header.reinject || header.reserved != '0)
      error($sformatf("%s: mailbox header at %03h control %0b neighbour %0b port %0d hops %0d reinject %0b, expected hops %0d",
                      packet.describe(), node, header.control, header.neighbour, header.nbr_port,
                      header.hops, header.reinject, packet.hops));
    if (fate.epoch >= 0 && int'(header.epoch) != fate.epoch)
      error($sformatf("%s: epoch %0d in the mailbox at %03h, it carried %0d", packet.describe(),
                      header.epoch, node, fate.epoch));

    // Routing rules 1, 2 and 4 deliver; 3 and 5 may eject for a lost path, and a change may
    // eject for the timeout
    by_rule = node == packet.dest || (packet.by_link && (packet.neighbour || !control_relay));
    case (header.eject_cause)
      kz_pkg::EjectNone: begin
        if (!by_rule)
          error($sformatf("%s: in the mailbox of %03h without an ejection cause", packet.describe(),
                          node));
      end
      kz_pkg::EjectLostPath: begin
        bit legal;
        if (by_rule) legal = 0;
        else if (packet.neighbour)
          legal = !(packet.nbr_port inside {[1:kz_pkg::NumNetPorts]}) ||
              topo.neighbour(node, packet.nbr_port) < 0 ||
              (down_ever.exists(node) && down_ever[node][packet.nbr_port-1]);
        else legal = eject_set(node, packet) != '0 && eject_set(node, packet)[2:0] != '0;
        if (!legal)
          error($sformatf("%s: ejected into the mailbox of %03h for a lost path, the model has%s",
                          packet.describe(), node, set_text(eject_set(node, packet))));
        if (!by_rule && !packet.neighbour) record_lost_path(node, packet, header, cycle);
        lost_paths++;
        ejections_at[node]++;
        control_ejections_at[node] = control_ejections_at.exists(node) ?
            control_ejections_at[node] + 1 : 1;
        expect_count(node, ExpectEject, 1, 1);
      end
      kz_pkg::EjectTimeout: begin
        if (node == packet.dest || !span_met(node, SpanChange, 0, from, cycle))
          error($sformatf("%s: ejected into the mailbox of %03h for the timeout outside an epoch change",
                          packet.describe(), node));
        timeouts++;
        timeouts_at[node]++;
        control_ejections_at[node] = control_ejections_at.exists(node) ?
            control_ejections_at[node] + 1 : 1;
        expect_count(node, ExpectTimeout, 1, 1);
      end
      default: error($sformatf("%s: cause %0d in the mailbox of %03h", packet.describe(),
                               header.eject_cause, node));
    endcase

    if (kz_tb_pkg::coverage != null) kz_tb_pkg::coverage.control(data, node == packet.dest, packet.neighbour, is_report(data));
    packet.state = header.eject_cause == kz_pkg::EjectNone ? PacketDelivered : PacketEjected;
    packet.deliver_cycle = cycle;
    mailbox_delivered++;
    forget_control(id);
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
    foreach (node_of[i]) begin
      banks_reset(node_of[i], kz_tb_pkg::net_vif.cycle);
      mailbox_pops_at.delete(node_of[i]);
    end
  endfunction

  // One router goes into reset: every packet whose head is in it or on its way into it is lost
  function void reset_node(int node);
    int unsigned ids[$];
    in_reset[node] = 1;
    clear_expected(node);
    banks_reset(node, kz_tb_pkg::net_vif.cycle);
    mailbox_pops_at.delete(node);
    reinjects_at.delete(node);
    reinjects_unsure_at.delete(node);
    ejections_at.delete(node);
    timeouts_at.delete(node);
    dead_drops_at.delete(node);
    control_ejections_at.delete(node);
    foreach (packets[id]) if (packets[id].state == PacketInFlight && packets[id].at_node == node) ids.push_back(id);

    // A packet whose head went in while a neighbour still sends the rest is drained there, so
    // it stays known until the drop that follows
    foreach (ids[i])
      if (still_sent(ids[i])) begin
        mark_broken(ids[i], 1'b1);
      end else begin
        lose(ids[i]);
        reset_losses++;
      end
  endfunction

  function bit still_sent(int unsigned id);
    for (int link_end = 0; link_end < kz_tb_pkg::MaxEnds; link_end++)
      for (int lane = 0; lane < kz_pkg::NumLanes; lane++)
        if (open_id[link_end][lane] == id) return 1;
    return 0;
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
        if (kz_tb_pkg::coverage != null) kz_tb_pkg::coverage.drop(CoverDeadInNetwork, packet.in_lane);
        expect_count(at, ExpectDeadDest, 0, 1);
        if (drained_here) begin
          expect_count(at, ExpectDrain, 0, 1);
          expect_count(at, ExpectDrainFlit, 0, packet.length);
        end
      end else if (drained_here) begin
        hidden_drains++;
        if (kz_tb_pkg::coverage != null) kz_tb_pkg::coverage.drop(CoverDrainHeadInRegister, packet.in_lane);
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
    if (controls_sent + reports > 0)
      $display("scoreboard: control messages sent %0d, fault reports %0d, mailbox pops %0d, lost-path ejections %0d, timeouts %0d",
               controls_sent, reports, mailbox_delivered, lost_paths, timeouts);
    if (lost_paths > 0) begin
      int unsigned again = 0, most = 0;
      foreach (ejections_of[id]) begin
        if (ejections_of[id] > 1) again++;
        if (ejections_of[id] > most) most = ejections_of[id];
      end
      $display("scoreboard: lost paths: unbound %0d, no table port %0d, table ports down %0d, table ports up for part of the stay %0d, a table port live %0d",
               lost_kinds[LostUnbound], lost_kinds[LostNoEntry], lost_kinds[LostLinksDown],
               lost_kinds[LostLinksChanged], lost_kinds[LostPathLive]);
      $display("scoreboard: lost paths: %0d recoveries, %0d escape or control heads, %0d of reinjected packets, %0d packets ejected, %0d of them more than once, at most %0d times",
               lost_recovered, lost_paths - lost_recovered, lost_reinjected,
               ejections_of.size(), again, most);
    end
    if (dropped > 0)
      $display("scoreboard: dropped by the user with a full store %0d: lost path %0d, timeout %0d",
               dropped, user_drops[int'(kz_pkg::EjectLostPath)], user_drops[int'(kz_pkg::EjectTimeout)]);
    if (trips + truncations + drains + reset_losses + dead_losses + exposures > 0)
      $display("scoreboard: faults: trips %0d truncated %0d drained %0d (hidden heads %0d, over a return %0d) exposed %0d (escape %0d) lost to resets %0d to dead nodes %0d cut %0d mailbox %0d",
               trips, truncations, drains, hidden_drains, drains_over_return, exposures,
               escape_exposures, reset_losses, dead_losses, broken_losses, mailbox_delivered);
  endfunction
endclass

// Hooks of the link models for the fault model
function automatic void fault_link_pin(int index, int port, kz_pkg::kz_flit_t flit, bit up,
                                       bit entered);
  if (scoreboard != null && monitors_on)
    scoreboard.on_link_pin(index, port, flit, up, entered, net_vif.cycle);
endfunction

function automatic void fault_link_arrive(int index, int port, kz_pkg::kz_flit_t flit);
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
