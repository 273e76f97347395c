// Network tests, selected by +test=NAME

class kz_tb_tests;
  // Network quiet for this long after the last flit: whatever a fault left behind is settled
  localparam int unsigned QuietCycles = 1000;

  kz_tb_env env;
  kz_tb_scoreboard scoreboard;

  function new(kz_tb_env env);
    this.env = env;
    scoreboard = env.scoreboard;
  endfunction

  function int plusarg(string name, int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  task run(string name);
    case (name)
      "smoke": smoke();
      "uniform": uniform();
      "latency": latency();
      "back_to_back": back_to_back();
      "lane_rate": lane_rate();
      "adaptive_under_escape": adaptive_under_escape();
      "recovery": recovery();
      "egress_backpressure": egress_backpressure();
      "reset_traffic": reset_traffic();
      "worked_example": worked_example();
      "link_skew": link_skew();
      "throughput": throughput();
      "speed": speed();
      "cover_bank_commands", "cover_mailbox_events": begin kz_tb_tests_cover cover_tests = new(env); cover_tests.run_cover(name); end
      default: begin
        kz_tb_tests_epoch epoch_tests = new(env);
        bit found;
        epoch_tests.run_epoch(name, found);
        if (!found) begin
          kz_tb_tests_long long_tests = new(env);
          long_tests.run_long(name, found);
        end
        if (!found) kz_tb_pkg::tb_error($sformatf("no test named '%s'", name));
      end
    endcase
  endtask

  // Helpers
  function int address(int x, int y, int z = 0);
    return env.topo.node_id(x, y, z);
  endfunction

  // Worked example numbering on the 4-ary 2-cube: y * 4 + x
  function int example(int number);
    return address(number % 4, number / 4);
  endfunction

  function void fail_random_links(int links);
    for (int k = 0; k < links; k++) begin
      int node, port;
      do begin
        node = env.topo.nodes[$urandom_range(env.count - 1)];
        port = $urandom_range(kz_pkg::NumNetPorts, 1);
      end while (!env.topo.link_ok(node, port));
      env.topo.fail_link(node, port);
      $display("fault: link from %03h on port %0d failed", node, port);
    end
  endfunction

  // Never the root, so that the tree keeps its root
  function void fail_random_nodes(int count);
    for (int k = 0; k < count; k++) begin
      int node;
      do node = env.topo.nodes[$urandom_range(env.count - 1)];
      while (node == env.root || !env.topo.alive(node));
      env.topo.fail_node(node);
      $display("fault: node %03h dead", node);
    end
  endfunction

  task start();
    env.reset_all(10);
    env.bring_up();
  endtask

  task wait_finished(kz_tb_packet packet, int unsigned limit);
    int unsigned waited = 0;
    while (packet.state == PacketQueued || packet.state == PacketInFlight) begin
      env.wait_cycles(1);
      waited++;
      if (waited == limit) begin
        kz_tb_pkg::tb_error($sformatf("%s: not delivered within %0d cycles", packet.describe(),
                                      limit));
        return;
      end
    end
  endtask

  task read_reg(int node, bit [11:0] addr, output bit [31:0] data);
    env.apb[env.index(node)].read_checked(addr, data);
  endtask

  function int link_credits(int node, int port, int lane);
    return env.net.credits[env.link_end(env.index(node), port)][lane];
  endfunction

  function string cycles_text(int unsigned cycles[$]);
    string text = "";
    foreach (cycles[i]) text = {text, $sformatf(" %0d", cycles[i])};
    return text;
  endfunction

  function string path_text(int path[$]);
    string text = "";
    foreach (path[i]) text = {text, $sformatf(" %03h", path[i])};
    return text;
  endfunction

  // End of a fault test: drain, settle, explain every loss and compare the counters
  task drain_quiet(int unsigned limit);
    int unsigned waited = 0;
    env.generating = 0;
    while (waited < limit) begin
      env.wait_cycles(32);
      waited += 32;
      if (env.sources_idle() && scoreboard.in_flight() == 0) break;
    end
    if (waited >= limit) begin
      kz_tb_pkg::tb_error($sformatf("drain: packets left after %0d cycles", limit));
      foreach (env.ingress[i])
        if (!env.ingress[i].idle() && env.topo.alive(env.topo.nodes[i]))
          kz_tb_pkg::tb_error($sformatf("drain: node %03h still holds %0d packets to inject",
                                        env.topo.nodes[i], env.ingress[i].queue.size()));
      scoreboard.report_stuck(20);
      return;
    end
    while (env.net.cycle - scoreboard.last_activity < QuietCycles && waited < limit) begin
      env.wait_cycles(32);
      waited += 32;
    end
    if (waited >= limit)
      kz_tb_pkg::tb_error($sformatf("drain: flits still moving %0d cycles after injection stopped",
                                    limit));
    else $display("drain: done in %0d cycles", waited);
  endtask

  task finish_fault(int unsigned limit = 20000);
    drain_quiet(limit);
    env.check_credits();
    scoreboard.resolve_losses();
    check_fault_counters();
  endtask

  // Counters of every live router against the fault model: exact where it knows the count,
  // within its range where a head inside a router may have been drained or rerouted
  task check_fault_counters();
    bit [11:0] addr[NumExpect] = '{
      kz_pkg::RegCntTruncate,
      kz_pkg::RegCntDrain,
      kz_pkg::RegCntDrainFlit,
      kz_pkg::RegCntPoison,
      kz_pkg::RegCntDeadDest,
      kz_pkg::RegCntEject,
      kz_pkg::RegCntTimeout
    };
    string name[NumExpect] = '{"TRUNCATE", "DRAIN", "DRAIN_FLIT", "POISON", "DEAD_DEST", "EJECT",
                               "TIMEOUT"};
    int unsigned total[NumExpect] = '{0, 0, 0, 0, 0, 0, 0};
    foreach (env.apb[i]) begin
      int node = env.topo.nodes[i];
      int unsigned bad, link_error;
      if (!env.topo.alive(node) || scoreboard.in_reset.exists(node)) continue;
      for (int what = 0; what < NumExpect; what++) begin
        int unsigned value, low, high;
        env.read_counter(i, addr[what], value);
        scoreboard.expected_range(node, kz_tb_expect_e'(what), low, high);
        total[what] += value;
        if (value < low || value > high)
          kz_tb_pkg::tb_error($sformatf("node %03h: CNT_%s %0d, expected %0s", node, name[what],
                                        value, low == high ? $sformatf("%0d", low) :
                                        $sformatf("%0d to %0d", low, high)));
      end
      env.read_counter(i, kz_pkg::RegCntBadInj, bad);
      env.read_counter(i, kz_pkg::RegCntLinkErr, link_error);
      if (bad != 0 || link_error != 0)
        kz_tb_pkg::tb_error($sformatf("node %03h: counters bad injection %0d link error %0d, expected none",
                                      node, bad, link_error));
    end
    $display("counters: truncate %0d drain %0d drain flits %0d poison %0d dead %0d eject %0d timeout %0d",
             total[0], total[1], total[2], total[3], total[4], total[5], total[6]);
  endtask

  // A few packets between random nodes
  task smoke();
    start();
    env.set_gaps(20);
    env.set_ready(80);
    repeat (24) begin
      int src = $urandom_range(env.count - 1);
      void'(env.send(src, env.pick_dest(src), $urandom_range(9, 1)));
    end
    env.finish_traffic(5000);
  endtask

  // Uniform random traffic, lengths 1 to 9, TVALID gaps and TREADY backpressure
  task uniform();
    int cycles = plusarg("cycles", 3000);
    env.load_milli = plusarg("load", 300);
    env.threshold = plusarg("threshold", 128);
    fail_random_links(plusarg("fail_links", 0));
    fail_random_nodes(plusarg("dead_nodes", 0));
    start();
    env.set_gaps(10);
    env.set_ready(90);
    env.generating = 1;
    env.wait_cycles(cycles);
    env.finish_traffic(20000);
    if (scoreboard.delivered == 0) kz_tb_pkg::tb_error("uniform: nothing delivered");
    if (plusarg("dead_nodes", 0) > 0 && scoreboard.dead_drops == 0)
      kz_tb_pkg::tb_error("uniform: no packet was sent to a dead node");
  endtask

  // One packet at a time: 4 cycles per hop on a minimal route, 5 on a table route
  task latency();
    bit region = plusarg("region", 0) != 0;
    int pairs[$];
    int unsigned plain = 0, by_table = 0;
    if (region) env.topo.fail_link(address(1, 1), kz_pkg::PortXPlus);
    start();
    env.set_gaps(0);
    env.set_ready(100);
    scoreboard.check_hop_latency = 1;

    // Pairs that cross the region routers, then random pairs two or more hops apart
    if (region) begin
      pairs = '{address(1, 0), address(1, 2), address(1, 2), address(1, 0), address(2, 0),
                address(2, 2), address(2, 2), address(2, 0), address(0, 1), address(2, 1),
                address(3, 1), address(1, 1), address(0, 0), address(2, 1), address(3, 2),
                address(1, 1)};
    end
    repeat (40) begin
      int src, dest;
      do begin
        src = env.topo.nodes[$urandom_range(env.count - 1)];
        dest = env.topo.nodes[$urandom_range(env.count - 1)];
      end while (env.topo.torus_distance(src, dest) < 2);
      pairs.push_back(src);
      pairs.push_back(dest);
    end
    for (int i = 0; i + 1 < pairs.size(); i += 2) begin
      kz_tb_packet packet = env.send(env.index(pairs[i]), pairs[i+1], $urandom_range(9, 1));
      wait_finished(packet, 2000);
      env.wait_cycles(8);
    end

    foreach (scoreboard.hop_latency_plain[l]) plain += scoreboard.hop_latency_plain[l];
    foreach (scoreboard.hop_latency_table[l]) by_table += scoreboard.hop_latency_table[l];
    $display("RESULT latency_minimal_hops %0d latency_table_hops %0d", plain, by_table);
    $display("RESULT zero_load_head_latency minimal:%s table:%s",
             scoreboard.latency_text(scoreboard.hop_latency_plain),
             scoreboard.latency_text(scoreboard.hop_latency_table));
    if (plain < 10) kz_tb_pkg::tb_error($sformatf("latency: only %0d minimal hops measured", plain));
    if (region && by_table < 4)
      kz_tb_pkg::tb_error($sformatf("latency: only %0d region hops measured", by_table));
    env.finish_traffic(2000);
  endtask

  // One-flit packets back to back on one VC at one flit per cycle. The measured link runs at
  // 4 cycles each way, because 16 adaptive credits cover the credit loop only up to that latency.
  task back_to_back();
    int packets = 64;
    int first = 8;
    int dest = env.topo.neighbour(env.topo.nodes[0], kz_pkg::PortXPlus);
    int link_end = env.link_end(0, kz_pkg::PortXPlus);
    int back_end = env.link_end(env.index(dest), kz_pkg::PortXMinus);
    int dest_index = env.index(dest);
    int link_span, egress_span;

    env.net.latency[link_end] = 4;
    env.net.latency[back_end] = 4;
    start();
    env.set_gaps(0);
    env.set_ready(100);
    scoreboard.trace = 1;
    burst(0, dest, packets, link_end, dest_index, first, link_span, egress_span);
    $display("RESULT back_to_back latency 4: %0d packets in %0d cycles on the link, %0d on egress",
             packets - 1 - first, link_span, egress_span);
    if (link_span != packets - 1 - first)
      kz_tb_pkg::tb_error($sformatf("back_to_back: %0d one-flit heads took %0d cycles on the link out of %03h",
                                    packets - 1 - first, link_span, env.topo.nodes[0]));
    if (egress_span != packets - 1 - first)
      kz_tb_pkg::tb_error($sformatf("back_to_back: %0d one-flit packets took %0d cycles on egress at %03h",
                                    packets - 1 - first, egress_span, dest));

    // The same burst over a 6-cycle link measures the credit loop of the adaptive lane
    env.net.latency[link_end] = 6;
    env.net.latency[back_end] = 6;
    burst(0, dest, packets, link_end, dest_index, first, link_span, egress_span);
    $display("RESULT back_to_back latency 6: %0d packets in %0d cycles on the link (%0.2f flits per cycle)",
             packets - 1 - first, link_span, real'(packets - 1 - first) / link_span);
    env.finish_traffic(1000);
  endtask

  // One lane streaming over one hop on links of one latency, in flits per cycle on the link,
  // against the lane depth over the credit loop of 2L + 6 cycles. The adaptive run sends from S
  // to its X+ neighbour N. The escape run sends from S's Y- neighbour P to N with a hop budget of
  // 1 and P's X+ link down, so every packet comes to S on the adaptive lane, is recovered there
  // and crosses S to N on the escape lane. Five-flit packets keep N's escape egress buffer from
  // setting the pace. With +check=0 the run only measures, for make perf, and the comparison is
  // left to the make test-net entries.
  task lane_rate();
    bit checked = plusarg("check", 1) != 0;
    int lane = plusarg("lane", 0);
    int latency = plusarg("link_latency", 6);
    int length = plusarg("length", lane == int'(kz_pkg::LaneEscape) ? 5 : 9);
    int warmup = plusarg("warmup", 300);
    int window = plusarg("window", 2000);
    int source = address(1, 1);
    int receiver = address(2, 1);
    int sender = lane == int'(kz_pkg::LaneEscape) ? address(1, 0) : source;
    int depth = lane == int'(kz_pkg::LaneEscape) ? kz_pkg::KzDefaultCfg.EscapeDepth :
        kz_pkg::KzDefaultCfg.AdaptiveDepth;
    int loop = 2 * latency + 6;
    int link_end = env.link_end(env.index(source), kz_pkg::PortXPlus);
    int count = (warmup + window + 200) / length + 20;
    int unsigned first_flits, last_flits, off_lane = 0;
    real rate, expected;
    kz_tb_packet sent[$];

    for (int e = 0; e < kz_tb_pkg::MaxEnds; e++) env.net.latency[e] = latency;
    if (lane == int'(kz_pkg::LaneEscape)) env.hop_budget = 1;
    start();
    env.set_gaps(0);
    env.set_ready(100);
    if (lane == int'(kz_pkg::LaneEscape)) begin
      env.net.fail[env.link_end(env.index(sender), kz_pkg::PortXPlus)] = 1'b1;
      env.wait_cycles(20);
    end

    repeat (count) sent.push_back(env.send(env.index(sender), receiver, length));
    env.wait_cycles(warmup);
    first_flits = env.net.flits[link_end];
    env.wait_cycles(window);
    last_flits = env.net.flits[link_end];
    if (env.ingress[env.index(sender)].queue.size() == 0)
      kz_tb_pkg::tb_error("lane_rate: the source ran dry inside the window");

    rate = real'(last_flits - first_flits) / window;
    expected = depth >= loop ? 1.0 : real'(depth) / loop;
    $display("RESULT lane_rate lane %0s link_latency %0d packet_flits %0d rate %0.3f depth %0d loop_2L+6 %0d expected %0.3f loop_at_this_rate %0.1f",
             lane == int'(kz_pkg::LaneEscape) ? "escape" : "adaptive", latency, length, rate, depth,
             loop, expected, rate > 0.0 ? depth / rate : 0.0);
    if (!checked)
      $display("lane_rate: measurement run, the rate is not compared with %0.3f", expected);
    else if (rate < expected - 0.01)
      kz_tb_pkg::tb_error($sformatf("lane_rate: %0.3f flits per cycle on the link, expected %0d/%0d = %0.3f",
                                    rate, depth, loop, expected));

    env.drain(20000);
    foreach (sent[k]) begin
      int hops = sent[k].lanes.size();
      if (hops != (sender == source ? 1 : 2) || sent[k].path[hops] != receiver ||
          sent[k].path[hops-1] != source || sent[k].lanes[hops-1] != lane)
        off_lane++;
    end
    if (off_lane != 0)
      kz_tb_pkg::tb_error($sformatf("lane_rate: %0d packets did not cross %03h to %03h on lane %0d",
                                    off_lane, source, receiver, lane));
    if (lane == int'(kz_pkg::LaneEscape)) env.net.fail[env.link_end(env.index(sender), kz_pkg::PortXPlus)] = 1'b0;
    env.wait_links();
    env.finish_traffic(5000);
  endtask

  task burst(int src_index, int dest, int packets, int link_end, int dest_index, int first,
             output int link_span, output int egress_span);
    scoreboard.head_cycles.delete();
    scoreboard.egress_cycles.delete();
    scoreboard.inject_cycles.delete();
    repeat (packets) void'(env.send(src_index, dest, 1));
    env.drain(5000);
    link_span = -1;
    egress_span = -1;
    if (scoreboard.head_cycles[link_end].size() != packets ||
        scoreboard.egress_cycles[dest_index].size() != packets) begin
      kz_tb_pkg::tb_error($sformatf("back_to_back: %0d heads on the link and %0d packets delivered of %0d",
                                    scoreboard.head_cycles[link_end].size(),
                                    scoreboard.egress_cycles[dest_index].size(), packets));
      return;
    end
    link_span = scoreboard.head_cycles[link_end][packets-1] - scoreboard.head_cycles[link_end][first];
    egress_span = scoreboard.egress_cycles[dest_index][packets-1] -
        scoreboard.egress_cycles[dest_index][first];
    $display("back_to_back: ingress first beats at%s", cycles_text(scoreboard.inject_cycles[src_index]));
    $display("back_to_back: heads on the link at%s", cycles_text(scoreboard.head_cycles[link_end]));
    $display("back_to_back: egress first beats at%s", cycles_text(scoreboard.egress_cycles[dest_index]));
  endtask

  // Low threshold: many recoveries, up*/down* order checked on every escape hop
  task recovery();
    int unsigned counted;
    env.threshold = plusarg("threshold", 2);
    env.hop_budget = plusarg("hop_budget", 16);
    env.load_milli = plusarg("load", 600);
    start();
    env.set_gaps(0);
    env.set_ready(60);
    env.generating = 1;
    env.wait_cycles(plusarg("cycles", 3000));
    env.drain(20000);
    env.check_credits();
    env.check_counters(counted);
    $display("RESULT recovery recoveries %0d escape_hops %0d counted %0d", scoreboard.recoveries,
             scoreboard.escape_hops, counted);
    if (scoreboard.recoveries == 0 || counted == 0)
      kz_tb_pkg::tb_error("recovery: no head was recovered");
  endtask

  // Egress held off with a low threshold: heads for the local port are never recovered or ejected
  task egress_backpressure();
    int dest = address(1, 1);
    int dest_index = env.index(dest);
    bit [31:0] blocked, hops, eject;
    env.threshold = 4;
    start();
    env.set_gaps(0);
    env.set_ready(100);
    env.egress[dest_index].hold_off = 1;
    foreach (env.topo.nodes[i])
      if (i != dest_index) repeat (4) void'(env.send(i, dest, $urandom_range(9, 1)));
    env.wait_cycles(3000);

    read_reg(dest, kz_pkg::RegCntRecBlock, blocked);
    read_reg(dest, kz_pkg::RegCntRecHops, hops);
    read_reg(dest, kz_pkg::RegCntEject, eject);
    $display("RESULT egress_backpressure upstream_recoveries %0d at_dest %0d/%0d eject %0d",
             scoreboard.recoveries, blocked, hops, eject);
    if (blocked != 0 || hops != 0 || eject != 0)
      kz_tb_pkg::tb_error($sformatf("egress_backpressure: destination %03h recovered %0d+%0d heads and ejected %0d",
                                    dest, blocked, hops, eject));
    if (scoreboard.recoveries_at.exists(dest) || scoreboard.ejected != 0)
      kz_tb_pkg::tb_error("egress_backpressure: a head left its destination router or was ejected");

    env.egress[dest_index].hold_off = 0;
    env.finish_traffic(20000);
  endtask

  // Reset of every router under traffic, an APB access in the first cycle after it, then rejoin
  task reset_traffic();
    start();
    env.load_milli = plusarg("load", 300);
    env.set_gaps(10);
    env.set_ready(90);
    env.generating = 1;
    env.wait_cycles(1500);

    // Accesses held during reset must not complete
    foreach (env.apb[i]) begin
      kz_pkg::kz_apb_req_t req = '0;
      req.psel = 1'b1;
      req.penable = 1'b1;
      req.paddr = kz_pkg::RegId;
      kz_tb_pkg::node_vif[i].rst_n <= 1'b0;
      kz_tb_pkg::node_vif[i].apb_req <= req;
    end
    env.wait_cycles(2);
    scoreboard.lose_in_flight();
    $display("reset: %0d packets lost in flight", scoreboard.lost);
    env.wait_cycles(18);
    foreach (env.apb[i]) kz_tb_pkg::node_vif[i].apb_req <= '0;
    env.wait_cycles(2);

    first_access_after_reset();
    env.bring_up();
    env.wait_cycles(1500);
    env.finish_traffic(20000);
  endtask

  // Setup phase in the first cycle out of reset: ID read at even nodes, THRESHOLD write at odd ones
  task first_access_after_reset();
    foreach (env.apb[i]) begin
      kz_pkg::kz_apb_req_t req = '0;
      req.psel = 1'b1;
      req.pwrite = (i % 2) == 1;
      req.paddr = req.pwrite ? kz_pkg::RegThreshold : kz_pkg::RegId;
      req.pwdata = 32'd77;
      req.pstrb = req.pwrite ? 4'hF : 4'h0;
      kz_tb_pkg::node_vif[i].rst_n <= 1'b1;
      kz_tb_pkg::node_vif[i].apb_req <= req;
    end
    env.wait_cycles(1);
    foreach (env.apb[i]) begin
      kz_pkg::kz_apb_req_t req = kz_tb_pkg::node_vif[i].apb_req;
      req.penable = 1'b1;
      kz_tb_pkg::node_vif[i].apb_req <= req;
    end
    env.wait_cycles(1);
    foreach (env.apb[i]) begin
      kz_pkg::kz_apb_rsp_t rsp = kz_tb_pkg::node_vif[i].apb_rsp;
      if (rsp.pready !== 1'b1 || rsp.pslverr !== 1'b0 ||
          (i % 2 == 0 && rsp.prdata !== kz_pkg::KzIdValue))
        kz_tb_pkg::tb_error($sformatf("node %03h: first access after reset gave PREADY %0b PSLVERR %0b PRDATA %08h",
                                      env.topo.nodes[i], rsp.pready, rsp.pslverr, rsp.prdata));
      kz_tb_pkg::node_vif[i].apb_req <= '0;
    end
    env.wait_cycles(1);
    foreach (env.apb[i])
      if (i % 2 == 1) begin
        bit [31:0] data;
        env.apb[i].read_checked(kz_pkg::RegThreshold, data);
        if (data[11:0] != 12'd77)
          kz_tb_pkg::tb_error($sformatf("node %03h: THRESHOLD written in the first cycle reads %0d",
                                        env.topo.nodes[i], data[11:0]));
      end
  endtask

  // The requirements' example on the 4-ary 2-cube with channel 4-5 failed, root 0
  task worked_example();
    int distance = plusarg("distance", 1);
    int second_ring[] = '{0, 1, 6, 7, 8, 9};
    bit expected[int];
    kz_tb_packet packet;
    bit [31:0] count_before, count_after;

    env.fault_distance = distance;
    env.root = example(0);
    env.threshold = 32;
    env.topo.fail_link(example(4), kz_pkg::PortXPlus);
    start();
    env.set_gaps(0);
    env.set_ready(100);

    // Fault regions, in the tables and in the routers
    foreach (env.topo.nodes[i]) expected[env.topo.nodes[i]] = 0;
    expected[example(4)] = 1;
    expected[example(5)] = 1;
    if (distance == 2) foreach (second_ring[k]) expected[example(second_ring[k])] = 1;
    foreach (env.topo.nodes[i]) begin
      int node = env.topo.nodes[i];
      bit [31:0] status;
      if (env.tables.in_region(node) != expected[node])
        kz_tb_pkg::tb_error($sformatf("worked_example: firmware puts node %03h %0s the region",
                                      node, expected[node] ? "outside" : "inside"));
      read_reg(node, kz_pkg::RegBankStatus, status);
      if (status[1:0] != kz_pkg::BankCurrent || status[7:4] != 4'(env.epoch) ||
          (env.detour_table && status[8] != expected[node]))
        kz_tb_pkg::tb_error($sformatf("worked_example: node %03h BANK_STATUS %08h", node, status));
    end

    // 5 -> 4 detours through 1 or 9
    repeat (3) begin
      packet = env.send(env.index(example(5)), example(4), 4);
      wait_finished(packet, 2000);
      if (packet.path.size() < 2 || !(packet.path[1] inside {example(1), example(9)}))
        kz_tb_pkg::tb_error($sformatf("worked_example: 5->4 took%s", path_text(packet.path)));
    end

    // 6 -> 4 detours through 2 or A once the minimal port to 7 holds no credit
    if (distance == 2 && env.detour_table) begin
      int blocker = env.index(example(7));
      env.egress[blocker].hold_off = 1;
      repeat (4) void'(env.send(env.index(example(6)), example(7), 8));
      env.wait_cycles(300);
      if (link_credits(example(6), kz_pkg::PortXPlus, int'(kz_pkg::LaneAdaptive)) != 0)
        kz_tb_pkg::tb_error($sformatf("worked_example: port X+ of node 6 still holds %0d credits",
                                      link_credits(example(6), kz_pkg::PortXPlus, int'(kz_pkg::LaneAdaptive))));
      packet = env.send(env.index(example(6)), example(4), 4);
      wait_finished(packet, 2000);
      if (packet.path.size() < 2 || !(packet.path[1] inside {example(2), example(10)}))
        kz_tb_pkg::tb_error($sformatf("worked_example: 6->4 took%s", path_text(packet.path)));
      env.egress[blocker].hold_off = 0;
      env.drain(5000);
    end

    // Forced recovery at 5: both detour ports out of credit, the head takes 5-1-0-4 on escape
    env.egress[env.index(example(1))].hold_off = 1;
    env.egress[env.index(example(9))].hold_off = 1;
    repeat (4) void'(env.send(env.index(example(5)), example(1), 8));
    repeat (4) void'(env.send(env.index(example(5)), example(9), 8));
    env.wait_cycles(300);
    if (link_credits(example(5), kz_pkg::PortYMinus, int'(kz_pkg::LaneAdaptive)) != 0 ||
        link_credits(example(5), kz_pkg::PortYPlus, int'(kz_pkg::LaneAdaptive)) != 0)
      kz_tb_pkg::tb_error("worked_example: the detour ports of node 5 still hold credits");
    read_reg(example(5), kz_pkg::RegCntRecBlock, count_before);
    packet = env.send(env.index(example(5)), example(4), 4);
    wait_finished(packet, 3000);
    read_reg(example(5), kz_pkg::RegCntRecBlock, count_after);
    $display("RESULT worked_example recovery path%s", path_text(packet.path));
    if (packet.path.size() != 4 || packet.path[1] != example(1) || packet.path[2] != example(0) ||
        packet.path[3] != example(4))
      kz_tb_pkg::tb_error($sformatf("worked_example: recovery at 5 took%s, expected 5-1-0-4",
                                    path_text(packet.path)));
    if (packet.recovered_at != example(5) || count_after - count_before != 1)
      kz_tb_pkg::tb_error($sformatf("worked_example: recovered at %03h, RECOVER_BLOCKED at 5 rose by %0d",
                                    packet.recovered_at, count_after - count_before));
    env.egress[env.index(example(1))].hold_off = 0;
    env.egress[env.index(example(9))].hold_off = 0;
    env.finish_traffic(5000);
  endtask

  function void draw_skews(bit extremes);
    int first = 1;
    foreach (env.topo.nodes[i])
      for (int port = 1; port <= kz_pkg::NumNetPorts; port++)
        env.net.skew[env.link_end(i, port)] = $urandom_range(8, 0);
    if (!extremes) return;

    // The first two links of node 0: each end in turn rises 8 cycles before the other
    for (int port = 1; port <= kz_pkg::NumNetPorts && first <= 2; port++) begin
      int peer = env.topo.neighbour(env.topo.nodes[0], port);
      if (peer < 0) continue;
      env.net.skew[env.link_end(0, port)] = first == 1 ? 0 : 8;
      env.net.skew[env.link_end(env.index(peer), kz_topology::opposite(port))] = first == 1 ? 8 : 0;
      first++;
    end
  endfunction

  task skew_traffic(int cycles);
    env.load_milli = 300;
    env.generating = 1;
    env.wait_cycles(cycles);
    env.finish_traffic(20000);
  endtask

  // link_up rising at the two ends up to 8 cycles apart loses no credit
  task link_skew();
    draw_skews(1);
    start();
    env.set_gaps(10);
    env.set_ready(90);
    skew_traffic(1000);

    // Every link down and up again, new skews
    $display("link_skew: all links down");
    draw_skews(1);
    foreach (env.topo.nodes[i])
      for (int port = 1; port <= kz_pkg::NumNetPorts; port++) env.net.fail[env.link_end(i, port)] = 1;
    env.wait_cycles(20);
    env.apply_faults();
    env.wait_links();
    skew_traffic(1000);

    // One router disabled and enabled again
    $display("link_skew: node %03h disabled", env.topo.nodes[env.count/2]);
    draw_skews(0);
    env.apb[env.count/2].write_checked(kz_pkg::RegCtrl, 32'h0);
    env.wait_cycles(20);
    env.apb[env.count/2].write_checked(kz_pkg::RegCtrl, 32'h1);
    env.wait_links();
    skew_traffic(1000);
  endtask

  // Accepted throughput against offered load, uniform random, lengths 1 to 9
  task throughput();
    int first = plusarg("load_first", 100);
    int step = plusarg("load_step", 100);
    int last = plusarg("load_last", 1000);
    int warmup = plusarg("warmup", 1000);
    int window = plusarg("window", 2000);
    int saturated = 0;
    fail_random_links(plusarg("fail_links", 0));
    start();
    env.set_gaps(0);
    env.set_ready(100);
    for (int load = first; load <= last && saturated < 2; load += step) begin
      real offered, accepted, mean_latency;
      scoreboard.window_flits = 0;
      scoreboard.window_packets = 0;
      scoreboard.window_latency_sum = 0;
      scoreboard.window_latency_max = 0;
      env.load_milli = load;
      env.generating = 1;
      env.wait_cycles(warmup);
      scoreboard.measuring = 1;
      env.wait_cycles(window);
      scoreboard.measuring = 0;
      env.drain(40000);
      offered = load / 1000.0;
      accepted = real'(scoreboard.window_flits) / (env.count * window);
      mean_latency = scoreboard.window_packets == 0 ? 0.0 :
          real'(scoreboard.window_latency_sum) / scoreboard.window_packets;
      $display("RESULT throughput offered %0.3f accepted %0.3f mean_latency %0.1f max_latency %0d",
               offered, accepted, mean_latency, scoreboard.window_latency_max);
      // Two points in a row well below the offered load end the sweep
      if (accepted < 0.9 * offered) saturated++;
      else saturated = 0;
    end
    env.finish_traffic(20000);
  endtask

  // Wall-clock speed of the simulation under traffic
  function real wall_seconds();
    int file;
    real seconds = 0;
    void'($system("date +%s.%N > wallclock.txt"));
    file = $fopen("wallclock.txt", "r");
    if (file != 0) begin
      void'($fscanf(file, "%f", seconds));
      $fclose(file);
    end
    return seconds;
  endfunction

  task speed();
    int cycles = plusarg("cycles", 20000);
    real begin_time, end_time;
    start();
    env.load_milli = plusarg("load", 400);
    env.set_gaps(0);
    env.set_ready(100);
    env.generating = 1;
    env.wait_cycles(500);
    begin_time = wall_seconds();
    env.wait_cycles(cycles);
    end_time = wall_seconds();
    $display("RESULT speed routers %0d cycles %0d seconds %0.2f cycles_per_second %0.0f router_cycles_per_second %0.0f",
             env.count, cycles, end_time - begin_time, cycles / (end_time - begin_time),
             env.count * cycles / (end_time - begin_time));
    env.finish_traffic(20000);
  endtask

  // An adaptive packet crosses S on the same input port as a saturating escape
  // stream. Packets from A to S go X+ to B, Y+ to C, and are recovered at C by a
  // hop budget of 2, so they reach S on the escape lane of its Y- port at the
  // rate the escape credits allow and leave on its local port. The adaptive
  // packet goes from C through S to T on its adaptive lane. Links are held down
  // so that every route has one live port: A keeps only X+, B only X+ and Y+,
  // C only X- and Y+. The longest gap between the adaptive packet's flits on
  // S's X+ link is its longest wait at S, and the bound is the allocator's: 15
  // cycles passed over, then a turn behind each of the two other inputs that
  // can hold a lane of the same output.
  task adaptive_under_escape();
    int source = address(1, 0);
    int turn = address(2, 0);
    int sender = address(2, 1);
    int hub = address(2, 2);
    int target = address(3, 2);
    int bound = plusarg("bound", 15 + 2 + 1);
    int out_end;
    int stream = plusarg("packets", 120);
    int unsigned longest = 0, escape_flits, first_flits;
    bit [5:0] live_sender;
    kz_tb_packet escapes[$];
    kz_tb_packet packet;

    env.threshold = 0;
    env.hop_budget = 2;
    start();
    env.set_gaps(0);
    env.set_ready(100);
    env.net.fail[env.link_end(env.index(source), kz_pkg::PortYPlus)] = 1'b1;
    env.net.fail[env.link_end(env.index(source), kz_pkg::PortYMinus)] = 1'b1;
    env.net.fail[env.link_end(env.index(turn), kz_pkg::PortYMinus)] = 1'b1;
    env.net.fail[env.link_end(env.index(sender), kz_pkg::PortXPlus)] = 1'b1;
    env.net.fail[env.link_end(env.index(sender), kz_pkg::PortXMinus)] = 1'b1;
    env.wait_cycles(20);
    live_sender = 6'(1 << (kz_pkg::PortYPlus - 1)) | 6'(1 << (kz_pkg::PortYMinus - 1));
    if (env.model.escape_ports(sender, hub, 1'b0, live_sender) != 6'(1 << (kz_pkg::PortYPlus - 1)))
      kz_tb_pkg::tb_error($sformatf("adaptive_under_escape: escape ports %06b at %03h toward %03h, expected Y+ alone",
                                    env.model.escape_ports(sender, hub, 1'b0, live_sender), sender, hub));

    // The escape stream, then the adaptive packet once it runs
    repeat (stream) escapes.push_back(env.send(env.index(source), hub, 5));
    env.wait_cycles(200);
    out_end = env.link_end(env.index(hub), kz_pkg::PortXPlus);
    first_flits = env.net.flits[env.link_end(env.index(sender), kz_pkg::PortYPlus)];
    packet = env.send(env.index(sender), target, 9);
    scoreboard.flit_watch_id = packet.id;
    scoreboard.flit_watch_end = out_end;
    scoreboard.flit_watch_cycles.delete();
    wait_finished(packet, 2000);
    escape_flits = env.net.flits[env.link_end(env.index(sender), kz_pkg::PortYPlus)] - first_flits - 9;
    for (int k = 1; k < scoreboard.flit_watch_cycles.size(); k++)
      if (scoreboard.flit_watch_cycles[k] - scoreboard.flit_watch_cycles[k-1] > longest)
        longest = scoreboard.flit_watch_cycles[k] - scoreboard.flit_watch_cycles[k-1];
    $display("RESULT adaptive_under_escape longest_wait %0d bound %0d flits %0d path%s escape_flits_beside %0d",
             longest, bound, scoreboard.flit_watch_cycles.size(), path_text(packet.path),
             escape_flits);
    if (packet.path.size() != 3 || packet.path[1] != hub || packet.lanes[1] != int'(kz_pkg::LaneAdaptive))
      kz_tb_pkg::tb_error($sformatf("adaptive_under_escape: %s took%s", packet.describe(),
                                    path_text(packet.path)));
    if (scoreboard.flit_watch_cycles.size() != 9)
      kz_tb_pkg::tb_error($sformatf("adaptive_under_escape: %0d of 9 flits seen leaving %03h",
                                    scoreboard.flit_watch_cycles.size(), hub));
    if (longest > bound)
      kz_tb_pkg::tb_error($sformatf("adaptive_under_escape: flits %0d cycles apart at %03h, bound %0d",
                                    longest, hub, bound));
    foreach (escapes[k])
      if (escapes[k].recovered_at != sender && escapes[k].state == PacketDelivered)
        kz_tb_pkg::tb_error($sformatf("adaptive_under_escape: %s was recovered at %03h",
                                      escapes[k].describe(), escapes[k].recovered_at));
    scoreboard.flit_watch_end = -1;
    env.drain(20000);
    env.net.fail[env.link_end(env.index(source), kz_pkg::PortYPlus)] = 1'b0;
    env.net.fail[env.link_end(env.index(source), kz_pkg::PortYMinus)] = 1'b0;
    env.net.fail[env.link_end(env.index(turn), kz_pkg::PortYMinus)] = 1'b0;
    env.net.fail[env.link_end(env.index(sender), kz_pkg::PortXPlus)] = 1'b0;
    env.net.fail[env.link_end(env.index(sender), kz_pkg::PortXMinus)] = 1'b0;
    env.wait_links();
    env.finish_traffic(5000);
  endtask
endclass
