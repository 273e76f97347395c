// Network model that plays the router for every engine

class kz_ar_tb_network;
  virtual kz_ar_tb_node_if pins [MaxEngines];
  int engines;

  // Node number of each engine and engine of each node number
  int unsigned node_of [MaxEngines];
  int          index_of[int unsigned];

  // Knobs, all off but the delay
  int unsigned delay_min = 10;
  int unsigned delay_max = 30;
  bit          reorder = 0;
  int unsigned drop_permille = 0;
  int unsigned drop_kinds = 8'h3F;
  int unsigned late_permille = 0;
  int unsigned late_kinds = 8'h3F;
  int unsigned late_min = 2000;
  int unsigned late_max = 6000;
  int unsigned eject_permille = 0;
  int unsigned eject_host_permille = 0;
  int unsigned ingress_ready_percent = 100;

  // Router ingress of an engine that takes nothing while set
  bit          ingress_held[MaxEngines];

  // Data packets to lose on their first send, by stream and sequence number. A loss is spent by
  // the send it takes, so the packet sent again gets through.
  bit          lose_first[int unsigned][int unsigned];

  // A dead node neither sends nor receives, as when the router drops at a dead destination. A
  // muted one takes its packets and answers nothing.
  bit          dead[MaxEngines];
  bit          mute[MaxEngines];

  // Acks of this engine arrive as a wait at once and as the ack ack_hold cycles later, as from a
  // busy successor
  int          ack_to_wait = -1;
  int unsigned ack_hold = 250;

  // Engine packets as they enter the network, kept while keep_log is set
  bit             keep_log = 0;
  kz_ar_tb_packet log[$];

  // Engine packets as each engine takes them from its egress, ejected ones included, kept while
  // keep_log is set
  kz_ar_tb_packet arrivals[$];
  int             arrival_engine[$];

  // Host packets that the router closes at a ninth beat without TLAST, and the state of dropping
  // the rest of such a packet up to its TLAST. Other packets may come before that rest, because
  // the engine ends a host packet at its ninth beat.
  int unsigned    cut_host[MaxEngines];
  kz_ar_tb_packet cut_packets[$];
  bit             discard[MaxEngines];
  bit             in_reset[MaxEngines];

  // First cycle in which the head beat now waiting at ingress was presented
  int unsigned    head_shown[MaxEngines];
  bit             head_showing[MaxEngines];

  // Packets of one collective number are copied here when record_coll matches, for late replays
  int          record_coll = -1;
  kz_ar_tb_packet recorded[$];

  // Ingress and egress state per engine
  kz_ar_tb_packet open[MaxEngines];
  kz_ar_tb_packet pending[MaxEngines][$];
  int unsigned    last_deliver[MaxEngines];
  kz_ar_tb_packet current[MaxEngines];
  int             beat[MaxEngines];
  bit             in_ready[MaxEngines];
  int unsigned    stall_run[MaxEngines];

  // Figures
  int unsigned taken[MaxEngines];
  int unsigned delivered[MaxEngines];
  int unsigned engine_sent[MaxEngines][8];
  int unsigned dropped;
  int unsigned dropped_dead;
  int unsigned late;
  int unsigned ejected_engine[MaxEngines];
  int unsigned ejected_host;
  int unsigned replayed;
  int unsigned longest_stall;
  int unsigned data_flits;

  kz_ar_tb_scoreboard scoreboard;

  // Transport checks by stream, keyed by engine, collective number and phase: the highest ack
  // count delivered to the sender, and the data packets delivered to the receiver
  int unsigned acked     [int unsigned];
  bit          whole     [int unsigned];
  bit          received  [int unsigned][int unsigned];
  int unsigned in_order  [int unsigned];
  int unsigned window_checks;

  // Last engine packets taken, for the log of a hang
  string       recent[$];
  int unsigned ack_checks;

  function new(int engines);
    this.engines = engines;
    for (int e = 0; e < MaxEngines; e++) begin
      pins[e] = node_vif[e];
      node_of[e] = e;
      dead[e] = 0;
      mute[e] = 0;
      cut_host[e] = 0;
      discard[e] = 0;
      in_reset[e] = 0;
      head_showing[e] = 0;
      open[e] = null;
      current[e] = null;
      beat[e] = 0;
      in_ready[e] = 0;
      last_deliver[e] = 0;
      stall_run[e] = 0;
      taken[e] = 0;
      delivered[e] = 0;
      ejected_engine[e] = 0;
      for (int k = 0; k < 8; k++) engine_sent[e][k] = 0;
    end
    for (int e = 0; e < engines; e++) index_of[e] = e;
  endfunction

  // Node numbers of the engines, distinct
  function void set_nodes(int unsigned nodes[$]);
    index_of.delete();
    for (int e = 0; e < engines; e++) begin
      node_of[e] = nodes[e];
      if (index_of.exists(nodes[e])) tb_error($sformatf("node %03h given twice", nodes[e]));
      index_of[nodes[e]] = e;
    end
  endfunction

  function bit idle();
    for (int e = 0; e < engines; e++)
      if (open[e] != null || current[e] != null || pending[e].size() != 0) return 0;
    return 1;
  endfunction

  function void step();
    for (int e = 0; e < engines; e++) begin
      step_ingress(e);
      step_egress(e);
    end
  endfunction

  // Router ingress of one engine
  function void step_ingress(int e);
    kz_axis_in_req_t req = pins[e].rtr_in_req;
    if (pins[e].rst_n !== 1'b1) begin
      if (!in_reset[e] && scoreboard != null) scoreboard.forget(e);
      in_reset[e] = 1;
      retx_setting[e] = DefaultRetxTime;
      open[e] = null;
      discard[e] = 0;
      head_showing[e] = 0;
      in_ready[e] = 0;
      pins[e].rtr_in_rsp <= '0;
      return;
    end
    in_reset[e] = 0;

    if (req.tvalid === 1'b1 && req.tuser.first && !head_showing[e]) begin
      head_showing[e] = 1;
      head_shown[e] = now();
      if (scoreboard != null && req.tdata[HeaderWidth]) scoreboard.on_head_shown(e, req.tdata);
    end
    if (in_ready[e] && req.tvalid === 1'b1) begin
      if (req.tuser.first) begin
        if (open[e] != null) tb_error($sformatf("engine %0d: first beat inside a packet", e));
        open[e] = new();
        open[e].from = e;
        open[e].reinject = req.tuser.reinject;
        open[e].shown_at = head_shown[e];
        open[e].taken_at = now();
        head_showing[e] = 0;
      end else if (open[e] == null) begin
        if (!discard[e]) tb_error($sformatf("engine %0d: router ingress beat outside a packet", e));
        else if (req.tlast) discard[e] = 0;
      end else if (req.tuser.reinject != open[e].reinject) begin
        tb_error($sformatf("engine %0d: TUSER.reinject changed inside a packet", e));
      end
      if (open[e] != null) begin
        open[e].flits.push_back(req.tdata);
        if (scoreboard != null && open[e].engine()) scoreboard.on_engine_beat(e);
        if (req.tlast) begin
          route(open[e]);
          open[e] = null;
        end else if (open[e].flits.size() == MaxPacketFlits) begin
          // The router ends the packet with a poisoned tail, so it never arrives, and drops the
          // beats after it up to TLAST
          if (open[e].engine())
            tb_error($sformatf("engine %0d: engine packet of %0d flits without TLAST", e, MaxPacketFlits));
          $display("cycle %0d: engine %0d: host packet cut at beat %0d without TLAST", now(), e, MaxPacketFlits);
          cut_host[e]++;
          cut_packets.push_back(open[e]);
          open[e] = null;
          discard[e] = 1;
        end
      end
    end

    in_ready[e] = !ingress_held[e] && chance(ingress_ready_percent);
    pins[e].rtr_in_rsp <= kz_axis_rsp_t'(in_ready[e]);
  endfunction

  // A whole packet in from engine e: header as the router fills it, then its fate
  function void route(kz_ar_tb_packet packet);
    int e = packet.from;
    int unsigned dest;
    bit [127:0] head = packet.flits[0];
    taken[e]++;

    if (packet.engine() && !packet.reinject && head[HeaderWidth-1:NodeWidth] != '0)
      tb_error($sformatf("engine %0d: engine packet with header bits %0d:%0d not zero: %012h", e,
                         HeaderWidth - 1, NodeWidth, head[HeaderWidth-1:0]));
    if (packet.engine() && packet.reinject)
      tb_error($sformatf("engine %0d: engine packet sent for reinjection: %s", e, packet.describe()));
    if (!packet.reinject) head[2*NodeWidth-1:NodeWidth] = node_of[e];
    head[HeaderWidth-1:2*NodeWidth] = '0;
    head[39] = packet.reinject;
    packet.flits[0] = head;
    packet.reinject = 0;
    packet.cause = 0;

    if (packet.engine()) begin
      recent.push_back($sformatf("cycle %0d: %s", now(), packet.describe()));
      if (recent.size() > 24) void'(recent.pop_front());
      check_sent(e, packet);
      engine_sent[e][packet.kind()]++;
      if (packet.kind() == KindData) data_flits += packet.flits.size();
      if (scoreboard != null) scoreboard.on_engine_packet(e, packet);
      if (keep_log) log.push_back(packet.copy());
      if (record_coll >= 0 && packet.kind() == KindData && packet.coll() == record_coll)
        recorded.push_back(packet.copy());
    end

    dest = packet.dest();
    if (!index_of.exists(dest) || dead[index_of[dest]] || dead[e] || (mute[e] && packet.engine())) begin
      dropped_dead++;
      return;
    end
    if (packet.engine() && packet.kind() == KindData && lose_planned(e, packet)) begin
      dropped++;
      $display("cycle %0d: %s lost on its first send", now(), packet.describe());
      return;
    end
    if (packet.engine() && drop_permille != 0 && drop_kinds[packet.kind()] &&
        $urandom_range(999, 0) < drop_permille) begin
      dropped++;
      return;
    end

    // Ejection sends the packet back out of the sender's own egress
    if ((packet.engine() && $urandom_range(999, 0) < eject_permille) ||
        (!packet.engine() && $urandom_range(999, 0) < eject_host_permille)) begin
      packet.reinject = 1;
      packet.cause = $urandom_range(2, 1);
      packet.flits[0][41:39] = {packet.cause, 1'b1};
      if (packet.engine()) ejected_engine[e]++;
      else ejected_host++;
      schedule(e, packet, delay());
      return;
    end

    if (packet.engine() && late_permille != 0 && late_kinds[packet.kind()] &&
        $urandom_range(999, 0) < late_permille) begin
      int unsigned hold = $urandom_range(late_max, late_min);
      late++;
      $display("cycle %0d: %s held back for %0d cycles", now(), packet.describe(), hold);
      schedule(index_of[dest], packet, hold);
      return;
    end

    if (packet.engine() && packet.kind() == KindAck && e == ack_to_wait) begin
      kz_ar_tb_packet wait_packet = kz_ar_tb_packet::control(KindWait, node_of[e], dest, packet.coll(),
                                                             packet.phase());
      schedule(index_of[dest], wait_packet, delay());
      schedule(index_of[dest], packet, ack_hold + delay(), 0);
      return;
    end
    schedule(index_of[dest], packet, delay());
  endfunction

  function void lose_first_send(int e, int unsigned coll, int unsigned phase, int unsigned seq);
    lose_first[stream_key(e, coll, phase)][seq] = 1;
  endfunction

  function bit lose_planned(int e, kz_ar_tb_packet packet);
    int unsigned key = stream_key(e, packet.coll(), packet.phase());
    int unsigned seq = packet.data_fields().seq;
    if (!lose_first.exists(key) || !lose_first[key].exists(seq)) return 0;
    lose_first[key].delete(seq);
    return 1;
  endfunction

  function int unsigned delay();
    return $urandom_range(delay_max, delay_min);
  endfunction

  // Queued by delivery time. Without reordering a packet never passes an earlier one to the
  // same engine, apart from late deliveries.
  function void schedule(int to, kz_ar_tb_packet packet, int unsigned wait_cycles, bit keep_order = 1);
    int unsigned at = now() + wait_cycles;
    int position;
    if (keep_order && !reorder && wait_cycles < late_min) begin
      if (at < last_deliver[to]) at = last_deliver[to];
      last_deliver[to] = at;
    end
    packet.deliver_at = at;
    position = pending[to].size();
    while (position > 0 && pending[to][position-1].deliver_at > at) position--;
    pending[to].insert(position, packet);
  endfunction

  // An extra copy from outside, such as an old packet delivered late
  function void inject(int to, kz_ar_tb_packet packet, int unsigned wait_cycles);
    replayed++;
    schedule(to, packet.copy(), wait_cycles);
  endfunction

  function int unsigned stream_key(int e, int unsigned coll, int unsigned phase);
    return (e << 19) | (coll << 3) | phase;
  endfunction

  // What the engine at e has been told or has been given
  function void note_delivered(int e, kz_ar_tb_packet packet);
    int unsigned key = stream_key(e, packet.coll(), packet.phase());
    if (packet.kind() == KindAck) begin
      kz_ar_ack_fields_t ack = packet.ack_fields();
      if (ack.whole) whole[key] = 1;
      if (!acked.exists(key) || ack.count > acked[key]) acked[key] = ack.count;
    end else if (packet.kind() == KindData) begin
      kz_ar_data_fields_t data = packet.data_fields();
      received[key][data.seq] = 1;
      if (!in_order.exists(key)) in_order[key] = 0;
      while (received[key].exists(in_order[key])) in_order[key]++;
    end
  endfunction

  // Window: no data packet at or past the highest ack count the sender was given plus 16. Acks:
  // every packet they claim was delivered to the engine that claims it.
  function void check_sent(int e, kz_ar_tb_packet packet);
    int unsigned key = stream_key(e, packet.coll(), packet.phase());
    if (packet.kind() == KindData) begin
      kz_ar_data_fields_t data = packet.data_fields();
      int unsigned base = acked.exists(key) ? acked[key] : 0;
      window_checks++;
      if (!whole.exists(key) && data.seq >= base + KzArDefaultCfg.Window)
        tb_error($sformatf("engine %0d: %s beyond the window, highest ack count delivered %0d", e,
                           packet.describe(), base));
    end else if (packet.kind() == KindAck) begin
      kz_ar_ack_fields_t ack = packet.ack_fields();
      int unsigned have = in_order.exists(key) ? in_order[key] : 0;
      ack_checks++;
      if (ack.whole) return;
      if (ack.count > have)
        tb_error($sformatf("engine %0d: %s, but only seq below %0d were delivered to it in order", e,
                           packet.describe(), have));
      for (int i = 0; i < AckBitmapWidth; i++)
        if (ack.bitmap[i] && !(received.exists(key) && received[key].exists(ack.count + 1 + i)))
          tb_error($sformatf("engine %0d: %s claims seq %0d, never delivered to it", e, packet.describe(),
                             ack.count + 1 + i));
    end
  endfunction

  // Router egress of one engine, whole packets without gaps
  function void step_egress(int e);
    kz_axis_out_req_t req;
    if (pins[e].rst_n !== 1'b1) begin
      current[e] = null;
      beat[e] = 0;
      stall_run[e] = 0;
      pins[e].rtr_out_req <= '0;
      return;
    end

    if (current[e] != null) begin
      if (pins[e].rtr_out_rsp.tready === 1'b1) begin
        stall_run[e] = 0;
        beat[e]++;
        if (beat[e] == current[e].flits.size()) begin
          current[e].arrived_at = now();
          if (keep_log && current[e].engine()) begin
            arrivals.push_back(current[e]);
            arrival_engine.push_back(e);
          end
          if (current[e].engine() && !current[e].reinject) begin
            note_delivered(e, current[e]);
            if (scoreboard != null) scoreboard.on_delivered(e, current[e]);
          end
          delivered[e]++;
          current[e] = null;
          beat[e] = 0;
        end
      end else begin
        stall_run[e]++;
        if (stall_run[e] > longest_stall) longest_stall = stall_run[e];
      end
    end

    if (current[e] == null && pending[e].size() != 0 && pending[e][0].deliver_at <= now()) begin
      current[e] = pending[e].pop_front();
      beat[e] = 0;
    end

    req = '0;
    if (current[e] != null) begin
      req.tvalid = 1'b1;
      req.tdata = current[e].flits[beat[e]];
      req.tlast = beat[e] == current[e].flits.size() - 1;
      req.tuser.first = beat[e] == 0;
      req.tuser.reinject = current[e].reinject;
      req.tuser.cause = eject_cause_e'(current[e].cause);
      req.tuser.control = 1'b0;
    end
    pins[e].rtr_out_req <= req;
  endfunction
endclass
