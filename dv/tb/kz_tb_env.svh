// Network environment: agents, firmware bring-up, traffic, drain and end-of-test checks

`ifdef KZ_TB_LINK_LAYER
`include "kz_tb_link_layer.svh"
`endif

// Firmware hooks of every test: the scoreboard gets the tables of each new epoch before its
// first arm, and learns arms, commits and retires from the register agent
class kz_tb_fw_hooks extends kz_fw_hooks;
  kz_tb_scoreboard scoreboard;

  function new(kz_tb_scoreboard scoreboard);
    this.scoreboard = scoreboard;
  endfunction

  virtual function void on_tables(kz_fw_tables tables, int epoch);
    scoreboard.add_epoch_tables(tables, epoch);
  endfunction
endclass

class kz_tb_env;
  int kx;
  int ky;
  int kz;
  int count;

  kz_topology      topo;
  kz_firmware      firmware;
  kz_fw_tables     tables;
  kz_route_model   model;
  kz_tb_scoreboard scoreboard;

  kz_tb_apb        apb[];
  kz_tb_ingress    ingress[];
  kz_tb_egress     egress[];
  virtual kz_tb_net_if net;
`ifdef KZ_TB_LINK_LAYER
  kz_tb_link_layers links;
`endif

  // Router settings
  int threshold = 128;
  int hop_budget = 64;
  int epoch = 1;
  int root = 0;
  int fault_distance = 1;
  bit detour_table = kz_pkg::KzDefaultCfg.DetourTable;

  // Traffic: load in flits per node per cycle, times 1000
  bit generating;
  int load_milli = 300;
  int min_length = 1;
  int max_length = 9;
  int hotspot = -1;
  bit sources[int];

  int unsigned cycle;

  function new(int kx, int ky, int kz);
    this.kx = kx;
    this.ky = ky;
    this.kz = kz;
    topo = new(kx, ky, kz);
    count = topo.num_nodes();
    net = kz_tb_pkg::net_vif;
    scoreboard = new(topo, topo.nodes);
    kz_tb_pkg::scoreboard = scoreboard;
    kz_tb_pkg::make_coverage();
    apb = new[count];
    ingress = new[count];
    egress = new[count];
    foreach (apb[i]) begin
      int node = topo.nodes[i];
      apb[i] = new(kz_tb_pkg::node_vif[i], node);
      ingress[i] = new(kz_tb_pkg::node_vif[i], i, node);
      egress[i] = new(kz_tb_pkg::node_vif[i], i, node);
    end
    scoreboard.ingress = ingress;
`ifdef KZ_TB_LINK_LAYER
    links = new(topo, net);
