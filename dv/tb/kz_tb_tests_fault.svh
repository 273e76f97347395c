// Network tests of link faults, node deaths and the reset of one router, selected by +test=NAME

class kz_tb_tests_fault extends kz_tb_tests;
  int trip_wait_limit = 4000;

  function new(kz_tb_env env);
    super.new(env);
    scoreboard.fault_trace = plusarg("fault_trace", 0) != 0;
  endfunction

  static function bit has(string name);
    return name inside {"fault_drop", "fault_head", "fault_control", "fault_recovering",
                        "fault_flap", "reset_one", "fault_throughput", "reroute_waiting_head",
                        "region_head_link_back", "egress_disable", "egress_disable_hang"};
  endfunction

  task run_fault(string name);
    case (name)
      "fault_drop": fault_drop();
      "fault_head": fault_head();
      "fault_control": fault_control();
      "fault_recovering": fault_recovering();
      "fault_flap": fault_flap();
      "reset_one": reset_one();
      "fault_throughput": fault_throughput();
      "reroute_waiting_head": reroute_waiting_head();
      "region_head_link_back": region_head_link_back();
      "egress_disable": egress_cut('{9, 3}, '{2, 9});
      "egress_disable_hang": egress_cut('{8}, '{9, 1});
      default: kz_tb_pkg::tb_error($sformatf("no fault test named '%s'", name));
    endcase
  endtask

  // Setup
  function void set_link_latency();
    int latency = plusarg("link_latency", 0);
    if (latency == 0) return;
    for (int link_end = 0; link_end < kz_tb_pkg::MaxEnds; link_end++) env.net.latency[link_end] = latency;
  endfunction

  function void draw_drop_skews();
    foreach (env.topo.nodes[i])
      for (int port = 1; port <= kz_pkg::NumNetPorts; port++)
        env.net.drop_skew[env.link_end(i, port)] = $urandom_range(8, 0);
  endfunction

  task start_traffic(int load);
    env.load_milli = load;
    env.set_gaps(10);
    env.set_ready(90);
    env.generating = 1;
  endtask

  function int peer_end(int index, int port);
    int peer = env.topo.neighbour(env.topo.nodes[index], port);
    return env.link_end(env.index(peer), kz_topology::opposite(port));
  endfunction

  function bit port_built(int index, int port);
    return env.net.built[env.link_end(index, port)] === 1'b1;
  endfunction

  // Trips: break a link when one end sends beat `beat` of a packet on `lane`
  task trip_link(int index, int port, int lane, int beat, int unsigned hold, output bit fired);
    int link_end = env.link_end(index, port);
    int unsigned trips_seen = scoreboard.trips;
    int unsigned waited = 0;
    env.net.trip_lane[link_end] = lane;
    env.net.trip_beat[link_end] = beat;
    env.net.trip_hold[link_end] = hold;
    env.net.trip_id[link_end]++;
    while (scoreboard.trips == trips_seen && waited < trip_wait_limit) begin
      env.wait_cycles(1);
      waited++;
    end
    env.net.trip_lane[link_end] = -1;
    fired = scoreboard.trips != trips_seen;
    if (fired)
      $display("fault: link from %03h port %0d broke at cycle %0d on lane %0d beat %0d, packet %0d, down %0d cycles",
               env.topo.nodes[index], port, scoreboard.last_trip_cycle, lane, beat,
               scoreboard.trip_ids[$], hold);
  endtask

  // A random link end that is up, on the given ports
  function void pick_end(int ports[$], output int index, output int port);
    do begin
      index = $urandom_range(env.count - 1);
      port = ports[$urandom_range(ports.size() - 1)];
    end while (!port_built(index, port) || env.net.link_up[env.link_end(index, port)] !== 1'b1);
  endfunction

  function void built_ports(output int ports[$]);
    ports.delete();
    for (int port = 1; port <= kz_pkg::NumNetPorts; port++)
      if (port_built(0, port)) ports.push_back(port);
  endfunction

  // A link held down by the test, at both ends
  task break_link(int index, int port);
    env.net.fail[env.link_end(index, port)] = 1'b1;
  endtask

  task mend_link(int index, int port);
    env.net.fail[env.link_end(index, port)] = 1'b0;
  endtask

  // Firmware: new tables for the network as it is now, loaded into bank 1 of every live router
  // while traffic runs, armed everywhere and then committed everywhere. Without retire, this
  // happens once per run.
  task switch_epoch();
    int new_epoch = env.epoch + 1;
    kz_fw_tables next_tables = env.firmware.compute();
    kz_route_model next_model = new(env.topo, next_tables);
    int unsigned begin_cycle = env.net.cycle;
    next_model.detour_table = env.detour_table;
    scoreboard.add_epoch(next_tables, next_model, new_epoch);
    env.firmware.apb_errors = 0;
    fork
      begin
        foreach (env.apb[i]) begin
          fork
            automatic int index = i;
            load_next(index, next_tables, new_epoch);
          join_none
        end
        wait fork;
      end
    join
    fork
      begin
        foreach (env.apb[i]) begin
          fork
            automatic int index = i;
            begin
              int node = env.topo.nodes[index];
              if (env.topo.alive(node))
                env.firmware.commit(node, env.apb[index], 1, new_epoch, next_tables.in_region(node));
            end
          join_none
        end
        wait fork;
      end
    join
    if (env.firmware.apb_errors != 0)
      kz_tb_pkg::tb_error($sformatf("firmware: %0d register errors in the epoch change",
                                    env.firmware.apb_errors));
    env.tables = next_tables;
    env.model = next_model;
    env.epoch = new_epoch;
    $display("epoch: %0d committed at every router in %0d cycles, root %03h", new_epoch,
             env.net.cycle - begin_cycle, next_tables.root);
  endtask

  task load_next(int index, kz_fw_tables next_tables, int new_epoch);
    int node = env.topo.nodes[index];
    if (!env.topo.alive(node)) return;
    env.firmware.write_bitmap(node, env.apb[index]);
    scoreboard.bitmap_written(node);
    env.firmware.load_bank(node, env.apb[index], next_tables, 1, 1'b1);
    env.firmware.arm(node, env.apb[index], 1, new_epoch, next_tables.in_region(node));
  endtask

  // Links drop in mid-packet on one lane kind, from each port in turn and at random beats, and
  // come back after a random time
  task fault_drop();
    int lane = plusarg("lane", 0);
    int count = plusarg("trips", 8);
    int ports[$];
    int fired_count = 0;
    set_link_latency();
    draw_drop_skews();
    if (lane == int'(kz_pkg::LaneEscape)) begin
      env.threshold = plusarg("threshold", 2);
      env.hop_budget = plusarg("hop_budget", 16);
    end
    env.min_length = plusarg("min_length", 4);
    start();
    start_traffic(plusarg("load", lane == int'(kz_pkg::LaneEscape) ? 500 : 300));
    env.wait_cycles(300);
    built_ports(ports);
    for (int k = 0; k < count; k++) begin
      int index, port, beat;
      int one_port[$];
      bit fired;
      one_port.push_back(ports[k % ports.size()]);
      pick_end(one_port, index, port);
      beat = $urandom_range(plusarg("max_beat", env.max_length - 1), 1);
      trip_link(index, port, lane, beat, $urandom_range(400, 20), fired);
      if (fired) fired_count++;
      env.wait_cycles($urandom_range(600, 200));
    end
    env.wait_cycles(300);
    finish_fault();
    $display("RESULT fault_drop lane %0d trips %0d of %0d truncated %0d drained %0d", lane,
             fired_count, count, scoreboard.truncations, scoreboard.drains);
    if (fired_count < count / 2)
      kz_tb_pkg::tb_error($sformatf("fault_drop: only %0d of %0d links broke on lane %0d", fired_count,
                                    count, lane));
    if (scoreboard.truncations == 0 || scoreboard.drains == 0)
      kz_tb_pkg::tb_error("fault_drop: no packet was cut on both sides of a link");
  endtask

  // A head sits in the output register when its link drops: the sender sees link_up fall in
  // the cycle the head is on its pins. The head is a flit in flight and is lost, and the rest of
  // the packet counts as drained there.
  task fault_head();
    int count = plusarg("trips", 8);
    int ports[$];
    int fired_count = 0;
    int unsigned drains_before;
    set_link_latency();
    start();
    start_traffic(plusarg("load", 300));
    env.wait_cycles(300);
    built_ports(ports);
    for (int k = 0; k < count; k++) begin
      int index, port;
      int one_port[$];
      bit fired;
      one_port.push_back(ports[k % ports.size()]);
      pick_end(one_port, index, port);
      env.net.drop_skew[env.link_end(index, port)] = 0;
      env.net.drop_skew[peer_end(index, port)] = $urandom_range(8, 0);
      drains_before = scoreboard.drains;
      trip_link(index, port, int'(kz_pkg::LaneAdaptive), 0, $urandom_range(200, 20), fired);
      if (fired) begin
        int unsigned id = scoreboard.trip_ids[$];
        fired_count++;
        env.wait_cycles(2);
        if (scoreboard.packets.exists(id) && scoreboard.packets[id].length > 1 &&
            scoreboard.drains == drains_before)
          kz_tb_pkg::tb_error($sformatf("fault_head: the rest of packet %0d is not drained at %03h",
                                        id, env.topo.nodes[index]));
      end
      env.wait_cycles($urandom_range(500, 200));
    end
    env.wait_cycles(300);
    finish_fault();
    $display("RESULT fault_head trips %0d of %0d drained %0d", fired_count, count, scoreboard.drains);
    if (fired_count < count / 2)
      kz_tb_pkg::tb_error($sformatf("fault_head: only %0d of %0d links broke", fired_count, count));
  endtask

  // Control messages through the mailbox; the link a message takes first breaks under it
  task fault_control();
    int count = plusarg("messages", 12);
    int lost_messages = 0;
    set_link_latency();
    start();
    start_traffic(plusarg("load", 200));
    env.wait_cycles(200);
    for (int k = 0; k < count; k++) begin
      int src_index, dest;
      kz_tb_packet message;
      bit broke = (k % 3) == 1;
      int armed[$];
      src_index = $urandom_range(env.count - 1);
      do dest = env.topo.nodes[$urandom_range(env.count - 1)];
      while (env.topo.torus_distance(env.topo.nodes[src_index], dest) < 2);
      message = scoreboard.create_control(env.topo.nodes[src_index], dest, env.net.cycle);

      // Every first hop the tables allow is armed, and the one taken breaks
      if (broke) begin
        bit [5:0] first = env.model.escape_ports(env.topo.nodes[src_index], dest, 1'b0);
        for (int port = 1; port <= kz_pkg::NumNetPorts; port++)
          if (first[port-1]) begin
            int link_end = env.link_end(src_index, port);
            env.net.drop_skew[link_end] = $urandom_range(8, 0);
            env.net.trip_lane[link_end] = int'(kz_pkg::LaneControl);
            env.net.trip_beat[link_end] = 0;
            env.net.trip_hold[link_end] = $urandom_range(200, 20);
            env.net.trip_id[link_end]++;
            armed.push_back(link_end);
          end
      end
      send_control(src_index, message);
      wait_mailbox(message, broke ? 600 : 3000);
      foreach (armed[a]) env.net.trip_lane[armed[a]] = -1;
      if (broke) begin
        if (message.state == PacketInFlight) lost_messages++;
        else if (message.state != PacketQueued)
          kz_tb_pkg::tb_error($sformatf("%s: delivered, though its first link broke under it",
                                        message.describe()));
      end
      env.wait_cycles(100);
    end
    finish_fault();
    $display("RESULT fault_control messages %0d mailbox %0d lost with a link %0d", count,
             scoreboard.mailbox_delivered, lost_messages);
    if (lost_messages == 0) kz_tb_pkg::tb_error("fault_control: no control message was cut");
  endtask

  task send_control(int index, kz_tb_packet message);
    bit [79:0] payload = message.head_payload();
    env.apb[index].write_checked(kz_pkg::RegMboxTxData0, payload[31:0]);
    env.apb[index].write_checked(kz_pkg::RegMboxTxData1, payload[63:32]);
    env.apb[index].write_checked(kz_pkg::RegMboxTxData2, 32'(payload[79:64]));
    env.apb[index].write_checked(kz_pkg::RegMboxTxCmd, 32'(message.dest & 12'hFFF));
  endtask

  // Poll the destination's mailbox, then every mailbox once
  task wait_mailbox(kz_tb_packet message, int unsigned limit);
    int unsigned waited = 0;
    while (message.state == PacketInFlight && waited < limit) begin
      read_mailbox(env.index(message.dest));
      env.wait_cycles(16);
      waited += 20;
    end
    if (message.state == PacketInFlight) foreach (env.apb[i]) read_mailbox(i);
  endtask

  task read_mailbox(int index);
    bit [31:0] status;
    bit [127:0] data;
    env.apb[index].read_checked(kz_pkg::RegMboxStatus, status);
    if (!status[16]) return;
    env.apb[index].read_checked(kz_pkg::RegMboxRxData0, data[31:0]);
    env.apb[index].read_checked(kz_pkg::RegMboxRxData1, data[63:32]);
    env.apb[index].read_checked(kz_pkg::RegMboxRxData2, data[95:64]);
    env.apb[index].read_checked(kz_pkg::RegMboxRxData3, data[127:96]);
    env.apb[index].write_checked(kz_pkg::RegMboxRxPop, 32'h0);
  endtask

  // A link breaks while a recovered head on the escape lane waits at its sender for it
  task fault_recovering();
    int count = plusarg("trips", 6);
    int hits = 0;
    set_link_latency();
    env.threshold = plusarg("threshold", 2);
    env.hop_budget = plusarg("hop_budget", 16);
    start();
    start_traffic(plusarg("load", 600));
    env.set_ready(60);
    env.wait_cycles(300);
    for (int k = 0; k < count; k++) begin
      int unsigned waited = 0;
      scoreboard.watch_escape = 1;
      while (scoreboard.watch_escape && waited < trip_wait_limit) begin
        env.wait_cycles(1);
        waited++;
      end
      if (scoreboard.watch_escape) begin
        scoreboard.watch_escape = 0;
        continue;
      end
      begin
        int index = env.index(scoreboard.watch_node);
        int port = scoreboard.watch_port;
        env.net.drop_skew[env.link_end(index, port)] = 0;
        env.net.drop_skew[peer_end(index, port)] = $urandom_range(8, 0);
        break_link(index, port);
        hits++;
        $display("fault: link from %03h port %0d broke at cycle %0d under escape packet %0d",
                 scoreboard.watch_node, port, env.net.cycle, scoreboard.watch_id);
        env.wait_cycles($urandom_range(600, 200));
        mend_link(index, port);
      end
      env.wait_cycles(300);
    end
    finish_fault();
    $display("RESULT fault_recovering links %0d escape heads waiting on a broken link %0d", hits,
             scoreboard.escape_exposures);
    if (scoreboard.escape_exposures == 0)
      kz_tb_pkg::tb_error("fault_recovering: no escape head was waiting for a link that broke");
  endtask

  // R3: a link flaps while its sender drains a packet, and again while the far end advertises
  // its credits. The sender sees the break five to eight cycles late and the return at once, so
  // its link is down for one to four cycles, and a packet held back by credits is still being
  // drained when it comes back.
  task fault_flap();
    int count = plusarg("trips", 20);
    int ports[$];
    set_link_latency();
    env.min_length = 9;
    env.threshold = plusarg("threshold", 2);
    env.hop_budget = plusarg("hop_budget", 16);
    start();
    start_traffic(plusarg("load", 600));
    env.set_ready(plusarg("ready", 50));
    env.wait_cycles(300);
    built_ports(ports);
    for (int k = 0; k < count && scoreboard.drains_over_return < 2; k++) begin
      int index, port;
      bit fired;
      pick_end(ports, index, port);
      env.net.drop_skew[env.link_end(index, port)] = $urandom_range(8, 5);
      env.net.drop_skew[peer_end(index, port)] = $urandom_range(8, 0);
      env.net.skew[env.link_end(index, port)] = 0;
      env.net.skew[peer_end(index, port)] = $urandom_range(8, 0);
      trip_link(index, port, int'(kz_pkg::LaneAdaptive), 1, 0, fired);
      env.wait_cycles(200);
    end

    // Breaks in the credit advertisement after a rise
    repeat (plusarg("advertise_breaks", 4)) begin
      int index, port;
      int link_end;
      int unsigned waited = 0;
      pick_end(ports, index, port);
      link_end = env.link_end(index, port);
      break_link(index, port);
      env.wait_cycles(12);
      mend_link(index, port);
      while (env.net.link_up[link_end] !== 1'b1 && waited < 100) begin
        env.wait_cycles(1);
        waited++;
      end
      env.wait_cycles(kz_pkg::KzDefaultCfg.LinkHoldCycles + kz_pkg::KzDefaultCfg.LinkSettleCycles +
                      $urandom_range(15, 0));
      break_link(index, port);
      env.wait_cycles(12);
      mend_link(index, port);
      env.wait_cycles(300);
    end
    finish_fault();
    $display("RESULT fault_flap trips %0d drains %0d drains over a return %0d", scoreboard.trips,
             scoreboard.drains, scoreboard.drains_over_return);
    if (scoreboard.drains_over_return == 0)
      kz_tb_pkg::tb_error("fault_flap: no drain lasted until its link came back");
  endtask

  // One router reset alone under traffic. In the first cycle after the reset it sees an APB
  // setup phase, an AXI4-Stream beat and a flit and a credit on a link that is down. Firmware
  // configures it again with the current epoch's tables and it rejoins.
  task reset_one();
    int index;
    int node;
    int dest;
    int stray_port = -1;
    kz_pkg::kz_apb_req_t req = '0;
    kz_pkg::kz_flit_t stray = '0;
    bit [31:0] data;
    int unsigned lost_before;
    kz_tb_packet next;
    set_link_latency();
    draw_drop_skews();
    start();
    start_traffic(plusarg("load", 300));
    env.wait_cycles(plusarg("reset_at", 1000));

    do index = $urandom_range(env.count - 1);
    while (env.topo.nodes[index] == env.root);
    node = env.topo.nodes[index];
    do dest = env.topo.nodes[$urandom_range(env.count - 1)]; while (dest == node);

    // Reset while packets cross its links in both directions, when the traffic allows it. The
    // neighbours see the drop within two cycles, so what they were sending is drained.
    for (int port = 1; port <= kz_pkg::NumNetPorts; port++)
      if (port_built(index, port)) env.net.drop_skew[peer_end(index, port)] = $urandom_range(2, 0);
    for (int waited = 0; waited < 3000 && open_around(index) < 2; waited++) env.wait_cycles(1);
    $display("reset: %0d packets in mid-transfer on the links of %03h", open_around(index), node);
    for (int port = 1; port <= kz_pkg::NumNetPorts && stray_port < 0; port++)
      if (port_built(index, port)) stray_port = port;

    // Reset with an access held in its access phase, which must not complete
    req.psel = 1'b1;
    req.penable = 1'b1;
    req.paddr = kz_pkg::RegId;
    lost_before = scoreboard.lost;
    kz_tb_pkg::node_vif[index].rst_n <= 1'b0;
    kz_tb_pkg::node_vif[index].apb_req <= req;
    env.after_pins();
    scoreboard.reset_node(node);
    env.wait_cycles(1);
    $display("reset: node %03h at cycle %0d, %0d packets lost inside it", node, env.net.cycle,
             scoreboard.lost - lost_before);
    env.wait_cycles(20);
    kz_tb_pkg::node_vif[index].apb_req <= '0;
    env.ingress[index].gap_percent = 0;
    if (env.ingress[index].queue.size() == 0) void'(env.send(index, dest, 3));
    env.wait_cycles(2);

    // First cycle after the reset, which ends between two clock edges
    @(negedge env.net.clk_i);
    req = '0;
    req.psel = 1'b1;
    req.paddr = kz_pkg::RegId;
    stray.valid = 1'b1;
    stray.head = 1'b1;
    stray.lane = kz_pkg::LaneAdaptive;
    next = env.ingress[index].current != null ? env.ingress[index].current : env.ingress[index].queue[0];
    stray.data = next.head_beat();
    kz_tb_pkg::node_vif[index].rst_n = 1'b1;
    kz_tb_pkg::node_vif[index].apb_req = req;
    begin
      kz_pkg::kz_axis_in_req_t beat = '0;
      beat.tvalid = 1'b1;
      beat.tdata = next.beat_data(0);
      beat.tlast = next.length == 1;
      beat.tuser.first = 1'b1;
      kz_tb_pkg::node_vif[index].ingress_req = beat;
    end
    env.net.stray_flit[env.link_end(index, stray_port)] = stray;
    env.net.stray_credit[env.link_end(index, stray_port)] = kz_pkg::kz_credit_t'(3'b111);
    scoreboard.release_node(node);
    @(posedge env.net.clk_i);
    if (kz_tb_pkg::node_vif[index].ingress_rsp.tready !== 1'b0)
      kz_tb_pkg::tb_error($sformatf("node %03h: TREADY %b in the first cycle after reset", node,
                                    kz_tb_pkg::node_vif[index].ingress_rsp.tready));
    @(negedge env.net.clk_i);
    env.net.stray_flit[env.link_end(index, stray_port)] = '0;
    env.net.stray_credit[env.link_end(index, stray_port)] = '0;
    req.penable = 1'b1;
    kz_tb_pkg::node_vif[index].apb_req = req;
    @(posedge env.net.clk_i);
    begin
      kz_pkg::kz_apb_rsp_t rsp = kz_tb_pkg::node_vif[index].apb_rsp;
      if (rsp.pready !== 1'b1 || rsp.pslverr !== 1'b0 || rsp.prdata !== kz_pkg::KzIdValue)
        kz_tb_pkg::tb_error($sformatf("node %03h: first access after reset gave PREADY %0b PSLVERR %0b PRDATA %08h",
                                      node, rsp.pready, rsp.pslverr, rsp.prdata));
    end
    kz_tb_pkg::node_vif[index].apb_req <= '0;
    env.wait_cycles(1);

    // Nothing is taken before firmware enables the router again
    fork
      begin
        fork
          watch_disabled(index);
        join_none
        rejoin(index);
        disable fork;
      end
    join
    env.firmware.enable(node, env.apb[index]);
    env.firmware.arm_commit(node, env.apb[index], 0, env.epoch, env.tables.in_region(node));
    env.ingress[index].gap_percent = 10;
    env.wait_links();
    env.apb[index].read_checked(kz_pkg::RegCntLinkErr, data);
    if (data != 0)
      kz_tb_pkg::tb_error($sformatf("node %03h: %0d link errors from the flit shown while its links were down",
                                    node, data));
    env.wait_cycles(plusarg("after", 1500));
    finish_fault();
    $display("RESULT reset_one node %03h lost inside %0d truncated %0d drained %0d", node,
             scoreboard.reset_losses, scoreboard.truncations, scoreboard.drains);
  endtask

  // Packets cut by a reset of this router: its own whose head has reached a neighbour, and the
  // neighbours' whose head has left for it
  function int open_around(int index);
    int count = 0;
    for (int port = 1; port <= kz_pkg::NumNetPorts; port++) begin
      if (!port_built(index, port)) continue;
      for (int lane = 0; lane < kz_pkg::NumLanes; lane++) begin
        if (scoreboard.recv_id[env.link_end(index, port)][lane] != 0) count++;
        if (scoreboard.open_id[peer_end(index, port)][lane] != 0) count++;
      end
    end
    return count;
  endfunction

  task watch_disabled(int index);
    forever begin
      @(posedge env.net.clk_i);
      if (kz_tb_pkg::node_vif[index].ingress_rsp.tready !== 1'b0 ||
          kz_tb_pkg::node_vif[index].egress_req.tvalid !== 1'b0)
        kz_tb_pkg::tb_error($sformatf("node %03h: TREADY %b TVALID %b before it was enabled again",
                                      env.topo.nodes[index],
                                      kz_tb_pkg::node_vif[index].ingress_rsp.tready,
                                      kz_tb_pkg::node_vif[index].egress_req.tvalid));
    end
  endtask

  // Whole table, bitmap and registers of the current epoch before the enable. The bank is armed
  // and committed after it, because both are refused while the router is disabled.
  task rejoin(int index);
    int node = env.topo.nodes[index];
    env.firmware.apb_errors = 0;
    env.firmware.configure(node, env.apb[index], env.threshold, env.hop_budget);
    env.firmware.load_bank(node, env.apb[index], env.tables, 0, 1'b1);
    env.firmware.write_bitmap(node, env.apb[index]);
    if (env.firmware.apb_errors != 0)
      kz_tb_pkg::tb_error($sformatf("firmware: %0d register errors configuring %03h again",
                                    env.firmware.apb_errors, node));
  endtask

  // Accepted throughput with one link failing at run time and the tables switched around it
  task fault_throughput();
    int warmup = plusarg("warmup", 1000);
    int window = plusarg("window", 2000);
    int ports[$];
    int index, port;
    real offered, accepted, mean_latency;
    env.fault_distance = 1;
    start();
    env.set_gaps(0);
    env.set_ready(100);
    env.load_milli = plusarg("load", 500);
    env.generating = 1;
    env.wait_cycles(warmup);
    built_ports(ports);
    pick_end(ports, index, port);
    break_link(index, port);
    env.topo.fail_link(env.topo.nodes[index], port);
    $display("fault: link from %03h port %0d failed at cycle %0d", env.topo.nodes[index], port,
             env.net.cycle);
    switch_epoch();
    scoreboard.window_flits = 0;
    scoreboard.window_packets = 0;
    scoreboard.window_latency_sum = 0;
    scoreboard.window_latency_max = 0;
    scoreboard.measuring = 1;
    env.wait_cycles(window);
    scoreboard.measuring = 0;
    offered = env.load_milli / 1000.0;
    accepted = real'(scoreboard.window_flits) / (env.count * window);
    mean_latency = scoreboard.window_packets == 0 ? 0.0 :
        real'(scoreboard.window_latency_sum) / scoreboard.window_packets;
    $display("RESULT fault_throughput offered %0.3f accepted %0.3f target 0.400 mean_latency %0.1f max_latency %0d",
             offered, accepted, mean_latency, scoreboard.window_latency_max);
    if (accepted < 0.4)
      kz_tb_pkg::tb_error($sformatf("fault_throughput: accepted %0.3f flits/node/cycle, below 0.4",
                                    accepted));
    finish_fault(40000);
  endtask

  // A head whose only candidate dies while a second minimal port is live leaves by that port.
  // S holds the head for D, which has minimal ports X+ and Y+. Y+ is down when the head is
  // routed, so its route is X+ alone, and X+ has no credit because D's X neighbour holds its
  // egress. Y+ then comes back, and X+ drops.
  //
  // The bound comes from the port stopping in the cycle after link_up falls, the head being
  // handed back in that cycle and routed again as if it had just arrived, and the 4 cycles of a
  // hop outside a fault region. Two more cycles are allowed for the handback register.
  task reroute_waiting_head();
    int source = address(1, 1);
    int blocker = address(2, 1);
    int dest = address(2, 2);
    int source_index = env.index(source);
    int bound = plusarg("bound", 1 + 1 + 4 + 2);
    int direct_end = env.link_end(source_index, kz_pkg::PortXPlus);
    int other_end = env.link_end(source_index, kz_pkg::PortYPlus);
    int unsigned fall_cycle, leave_cycle, waited;
    kz_tb_packet blockers[$];
    kz_tb_packet head;

    env.threshold = plusarg("threshold", 1000);
    set_link_latency();
    start();
    env.set_gaps(0);
    env.set_ready(100);

    // Y+ of S down, then the X+ adaptive lane toward the blocker filled
    break_link(source_index, kz_pkg::PortYPlus);
    env.wait_cycles(20);
    env.egress[env.index(blocker)].hold_off = 1;
    repeat (4) blockers.push_back(env.send(source_index, blocker, 8));
    env.wait_cycles(300);
    foreach (blockers[k])
      if (blockers[k].at_node != blocker)
        kz_tb_pkg::tb_error($sformatf("reroute_waiting_head: %s has not left %03h",
                                      blockers[k].describe(), source));
    if (link_credits(source, kz_pkg::PortXPlus, int'(kz_pkg::LaneAdaptive)) != 0)
      kz_tb_pkg::tb_error($sformatf("reroute_waiting_head: X+ of %03h still holds %0d adaptive credits",
                                    source, link_credits(source, kz_pkg::PortXPlus,
                                                         int'(kz_pkg::LaneAdaptive))));

    // The head is routed with X+ alone, then Y+ comes back with every credit
    head = env.send(source_index, dest, 4);
    env.wait_cycles(30);
    mend_link(source_index, kz_pkg::PortYPlus);
    waited = 0;
    while (env.net.credits[other_end][int'(kz_pkg::LaneAdaptive)] != kz_pkg::KzDefaultCfg.AdaptiveDepth &&
           waited < 400) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(4);
    if (head.path.size() != 1 || head.state != PacketInFlight)
      kz_tb_pkg::tb_error($sformatf("reroute_waiting_head: %s left before its port died, path%s",
                                    head.describe(), path_text(head.path)));

    // X+ drops at S first
    env.net.drop_skew[direct_end] = 0;
    fall_cycle = env.net.cycle;
    break_link(source_index, kz_pkg::PortXPlus);
    waited = 0;
    while (head.path.size() < 2 && waited < env.threshold + 400) begin
      env.wait_cycles(1);
      waited++;
    end
    if (head.path.size() < 2) begin
      kz_tb_pkg::tb_error($sformatf("reroute_waiting_head: %s never left %03h", head.describe(), source));
      leave_cycle = env.net.cycle;
    end else begin
      leave_cycle = head.arrive_cycle - env.net.latency[other_end];
    end
    $display("RESULT reroute_waiting_head wait %0d bound %0d threshold %0d port %0s lane %0d",
             leave_cycle - fall_cycle, bound, env.threshold,
             head.path.size() > 1 && head.path[1] == env.topo.neighbour(source, kz_pkg::PortYPlus) ?
             "Y+" : "other", head.lanes.size() > 0 ? head.lanes[0] : -1);
    if (head.path.size() > 1 && (head.path[1] != env.topo.neighbour(source, kz_pkg::PortYPlus) ||
                                 head.lanes[0] != int'(kz_pkg::LaneAdaptive)))
      kz_tb_pkg::tb_error($sformatf("reroute_waiting_head: %s left %03h toward %03h on lane %0d, expected Y+ on the adaptive lane",
                                    head.describe(), source, head.path[1], head.lanes[0]));
    if (leave_cycle - fall_cycle > bound)
      kz_tb_pkg::tb_error($sformatf("reroute_waiting_head: the head left %0d cycles after X+ dropped, bound %0d",
                                    leave_cycle - fall_cycle, bound));

    mend_link(source_index, kz_pkg::PortXPlus);
    env.egress[env.index(blocker)].hold_off = 0;
    env.wait_links();
    finish_fault();
  endtask

  // A head inside a fault region whose detour set loses its last live port
  // leaves by that port once it comes back, with recovery off. This is the
  // worked example at fault distance 1, where node 5 detours toward node 4
  // through 1 (Y-) or 9 (Y+). Y- of node 5 is held down, so the head can only
  // use Y+, and Y+ has no credit because node 9 holds its egress. Y+ then drops:
  // the head is handed back and parked with the whole detour set, and Y+ comes
  // back with every credit.
  //
  // The bound is the restart of the link: hold and settle, the far end's first
  // credit one cycle after it starts sending and a link latency later, then
  // three cycles from the counted credit to the output pins. Two more cycles
  // are allowed, as in reroute_waiting_head.
  task region_head_link_back();
    int source = example(5);
    int blocker = example(9);
    int dest = example(4);
    int source_index = env.index(source);
    int back_end = env.link_end(source_index, kz_pkg::PortYPlus);
    int far_end = peer_end(source_index, kz_pkg::PortYPlus);
    bit [5:0] both = 6'(1 << (kz_pkg::PortYPlus - 1)) | 6'(1 << (kz_pkg::PortYMinus - 1));
    int bound;
    int unsigned rise_cycle, leave_cycle, waited;
    kz_tb_packet blockers[$];
    kz_tb_packet head;

    env.fault_distance = 1;
    env.root = example(0);
    env.threshold = 0;
    env.topo.fail_link(example(4), kz_pkg::PortXPlus);
    set_link_latency();
    start();
    env.set_gaps(0);
    env.set_ready(100);
    bound = kz_pkg::KzDefaultCfg.LinkHoldCycles + kz_pkg::KzDefaultCfg.LinkSettleCycles + 2 +
        int'(env.net.latency[far_end]) + 3 + 2;
    if (!env.tables.in_region(source) || env.tables.detour_mask(source, dest) != both)
      kz_tb_pkg::tb_error($sformatf("region_head_link_back: detour set %06b at %03h toward %03h, expected Y+ and Y-",
                                    env.tables.detour_mask(source, dest), source, dest));

    // Y- of node 5 down, then its Y+ adaptive lane filled toward node 9
    break_link(source_index, kz_pkg::PortYMinus);
    env.wait_cycles(20);
    env.egress[env.index(blocker)].hold_off = 1;
    repeat (4) blockers.push_back(env.send(source_index, blocker, 8));
    env.wait_cycles(300);
    foreach (blockers[k])
      if (blockers[k].at_node != blocker)
        kz_tb_pkg::tb_error($sformatf("region_head_link_back: %s has not reached %03h",
                                      blockers[k].describe(), blocker));
    if (link_credits(source, kz_pkg::PortYPlus, int'(kz_pkg::LaneAdaptive)) != 0)
      kz_tb_pkg::tb_error($sformatf("region_head_link_back: Y+ of %03h still holds %0d adaptive credits",
                                    source, link_credits(source, kz_pkg::PortYPlus,
                                                         int'(kz_pkg::LaneAdaptive))));

    // The head waits on Y+, which then drops; it must stay parked while Y+ is down
    head = env.send(source_index, dest, 4);
    env.wait_cycles(30);
    env.net.drop_skew[back_end] = 0;
    break_link(source_index, kz_pkg::PortYPlus);
    env.wait_cycles(20);
    env.egress[env.index(blocker)].hold_off = 0;
    env.wait_cycles(200);
    if (head.path.size() != 1 || head.state != PacketInFlight)
      kz_tb_pkg::tb_error($sformatf("region_head_link_back: %s left while its detour ports were down, path%s",
                                    head.describe(), path_text(head.path)));

    // Y+ comes back
    rise_cycle = env.net.cycle;
    mend_link(source_index, kz_pkg::PortYPlus);
    waited = 0;
    while (head.path.size() < 2 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (head.path.size() < 2) begin
      kz_tb_pkg::tb_error($sformatf("region_head_link_back: %s never left %03h", head.describe(), source));
      leave_cycle = env.net.cycle;
    end else begin
      leave_cycle = head.arrive_cycle - env.net.latency[back_end];
    end
    $display("RESULT region_head_link_back wait %0d bound %0d threshold %0d port %0s lane %0d",
             leave_cycle - rise_cycle, bound, env.threshold,
             head.path.size() > 1 && head.path[1] == blocker ? "Y+" : "other",
             head.lanes.size() > 0 ? head.lanes[0] : -1);
    if (head.path.size() > 1 && (head.path[1] != blocker ||
                                 head.lanes[0] != int'(kz_pkg::LaneAdaptive)))
      kz_tb_pkg::tb_error($sformatf("region_head_link_back: %s left %03h toward %03h on lane %0d, expected Y+ on the adaptive lane",
                                    head.describe(), source, head.path[1], head.lanes[0]));
    if (leave_cycle - rise_cycle > bound)
      kz_tb_pkg::tb_error($sformatf("region_head_link_back: the head left %0d cycles after Y+ came back, bound %0d",
                                    leave_cycle - rise_cycle, bound));

    mend_link(source_index, kz_pkg::PortYMinus);
    env.wait_links();
    finish_fault();
  endtask

  // Port 0 stops while a packet is split between the egress buffer and an input lane. The user
  // holds TREADY low, so the packets ahead of it and its first flits fill the 16 adaptive slots
  // of the egress buffer, and the rest of it waits at the input of port X-. After the enable
  // the packets ahead are delivered, the cut packet is not, and each later packet arrives alone
  // and whole, one of them 9 flits long. A later packet that does not arrive within the
  // watchdog limit fails the test.
  task egress_cut(int ahead[$], int later[$]);
    int dest = address(1, 1);
    int dest_index = env.index(dest);
    int west = env.topo.neighbour(dest, kz_pkg::PortXMinus);
    int north = env.topo.neighbour(dest, kz_pkg::PortYPlus);
    int watchdog = plusarg("watchdog", 500);
    int buffered = 0;
    int rest;
    kz_tb_packet waiting[$];
    kz_tb_packet sent[$];
    kz_tb_packet cut;

    start();
    env.set_gaps(0);
    env.set_ready(100);

    // Egress buffer filled up to the first flits of the cut packet
    env.egress[dest_index].hold_off = 1;
    foreach (ahead[k]) begin
      waiting.push_back(env.send(env.index(west), dest, ahead[k]));
      buffered += ahead[k];
    end
    cut = env.send(env.index(west), dest, kz_pkg::MaxPacketFlits);
    rest = kz_pkg::MaxPacketFlits - (int'(kz_pkg::KzDefaultCfg.EgressAdaptiveDepth) - buffered);
    env.wait_cycles(300);
    foreach (waiting[k])
      if (waiting[k].state != PacketInFlight || waiting[k].at_node != dest)
        kz_tb_pkg::tb_error($sformatf("egress_disable: %s is not waiting at %03h",
                                      waiting[k].describe(), dest));
    if (cut.state != PacketInFlight || cut.at_node != dest || cut.path.size() != 2)
      kz_tb_pkg::tb_error($sformatf("egress_disable: %s did not come from %03h to %03h",
                                    cut.describe(), west, dest));
    $display("egress_disable: %0d flits ahead, %0d of packet %0d in the egress buffer, %0d at X-",
             buffered, kz_pkg::MaxPacketFlits - rest, cut.id, rest);

    // Disable with TREADY low, enable with TREADY high
    env.apb[dest_index].write_checked(kz_pkg::RegCtrl, 32'h0);
    scoreboard.cut_at_egress(cut.id, rest);
    env.wait_cycles(30);
    env.egress[dest_index].hold_off = 0;
    env.apb[dest_index].write_checked(kz_pkg::RegCtrl, 32'h1);
    env.wait_links();

    // Later packets from Y+, one at a time
    foreach (later[k]) begin
      sent.push_back(env.send(env.index(north), dest, later[k]));
      wait_finished(sent[k], watchdog);
    end
    foreach (waiting[k])
      if (waiting[k].state != PacketDelivered)
        kz_tb_pkg::tb_error($sformatf("egress_disable: %s, whole in the egress buffer, is %s",
                                      waiting[k].describe(), waiting[k].state.name()));
    if (cut.state == PacketDelivered)
      kz_tb_pkg::tb_error($sformatf("egress_disable: %s was delivered after port 0 cut it",
                                    cut.describe()));
    foreach (sent[k])
      if (sent[k].state != PacketDelivered)
        kz_tb_pkg::tb_error($sformatf("egress_disable: %s sent after the enable is %s",
                                      sent[k].describe(), sent[k].state.name()));
    finish_fault(plusarg("drain_limit", 4000));
  endtask
endclass
