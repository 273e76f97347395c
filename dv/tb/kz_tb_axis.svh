// AXI4-Stream agents of one router: ingress driver and egress monitor

class kz_tb_ingress;
  virtual kz_tb_node_if vif;
  int          index;
  int          node;
  kz_tb_packet queue[$];
  kz_tb_packet current;
  int          beat;
  bit          valid;
  bit          own_beat;
  int          gap_percent = 10;

  // Ejected packets waiting to be sent again, ahead of new packets. The store holds whole
  // packets, and an ejected packet that finds it full is dropped, as the specification lets
  // the user do, and counted here and by the scoreboard.
  kz_tb_packet reinject_store[$];
  int          reinject_depth = 64;
  int          reinject_high;
  int unsigned dropped;

  // Statistics
  int unsigned beats_sent;
  int unsigned packets_sent;
  int unsigned reinjected;

  // First beats accepted, new and reinjected packets, while recording
  bit          recording;
  int unsigned new_starts[$];
  int unsigned reinject_starts[$];

  // Longest run of cycles with TVALID high and TREADY low, while measuring
  bit          measuring;
  int unsigned stall_run;
  int unsigned longest_stall;
  int unsigned longest_stall_cycle;

  function new(virtual kz_tb_node_if vif, int index, int node);
    this.vif = vif;
    this.index = index;
    this.node = node;
  endfunction

  function bit idle();
    return current == null && queue.size() == 0 && reinject_store.size() == 0;
  endfunction

  function bit full();
    return reinject_store.size() >= reinject_depth;
  endfunction

  function void store(kz_tb_packet packet);
    if (reinject_store.size() >= reinject_depth)
      kz_tb_pkg::tb_error($sformatf("ingress %03h: reinjection storage of %0d packets is full",
                                    node, reinject_depth));
    reinject_store.push_back(packet);
    if (reinject_store.size() > reinject_high) reinject_high = reinject_store.size();
  endfunction

  function bit [127:0] beat_of(kz_tb_packet packet, int beat);
    bit [127:0] data = packet.beat_data(beat);
    if (beat == 0 && packet.reinject) data[23:12] = 12'(packet.src);
    return data;
  endfunction

  // Once per cycle, just after the clock edge
  task step(kz_tb_scoreboard scoreboard, int unsigned cycle);
    kz_pkg::kz_axis_in_req_t req;
    if (kz_tb_pkg::coverage != null) kz_tb_pkg::coverage.ingress_cycle(node, vif.rst_n !== 1'b1, valid, beat == 0, current != null && current.reinject, vif.ingress_rsp.tready === 1'b1);

    // A packet cut by a reset is lost with the router; one not started is sent later
    if (vif.rst_n !== 1'b1) begin
      kz_tb_apb::committed[node] = 0;
      if (current != null && beat > 0) current = null;
      beat = 0;
      valid = 0;
      own_beat = 0;
      vif.ingress_req <= '0;
      return;
    end

    if (measuring && valid && vif.ingress_rsp.tready !== 1'b1) begin
      stall_run++;
      if (stall_run > longest_stall) begin
        longest_stall = stall_run;
        longest_stall_cycle = cycle;
      end
    end else begin
      stall_run = 0;
    end

    if (valid && vif.ingress_rsp.tready === 1'b1) begin
      if (beat == 0) begin
        scoreboard.on_inject(current, index, cycle);
        if (current.reinject) reinjected++;
        if (recording) begin
          if (current.reinject) reinject_starts.push_back(cycle);
          else new_starts.push_back(cycle);
        end
      end
      beats_sent++;
      beat++;
      valid = 0;
      if (beat == current.length) begin
        packets_sent++;
        current = null;
        beat = 0;
      end
    end

    // TVALID stays up with the same beat until it is taken
    if (valid) return;
    // Firmware enables a router before it commits its first bank; no packet starts between.
    // A first beat that a test put on the bus itself stays there until it is taken, and
    // is ours from then on. A beat of ours is still on the bus in the cycle it is taken.
    if (beat == 0 && !(kz_tb_apb::committed.exists(node) && kz_tb_apb::committed[node])) begin
      if (vif.ingress_req.tvalid === 1'b1 && !own_beat) begin
        if (current == null && queue.size() > 0) current = queue.pop_front();
        valid = current != null;
        own_beat = valid;
        if (valid) return;
      end
      own_beat = 0;
      vif.ingress_req <= '0;
      return;
    end
    if (current == null && reinject_store.size() > 0) begin
      current = reinject_store.pop_front();
      beat = 0;
    end else if (current == null && queue.size() > 0) begin
      current = queue.pop_front();
      beat = 0;
    end
    req = '0;
    if (current != null && $urandom_range(99) >= gap_percent) begin
      valid = 1;
      req.tvalid = 1'b1;
      req.tdata = beat_of(current, beat);
      req.tlast = beat == current.length - 1;
      req.tuser.first = beat == 0;
      req.tuser.reinject = current.reinject;
    end
    own_beat = req.tvalid;
    vif.ingress_req <= req;
  endtask
endclass

class kz_tb_egress;
  virtual kz_tb_node_if vif;
  int index;
  int node;
  int ready_percent = 100;
  bit hold_off;

  bit [127:0]                  beats[$];
  kz_pkg::kz_axis_out_user_t   users[$];
  bit                          ready;
  kz_pkg::kz_axis_out_req_t    last_req;
  bit                          waiting;

  int unsigned beats_taken;

  function new(virtual kz_tb_node_if vif, int index, int node);
    this.vif = vif;
    this.index = index;
    this.node = node;
  endfunction

  task step(kz_tb_scoreboard scoreboard, int unsigned cycle);
    kz_pkg::kz_axis_out_req_t req;
    kz_pkg::kz_axis_rsp_t rsp;

    if (vif.rst_n !== 1'b1) begin
      beats.delete();
      users.delete();
      ready = 0;
      waiting = 0;
      vif.egress_rsp <= '0;
      return;
    end

    req = vif.egress_req;

    // A beat offered and not taken stays unchanged, and a packet streams whole
    if (waiting && (req.tvalid !== 1'b1 || req != last_req))
      kz_tb_pkg::tb_error($sformatf("egress %03h: beat changed before it was taken", node));
    if (beats.size() > 0 && req.tvalid !== 1'b1)
      kz_tb_pkg::tb_error($sformatf("egress %03h: gap inside a packet after beat %0d", node,
                                    beats.size()));

    if (req.tvalid === 1'b1 && ready) begin
      if (req.tuser.first !== (beats.size() == 0))
        kz_tb_pkg::tb_error($sformatf("egress %03h: TUSER first is %0b on beat %0d", node,
                                      req.tuser.first, beats.size()));
      beats.push_back(req.tdata);
      users.push_back(req.tuser);
      beats_taken++;
      if (req.tlast === 1'b1) begin
        scoreboard.on_egress(index, beats, users, cycle);
        beats.delete();
        users.delete();
      end else if (beats.size() >= kz_pkg::MaxPacketFlits) begin
        kz_tb_pkg::tb_error($sformatf("egress %03h: packet longer than %0d beats", node,
                                      kz_pkg::MaxPacketFlits));
        beats.delete();
        users.delete();
      end
    end
    waiting = req.tvalid === 1'b1 && !ready;
    last_req = req;

    ready = !hold_off && $urandom_range(99) < ready_percent;
    rsp.tready = ready;
    vif.egress_rsp <= rsp;
  endtask
endclass