`endif

    // Link latency per direction, fixed for the run by the seed
    for (int link_end = 0; link_end < kz_tb_pkg::MaxEnds; link_end++) begin
      net.latency[link_end] = $urandom_range(6, 4);
      net.skew[link_end] = 0;
      net.fail[link_end] = 1'b0;
    end
    foreach (apb[i]) begin
      kz_tb_pkg::node_vif[i].rst_n = 1'b0;
      kz_tb_pkg::node_vif[i].ingress_req = '0;
      kz_tb_pkg::node_vif[i].egress_rsp = '0;
      kz_tb_pkg::node_vif[i].apb_req = '0;
    end
  endfunction

  function int link_end(int index, int port);
    return index * kz_pkg::NumNetPorts + port - 1;
  endfunction

  function int index(int node);
    return scoreboard.index_of[node];
  endfunction

  // Agents, once per clock
  task run_agents();
    forever begin
      @(posedge net.clk_i);
      cycle = net.cycle;
      if (generating) generate_traffic();
      foreach (ingress[i]) ingress[i].step(scoreboard, cycle);
      foreach (egress[i]) egress[i].step(scoreboard, cycle);
      scoreboard.sample_pins(cycle);
    end
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge net.clk_i);
  endtask

  // Reset
  task reset_all(int unsigned cycles);
    foreach (apb[i]) kz_tb_pkg::node_vif[i].rst_n <= 1'b0;
`ifdef KZ_TB_LINK_LAYER
    links.set_reset(1'b1);
`endif
    wait_cycles(cycles);
    kz_tb_pkg::monitors_on = 1;
    foreach (apb[i]) kz_tb_pkg::node_vif[i].rst_n <= 1'b1;
`ifdef KZ_TB_LINK_LAYER
    links.set_reset(1'b0);
`endif
  endtask

  // The link and AXI monitors take what the routers showed up to this clock edge before the
  // caller goes on, so a reset given to the scoreboard here comes after the router's last flit
  task after_pins();
    #0.1;
  endtask

  // One router held in reset: what it holds is lost, and its banks and counters start again
  task reset_router(int node, int unsigned cycles);
    int i = index(node);
    $display("cycle %0d: router %03h held in reset for %0d cycles", net.cycle, node, cycles);
    kz_tb_pkg::node_vif[i].rst_n <= 1'b0;
    after_pins();
    scoreboard.reset_node(node);
    wait_cycles(cycles);
    kz_tb_pkg::node_vif[i].rst_n <= 1'b1;
    scoreboard.release_node(node);
  endtask

  // Faults of the topology on the link models
  function void apply_faults();
    foreach (topo.nodes[i])
      for (int port = 1; port <= kz_pkg::NumNetPorts; port++)
        net.fail[link_end(i, port)] = topo.neighbour(topo.nodes[i], port) >= 0 &&
            !topo.link_ok(topo.nodes[i], port);
  endfunction

  function void compute_tables();
    firmware = new(topo, root, fault_distance);
    firmware.detour_table = detour_table;
    begin
      kz_tb_fw_hooks hooks = new(scoreboard);
      firmware.hooks = hooks;
    end
    tables = firmware.compute();
    model = new(topo, tables);
    model.detour_table = detour_table;
    scoreboard.use_tables(tables, model, threshold, hop_budget, epoch);
  endfunction

  // A dead node's router is left disabled, so its links never come up
  task configure_node(int i);
    int node = topo.nodes[i];
    if (!topo.alive(node)) return;
    firmware.configure(node, apb[i], threshold, hop_budget);
    firmware.load_bank(node, apb[i], tables, 0, 1'b1);
    firmware.write_bitmap(node, apb[i]);
    firmware.enable(node, apb[i]);
`ifdef KZ_TB_LINK_LAYER
    links.enable_node(firmware, i);
`endif
    firmware.arm_commit(node, apb[i], 0, epoch, tables.in_region(node));
  endtask

  // Tables, registers and enable at every router, then the links come up
  task bring_up();
    compute_tables();
    apply_faults();
    // The inner fork keeps wait fork off the agent process
    fork
      begin
        foreach (apb[i]) begin
          fork
            automatic int node_index = i;
            configure_node(node_index);
          join_none
        end
        wait fork;
      end
    join
    if (firmware.apb_errors != 0)
      kz_tb_pkg::tb_error($sformatf("firmware: %0d register errors in bring-up",
                                    firmware.apb_errors));
    wait_links();
  endtask

  // Hold and settle on both ends, skew, latency and the credit advertisement
  task wait_links();
    int unsigned settle = kz_pkg::KzDefaultCfg.LinkHoldCycles + kz_pkg::KzDefaultCfg.LinkSettleCycles +
        8 + 2 * 6 + kz_pkg::KzDefaultCfg.AdaptiveDepth + 16;
`ifdef KZ_TB_LINK_LAYER
    int unsigned trained;
    links.wait_trained(trained);
    $display("links: every live link layer up %0d cycles after the routers were configured", trained);
`endif
    wait_cycles(settle);
    check_link_status();
`ifdef KZ_TB_LINK_LAYER
    links.check_status(firmware);
`endif
  endtask

  task check_link_status();
    foreach (apb[i]) begin
      bit [31:0] status;
      bit [5:0] expected = topo.live_mask(topo.nodes[i]);
      if (!topo.alive(topo.nodes[i])) continue;
      apb[i].read_checked(kz_pkg::RegLinkStatus, status);
      if (status[5:0] != expected || status[13:8] != expected)
        kz_tb_pkg::tb_error($sformatf("node %03h: LINK_STATUS %08h, expected link_up and live %02h",
                                      topo.nodes[i], status, expected));
    end
  endtask

  // Traffic
  function int pick_dest(int src_index);
    int dest_index;
    if (hotspot >= 0) return topo.nodes[hotspot];
    do dest_index = $urandom_range(count - 1); while (dest_index == src_index && count > 1);
    return topo.nodes[dest_index];
  endfunction

  function kz_tb_packet send(int src_index, int dest, int length);
    kz_tb_packet packet;
`ifdef KZ_TB_AR
    // Bit 48 of a head, the lowest bit of the id, is the engine's collective bit, which a host
    // packet must keep clear. Host packets take the even ids.
    if (scoreboard.next_id % 2 == 1) scoreboard.next_id++;
`endif
    packet = scoreboard.create(topo.nodes[src_index], dest, length, cycle);
    ingress[src_index].queue.push_back(packet);
    return packet;
  endfunction

  function void generate_traffic();
    int mean2 = min_length + max_length;
    // Packets per node per cycle = load / mean length, in parts per million
    int unsigned threshold_ppm = (load_milli * 2000) / mean2;
    foreach (ingress[i]) begin
      if (sources.size() > 0 && !sources.exists(i)) continue;
      if (hotspot == i || !topo.alive(topo.nodes[i])) continue;
      if ($urandom_range(999999) < threshold_ppm)
        void'(send(i, pick_dest(i), $urandom_range(max_length, min_length)));
    end
  endfunction

  function void set_ready(int percent);
    foreach (egress[i]) egress[i].ready_percent = percent;
  endfunction

  function void set_gaps(int percent);
    foreach (ingress[i]) ingress[i].gap_percent = percent;
  endfunction

  function bit sources_idle();
    foreach (ingress[i]) if (!ingress[i].idle()) return 0;
    return 1;
  endfunction

  // Stop injecting and wait for every packet, within a cycle limit of the testbench
  task drain(int unsigned limit);
    int unsigned waited = 0;
    generating = 0;
    while (waited < limit) begin
      wait_cycles(32);
      waited += 32;
      if (sources_idle() && scoreboard.in_flight() == 0) break;
    end
    if (waited >= limit) begin
      kz_tb_pkg::tb_error($sformatf("drain: packets left after %0d cycles", limit));
      foreach (ingress[i])
        if (!ingress[i].idle())
          kz_tb_pkg::tb_error($sformatf("drain: node %03h still holds %0d packets to inject",
                                        topo.nodes[i], ingress[i].queue.size()));
      scoreboard.report_stuck(20);
    end else begin
      $display("drain: done in %0d cycles", waited);
    end
  endtask

  // A quiet network holds every credit on every live link
  task check_credits();
    int checked = 0;
    wait_cycles(64);
    foreach (topo.nodes[i])
      for (int port = 1; port <= kz_pkg::NumNetPorts; port++) begin
        int e = link_end(i, port);
        int depth[kz_pkg::NumLanes] = '{
          kz_pkg::KzDefaultCfg.AdaptiveDepth,
          kz_pkg::KzDefaultCfg.EscapeDepth,
          kz_pkg::KzDefaultCfg.ControlDepth
        };
        if (!net.built[e] || !net.link_up[e]) continue;
        checked++;
        for (int lane = 0; lane < kz_pkg::NumLanes; lane++)
          if (net.credits[e][lane] != depth[lane])
            kz_tb_pkg::tb_error($sformatf("node %03h port %0d lane %0d: sender holds %0d credits of %0d",
                                          topo.nodes[i], port, lane, net.credits[e][lane],
                                          depth[lane]));
      end
    $display("credits: %0d link ends checked", checked);
  endtask

  task read_counter(int i, bit [11:0] addr, output int unsigned value);
    bit [31:0] data;
    apb[i].read_checked(addr, data);
    value = data;
  endtask

  // Drop and error counters against the scoreboard; returns the recoveries counted
  task check_counters(output int unsigned recoveries);
    recoveries = 0;
    foreach (apb[i]) begin
      int node = topo.nodes[i];
      int unsigned dead, bad, poison, blocked, hops, eject, link_error;
      int unsigned seen = scoreboard.ejections_at.exists(node) ? scoreboard.ejections_at[node] : 0;
      int unsigned dropped = scoreboard.dead_drops_at.exists(node) ? scoreboard.dead_drops_at[node] : 0;
      if (!topo.alive(node)) continue;
      read_counter(i, kz_pkg::RegCntDeadDest, dead);
      read_counter(i, kz_pkg::RegCntBadInj, bad);
      read_counter(i, kz_pkg::RegCntPoison, poison);
      read_counter(i, kz_pkg::RegCntRecBlock, blocked);
      read_counter(i, kz_pkg::RegCntRecHops, hops);
      read_counter(i, kz_pkg::RegCntEject, eject);
      read_counter(i, kz_pkg::RegCntLinkErr, link_error);
      recoveries += blocked + hops;
      if (bad != 0 || poison != 0 || link_error != 0)
        kz_tb_pkg::tb_error($sformatf("node %03h: counters bad %0d poison %0d link error %0d, expected none",
                                      node, bad, poison, link_error));
      if (dead != dropped)
        kz_tb_pkg::tb_error($sformatf("node %03h: DEAD_DEST counter %0d, %0d packets sent to dead nodes",
                                      node, dead, dropped));
      if (eject != seen)
        kz_tb_pkg::tb_error($sformatf("node %03h: EJECT counter %0d, %0d ejections seen", node,
                                      eject, seen));
      if (scoreboard.recoveries_at.exists(node) && blocked + hops == 0)
        kz_tb_pkg::tb_error($sformatf("node %03h: %0d recoveries seen, counters show none", node,
                                      scoreboard.recoveries_at[node]));
    end
  endtask

  // Common end of a traffic test
  task finish_traffic(int unsigned drain_limit, bit credits = 1);
    int unsigned recoveries;
    drain(drain_limit);
    if (credits) check_credits();
    check_counters(recoveries);
    $display("counters: %0d recoveries counted by the routers", recoveries);
  endtask
endclass
