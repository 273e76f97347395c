// Host traffic model of one node

class kz_ar_tb_host;
  virtual kz_ar_tb_node_if vif;
  int index;
  kz_ar_tb_scoreboard scoreboard;
  kz_ar_tb_network network;

  // Knobs
  int unsigned rate_permille = 0;
  int unsigned gap_percent = 10;
  int unsigned ready_percent = 80;
  int unsigned coll_bit_percent = 0;
  int          targets[$];

  // Sending
  kz_ar_tb_packet new_queue[$];
  kz_ar_tb_packet reinject_queue[$];
  kz_ar_tb_packet current;
  int             beat;
  bit             valid;
  bit             ready;

  // Receiving
  bit [127:0]     rx_flits[$];
  bit             rx_open;
  kz_axis_out_user_t rx_user;

  // Figures
  int unsigned sent;
  int unsigned received;
  int unsigned reinjected;
  int unsigned coll_bits_set;

  static int unsigned next_id = 1;

  function new(virtual kz_ar_tb_node_if vif, int index, kz_ar_tb_scoreboard scoreboard,
               kz_ar_tb_network network);
    this.vif = vif;
    this.index = index;
    this.scoreboard = scoreboard;
    this.network = network;
  endfunction

  function bit idle();
    return current == null && new_queue.size() == 0 && reinject_queue.size() == 0 && !rx_open;
  endfunction

  // New host packet to a target; a marked one has the collective bit set. A packet longer than nine
  // flits is cut by the router and is not expected anywhere.
  function kz_ar_tb_packet make_packet(int to, int flits);
    kz_ar_tb_packet packet = new();
    kz_ar_tb_packet expected;
    bit [127:0] head = random_flit();
    int unsigned id = next_id++;
    head[HeaderWidth-1:0] = '0;
    head[NodeWidth-1:0] = network.node_of[to];
    head[HeaderWidth] = 1'b0;
    head[127:96] = id;
    packet.flits.push_back(head);
    for (int f = 1; f < flits; f++) packet.flits.push_back(random_flit());
    packet.from = index;

    expected = packet.copy();
    expected.flits[0][2*NodeWidth-1:NodeWidth] = network.node_of[index];
    if (flits <= MaxPacketFlits) scoreboard.host_expect(id, to, expected);

    if (coll_bit_percent != 0 && chance(coll_bit_percent)) begin
      packet.flits[0][HeaderWidth] = 1'b1;
      coll_bits_set++;
    end
    new_queue.push_back(packet);
    return packet;
  endfunction

  function void step();
    kz_axis_in_req_t req;
    kz_axis_out_req_t out;
    if (vif.rst_n !== 1'b1) begin
      // A packet cut by the reset is lost with the engine's buffer
      if (current != null && beat > 0) begin
        scoreboard.host_lost(current);
        current = null;
      end
      beat = 0;
      valid = 0;
      rx_open = 0;
      rx_flits.delete();
      vif.host_in_req <= '0;
      vif.host_out_rsp <= '0;
      return;
    end

    // Ingress: reinjections first at packet boundaries
    if (valid && vif.host_in_rsp.tready === 1'b1) begin
      beat++;
      if (beat == current.flits.size()) begin
        if (current.reinject) reinjected++;
        else sent++;
        current = null;
        beat = 0;
      end
    end
    if (rate_permille != 0 && targets.size() != 0 && $urandom_range(999, 0) < rate_permille)
      void'(make_packet(targets[$urandom_range(targets.size() - 1, 0)], $urandom_range(MaxPacketFlits, 1)));
    if (current == null) begin
      if (reinject_queue.size() != 0) current = reinject_queue.pop_front();
      else if (new_queue.size() != 0) current = new_queue.pop_front();
    end
    if (!(valid && vif.host_in_rsp.tready !== 1'b1)) valid = current != null && !chance(gap_percent);
    req = '0;
    if (valid) begin
      req.tvalid = 1'b1;
      req.tdata = current.flits[beat];
      req.tlast = beat == current.flits.size() - 1;
      req.tuser.first = beat == 0;
      req.tuser.reinject = current.reinject;
    end
    vif.host_in_req <= req;

    // Egress
    out = vif.host_out_req;
    if (ready && out.tvalid === 1'b1) receive_beat(out);
    ready = chance(ready_percent);
    vif.host_out_rsp <= kz_axis_rsp_t'(ready);
  endfunction

  function void receive_beat(kz_axis_out_req_t out);
    if (out.tuser.control !== 1'b0) tb_error($sformatf("host %0d: egress TUSER.control set", index));
    if (out.tuser.first) begin
      if (rx_open) tb_error($sformatf("host %0d: egress first beat inside a packet", index));
      rx_flits.delete();
      rx_open = 1;
      rx_user = out.tuser;
    end else if (!rx_open) begin
      tb_error($sformatf("host %0d: egress beat outside a packet", index));
      return;
    end else if (out.tuser.reinject != rx_user.reinject || out.tuser.cause != rx_user.cause) begin
      tb_error($sformatf("host %0d: egress TUSER changed inside a packet", index));
    end
    rx_flits.push_back(out.tdata);
    if (rx_flits.size() > MaxPacketFlits) tb_error($sformatf("host %0d: egress packet too long", index));
    if (!out.tlast) return;
    rx_open = 0;

    if (rx_flits[0][HeaderWidth])
      tb_error($sformatf("host %0d: packet with the collective bit set on host egress", index));
    if (rx_user.reinject) begin
      kz_ar_tb_packet packet = new();
      packet.flits = rx_flits;
      packet.from = index;
      packet.reinject = 1;
      reinject_queue.push_back(packet);
    end else begin
      received++;
      scoreboard.host_arrived(index, rx_flits);
    end
  endfunction
endclass
