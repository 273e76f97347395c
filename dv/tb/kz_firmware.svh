// Routing-table firmware and the tables of one epoch

`ifndef KZ_FIRMWARE_SVH
`define KZ_FIRMWARE_SVH

// Timing of one epoch change, in cycles of the firmware's clock
typedef struct {
  int old_epoch;
  int new_epoch;
  string reason;
  int members;
  int entries;
  int failed_checks;
  bit retired;
  int unsigned start_cycle;
  int unsigned last_commit_cycle;
  int unsigned last_retire_cycle;
} kz_fw_change_record;

// One epoch's tables
class kz_fw_tables;
  int root;
  int fault_distance;
  bit [5:0] up[int][int];
  bit [5:0] down[int][int];
  bit [5:0] detour[int][int];
  bit region[int];
  int level[int];
  int parent[int];

  // Network as it was when the tables were computed
  kz_topology topo;

  // Nodes of the tree in ascending (level, id)
  int order[$];

  // Nearer the root: lower level, or the lower id on equal levels
  function bit above(int a, int b);
    if (level[a] != level[b]) return level[a] < level[b];
    return a < b;
  endfunction

  function bit in_tree(int node);
    return level.exists(node);
  endfunction

  function bit is_down_link(int node, int port);
    int other;
    if (topo == null) return 0;
    other = topo.neighbour(node, port);
    if (other < 0 || !in_tree(node) || !in_tree(other)) return 0;
    return above(node, other);
  endfunction

  function bit [5:0] up_mask(int node, int dest);
    if (up.exists(node) && up[node].exists(dest)) return up[node][dest];
    return '0;
  endfunction

  function bit [5:0] down_mask(int node, int dest);
    if (down.exists(node) && down[node].exists(dest)) return down[node][dest];
    return '0;
  endfunction

  function bit [5:0] detour_mask(int node, int dest);
    if (detour.exists(node) && detour[node].exists(dest)) return detour[node][dest];
    return '0;
  endfunction

  function bit in_region(int node);
    return region.exists(node) && region[node];
  endfunction

  function bit [17:0] entry(int node, int dest);
    return {detour_mask(node, dest), up_mask(node, dest), down_mask(node, dest)};
  endfunction

  // Longest route the tables allow from phase 0, over every pair in the tree.
  // Up moves lower the (level, id) rank and down moves raise it, so one pass
  // in each rank order settles the longest remaining route per phase.
  function int diameter();
    int longest = 0;
    if (topo == null) return 0;
    foreach (order[i]) begin
      int dest = order[i];
      int rest_down[int];
      int rest_any[int];

      rest_down.delete();
      rest_any.delete();
      rest_down[dest] = 0;
      rest_any[dest] = 0;
      for (int j = order.size() - 1; j >= 0; j--) begin
        int node = order[j];
        bit [5:0] mask = down_mask(node, dest);
        if (node == dest) continue;
        for (int port = 1; port <= 6; port++) begin
          int next = topo.neighbour(node, port);
          if (!mask[port-1] || !rest_down.exists(next)) continue;
          if (!rest_down.exists(node) || rest_down[next] + 1 > rest_down[node])
            rest_down[node] = rest_down[next] + 1;
        end
      end

      foreach (order[j]) begin
        int node = order[j];
        bit [5:0] up_ports = up_mask(node, dest);
        bit [5:0] down_ports = down_mask(node, dest);
        if (node == dest) continue;
        for (int port = 1; port <= 6; port++) begin
          int next = topo.neighbour(node, port);
          int length = -1;
          if (up_ports[port-1] && rest_any.exists(next)) length = rest_any[next] + 1;
          if (down_ports[port-1] && rest_down.exists(next)) length = rest_down[next] + 1;
          if (length < 0) continue;
          if (!rest_any.exists(node) || length > rest_any[node]) rest_any[node] = length;
        end
        if (rest_any.exists(node) && rest_any[node] > longest) longest = rest_any[node];
      end
    end
    return longest;
  endfunction
endclass

// Register access, one per router, supplied by the testbench. The time base and the
// interrupt wait default to a bare register model with no clock and no interrupt.
virtual class kz_apb_port;
  pure virtual task write(bit [11:0] addr, bit [31:0] data, output bit slverr);
  pure virtual task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);

  virtual function int unsigned now();
    return int'($time);
  endfunction

  virtual task wait_cycles(int unsigned cycles);
    #(cycles);
  endtask

  // Returns once irq_o is high or after the limit, with seen telling which
  virtual task wait_irq(int unsigned limit, output bit seen);
    #(limit);
    seen = 0;
  endtask

  virtual function bit in_reset();
    return 0;
  endfunction
endclass

// Firmware view of one router
class kz_fw_router;
  int node;
  kz_apb_port apb;

  // Banks as firmware last set them, and a shadow of each bank's contents (null: unknown)
  int current_bank = -1;
  bit live[2];
  bit [3:0] bank_epoch[2];
  kz_fw_tables shadow[2];

  // A router known to have been reset stays out of every change until it rejoins, and one
  // that never leaves reset is dead and stays out for good
  bit excluded;
  bit dead;
  bit enabled;
  int resets_learned;
  int rejoins;

  // Change window of this router: first arm write to the end of the retire
  int unsigned arm_cycle;
  int unsigned commit_cycle;
  int unsigned retire_cycle;
  bit changing;

  int whole_loads;
  int last_load_entries;

  // Dead-node bitmap generation last written here
  int bitmap_generation = -1;

  // Mailbox: messages waiting for TX, statistics, and a pause of the RX service for directed
  // tests
  bit [79:0] tx_payload[$];
  bit [31:0] tx_command[$];
  int unsigned tx_refusals;
  bit mailbox_paused;
  int unsigned mailbox_reads;
  int unsigned sent;

  function new(int node, kz_apb_port apb);
    this.node = node;
    this.apb = apb;
  endfunction

  function void distrust();
    shadow[0] = null;
    shadow[1] = null;
    live[0] = 0;
    live[1] = 0;
    current_bank = -1;
  endfunction
endclass

// Control message as read from a mailbox
class kz_fw_message;
  int node;
  bit [127:0] flit;
  int unsigned cycle;

  // Test messages of the firmware: kind, serial number and first sender in the payload
  localparam bit [3:0] KindTest = 4'h8;

  function new(int node, bit [127:0] flit, int unsigned cycle);
    this.node = node;
    this.flit = flit;
    this.cycle = cycle;
  endfunction

  function kz_pkg::kz_header_t header();
    return kz_pkg::header_of(flit);
  endfunction

  function bit [3:0] kind();
    return flit[51:48];
  endfunction

  // Fault report fields
  function int report_port();
    return int'(flit[54:52]);
  endfunction

  function int report_node();
    return int'(flit[66:55]);
  endfunction

  // Test message fields
  function int unsigned serial();
    return flit[83:52];
  endfunction

  function int origin();
    return int'(flit[95:84]);
  endfunction

  static function bit [79:0] test_payload(int unsigned serial, int origin);
    bit [79:0] payload = '0;
    payload[3:0] = KindTest;
    payload[35:4] = serial;
    payload[47:36] = 12'(origin);
    return payload;
  endfunction

  function string describe();
    kz_pkg::kz_header_t h = header();
    return $sformatf("message at %03h: dest %03h src %03h epoch %0d neighbour %0b cause %0d kind %0h payload %020h",
                     node, h.dest, h.src, h.epoch, h.neighbour, h.eject_cause, kind(), flit[127:48]);
  endfunction
endclass

// Points where a directed test steps into an epoch change
class kz_fw_hooks;
  virtual task before_arm(int node);
  endtask

  virtual task before_commit(int node);
  endtask

  virtual task before_drain_read(int pass, int node);
  endtask

  virtual task after_pass(int pass, bit passed);
  endtask

  virtual task before_rejoin(int node);
  endtask

  virtual function void on_tables(kz_fw_tables tables, int epoch);
  endfunction

  virtual function void on_bitmap(int node);
  endfunction

  virtual function void on_message(kz_fw_message message);
  endfunction

  virtual function void on_read(kz_fw_message message);
  endfunction
endclass

class kz_firmware;
  kz_topology topo;
  int root;
  int fault_distance;

  // Build without the detour table: entries keep {up, down} only
  bit detour_table = 1;

  // Statistics of the last load and of every access
  int entries_written;
  int apb_errors;

  // Errors printed, and protocol errors after which the agents stop
  int error_limit = 20;

  // Epoch changes: the current epoch and its tables, and every router's banks
  int epoch = -1;
  kz_fw_tables current;
  kz_fw_router routers[int];
  kz_fw_hooks hooks;
  bit busy;
  int changes_done;
  int drain_checks_failed;
  int drain_passes;
  int change_entries;
  int unsigned change_start_cycle;
  int unsigned change_end_cycle;
  kz_fw_change_record history[$];
  int drain_order[$];
  int unsigned drain_retry_gap = 64;
  int unsigned drain_attempt_limit = 400;
  int protocol_errors;

  // Links as learned from fault reports; compute() uses them once learning starts
  kz_topology view;
  int firmware_node = 0;
  bit pending_faults;
  int unsigned last_report_cycle;
  int unsigned report_settle = 64;
  int reports_seen;
  int rejoin_pending[$];
  bit probe_disabled_arm;
  int stale_reports;

  // A change without a fault, on request, with the tables computed again
  bit refresh_pending;
  bit rejoining;

  // A router still in reset this long after firmware found it in reset is dead. Its links stay
  // out of the tables and the other routers get it in their dead-node bitmap.
  int unsigned death_wait = 512;
  int bitmap_generation;
  int deaths_learned;

  // A rejoin writes every one of the 4,096 entries, not only the network's destinations
  bit rejoin_all_entries;
  int disabled_arms_refused;
  bit stop;

  // Register settings written by configure() when set
  bit reports_enabled;
  int throttle_gap = -1;
  bit use_irq;
  bit [2:0] irq_enable = 3'b111;

  // Mailbox traffic
  kz_fw_message inbox[$];
  int unsigned forwarded;
  int unsigned undeliverable;
  int unsigned irq_seen[int];
  int unsigned irq_serviced[int];
  bit [31:0] events[int][$];
  int unsigned poll_period = 32;
  bit trace;

  function new(kz_topology topo, int root = 0, int fault_distance = 1);
    this.topo = topo;
    this.root = root;
    this.fault_distance = fault_distance;
  endfunction

  // A fault touches a node when the node is dead or one of its channels failed
  function bit touched(kz_topology net, int node);
    if (!net.alive(node)) return 1;
    for (int port = 1; port <= 6; port++)
      if (net.channel_failed(node, port)) return 1;
    return 0;
  endfunction

  // The root stays unless a fault touches it. Then the lowest untouched id
  // takes over and is kept from then on.
  function void pick_root(kz_topology net);
    if (!touched(net, root)) return;
    foreach (net.nodes[i])
      if (!touched(net, net.nodes[i])) begin
        root = net.nodes[i];
        return;
      end
    foreach (net.nodes[i])
      if (net.alive(net.nodes[i])) begin
        root = net.nodes[i];
        return;
      end
  endfunction

  function kz_fw_tables compute();
    kz_fw_tables tables = new();
    kz_topology net = view != null ? view.copy() : topo.copy();

    tables.topo = net;
    pick_root(net);
    tables.root = root;
    tables.fault_distance = fault_distance;

    build_tree(tables);
    foreach (net.nodes[i]) build_up_down(tables, net.nodes[i]);
    mark_regions(tables);
    foreach (net.nodes[i]) build_detour(tables, net.nodes[i]);
    return tables;
  endfunction

  // BFS tree
  function void build_tree(kz_fw_tables tables);
    kz_topology net = tables.topo;
    int pending[$];
    int max_level = 0;

    if (!net.alive(root)) return;
    tables.level[root] = 0;
    tables.parent[root] = -1;
    pending.push_back(root);
    while (pending.size() > 0) begin
      int node = pending.pop_front();
      for (int port = 1; port <= 6; port++) begin
        int next = net.neighbour(node, port);
        if (!net.link_ok(node, port) || tables.level.exists(next)) continue;
        tables.level[next] = tables.level[node] + 1;
        tables.parent[next] = node;
        if (tables.level[next] > max_level) max_level = tables.level[next];
        pending.push_back(next);
      end
    end

    for (int depth = 0; depth <= max_level; depth++)
      foreach (net.nodes[i])
        if (tables.level.exists(net.nodes[i]) && tables.level[net.nodes[i]] == depth)
          tables.order.push_back(net.nodes[i]);
  endfunction

  // Up*/down* masks toward one destination. Down holds the down links on the
  // shortest all-down paths, so a packet in the down phase always has one.
  // Up holds the up links on the shortest up*/down* routes and is empty when
  // an all-down path is strictly shorter. Every route is up links then down
  // links over an acyclic orientation, so the escape lane cannot deadlock.
  function void build_up_down(kz_fw_tables tables, int dest);
    kz_topology net = tables.topo;
    int down_length[int];
    int any_length[int];
    int pending[$];

    foreach (net.nodes[i]) begin
      tables.up[net.nodes[i]][dest] = '0;
      tables.down[net.nodes[i]][dest] = '0;
    end
    if (!tables.in_tree(dest)) return;

    // Shortest all-down paths, searched backwards from the destination
    down_length[dest] = 0;
    pending.push_back(dest);
    while (pending.size() > 0) begin
      int node = pending.pop_front();
      for (int port = 1; port <= 6; port++) begin
        int prev = net.neighbour(node, port);
        if (!net.link_ok(node, port) || down_length.exists(prev)) continue;
        if (!tables.above(prev, node)) continue;
        down_length[prev] = down_length[node] + 1;
        pending.push_back(prev);
      end
    end

    // Shortest up*/down* routes, nearest the root first
    foreach (tables.order[i]) begin
      int node = tables.order[i];
      if (down_length.exists(node)) any_length[node] = down_length[node];
      for (int port = 1; port <= 6; port++) begin
        int next = net.neighbour(node, port);
        if (!net.link_ok(node, port) || !tables.above(next, node)) continue;
        if (!any_length.exists(next)) continue;
        if (!any_length.exists(node) || any_length[next] + 1 < any_length[node])
          any_length[node] = any_length[next] + 1;
      end
    end

    // Masks
    foreach (tables.order[i]) begin
      int node = tables.order[i];
      bit [5:0] up_ports = '0;
      bit [5:0] down_ports = '0;
      if (node == dest) continue;
      for (int port = 1; port <= 6; port++) begin
        int next = net.neighbour(node, port);
        if (!net.link_ok(node, port)) continue;
        if (tables.above(node, next)) begin
          if (down_length.exists(node) && down_length.exists(next) &&
              down_length[next] + 1 == down_length[node])
            down_ports[port-1] = 1;
        end else begin
          if (any_length.exists(node) && any_length.exists(next) &&
              any_length[next] + 1 == any_length[node])
            up_ports[port-1] = 1;
        end
      end
      tables.up[node][dest] = up_ports;
      tables.down[node][dest] = down_ports;
    end
  endfunction

  // Every live router within fault_distance hops (over built links) of a
  // failed channel. Distance 1 is the channel's live ends.
  function void mark_regions(kz_fw_tables tables);
    kz_topology net = tables.topo;
    int depth[int];
    int pending[$];

    foreach (net.nodes[i]) tables.region[net.nodes[i]] = 0;
    if (fault_distance < 1) return;

    foreach (net.nodes[i]) begin
      int node = net.nodes[i];
      if (!net.alive(node)) continue;
      for (int port = 1; port <= 6; port++)
        if (net.channel_failed(node, port) && !depth.exists(node)) begin
          depth[node] = 1;
          pending.push_back(node);
        end
    end

    while (pending.size() > 0) begin
      int node = pending.pop_front();
      tables.region[node] = 1;
      if (depth[node] >= fault_distance) continue;
      for (int port = 1; port <= 6; port++) begin
        int next = net.neighbour(node, port);
        if (next < 0 || !net.alive(next) || depth.exists(next)) continue;
        depth[next] = depth[node] + 1;
        pending.push_back(next);
      end
    end
  endfunction

  // Detour sets toward one destination, for the routers in a region.
  //
  // The section on Detour-UD in "Dynamic Fault-Tolerance of an Adaptive Router
  // for Parallel Computers" gives only examples, which we read as follows. A
  // minimal port stays in the set while some fault-free minimal path leaves
  // through it. Once a fault cuts off any minimal port, the set also gets the
  // sidesteps: both directions of every dimension in which the packet already
  // sits at the destination coordinate, each leading to a node with a
  // fault-free minimal path. A detour never turns back in a dimension that
  // still has an offset. This reproduces the example on the 4-ary 2-cube with
  // channel 4-5 failed: node 5 offers 1 and 9 toward node 4 but not 6, though
  // 5-6-7-4 is as short as 5-1-0-4, and node 6 keeps its minimal port to 7 and
  // gains 2 and A. Where neither kind exists, the ports on the shortest live
  // paths are used so that a region router never strands a reachable packet.
  function void build_detour(kz_fw_tables tables, int dest);
    kz_topology net = tables.topo;
    bit clear_path[int];
    int live_length[int];
    int pending[$];
    int max_distance = 0;

    foreach (net.nodes[i]) tables.detour[net.nodes[i]][dest] = '0;
    if (!net.alive(dest)) return;

    // Nodes with a fault-free minimal path, nearest the destination first
    foreach (net.nodes[i])
      if (net.torus_distance(net.nodes[i], dest) > max_distance)
        max_distance = net.torus_distance(net.nodes[i], dest);
    clear_path[dest] = 1;
    for (int distance = 1; distance <= max_distance; distance++)
      foreach (net.nodes[i]) begin
        int node = net.nodes[i];
        bit [5:0] minimal;
        if (net.torus_distance(node, dest) != distance || !net.alive(node)) continue;
        minimal = net.minimal_ports(node, dest);
        for (int port = 1; port <= 6; port++)
          if (minimal[port-1] && net.link_ok(node, port) &&
              clear_path.exists(net.neighbour(node, port)))
            clear_path[node] = 1;
      end

    // Shortest live paths, for the fallback
    live_length[dest] = 0;
    pending.push_back(dest);
    while (pending.size() > 0) begin
      int node = pending.pop_front();
      for (int port = 1; port <= 6; port++) begin
        int prev = net.neighbour(node, port);
        if (!net.link_ok(node, port) || live_length.exists(prev)) continue;
        live_length[prev] = live_length[node] + 1;
        pending.push_back(prev);
      end
    end

    foreach (net.nodes[i]) begin
      int node = net.nodes[i];
      bit [5:0] minimal, kept, sidestep, shortest;
      if (node == dest || !tables.in_region(node) || !net.alive(node)) continue;
      minimal = net.minimal_ports(node, dest);
      kept = '0;
      sidestep = '0;
      shortest = '0;
      for (int port = 1; port <= 6; port++) begin
        int next = net.neighbour(node, port);
        int dim = kz_topology::port_dim(port);
        if (!net.link_ok(node, port)) continue;
        if (minimal[port-1] && clear_path.exists(next)) kept[port-1] = 1;
        if (net.coord(node, dim) == net.coord(dest, dim) && clear_path.exists(next))
          sidestep[port-1] = 1;
        if (live_length.exists(node) && live_length.exists(next) &&
            live_length[next] + 1 == live_length[node])
          shortest[port-1] = 1;
      end
      if (kept == minimal) tables.detour[node][dest] = kept;
      else if ((kept | sidestep) != '0) tables.detour[node][dest] = kept | sidestep;
      else tables.detour[node][dest] = shortest;
    end
  endfunction

  // Register access
  task write_reg(int node, kz_apb_port apb, bit [11:0] addr, bit [31:0] data);
    bit slverr;
    apb.write(addr, data, slverr);
    if (slverr) begin
      apb_errors++;
      if (apb_errors <= error_limit)
        $error("firmware: PSLVERR on write of %08h to %03h at node %03h", data, addr, node);
    end
  endtask

  task read_reg(int node, kz_apb_port apb, bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    apb.read(addr, data, slverr);
    if (slverr) begin
      apb_errors++;
      if (apb_errors <= error_limit) $error("firmware: PSLVERR on read of %03h at node %03h", addr, node);
    end
  endtask

  task configure(int node, kz_apb_port apb, int threshold, int hop_budget);
    write_reg(node, apb, kz_pkg::RegNode, 32'(node & 12'hFFF));
    write_reg(node, apb, kz_pkg::RegRadix,
              32'((topo.kz << 16) | (topo.ky << 8) | topo.kx));
    write_reg(node, apb, kz_pkg::RegThreshold, 32'(threshold & 12'hFFF));
    write_reg(node, apb, kz_pkg::RegHopBudget, 32'(hop_budget & 8'hFF));
    if (reports_enabled)
      write_reg(node, apb, kz_pkg::RegFaultReport, 32'((1 << 16) | (firmware_node & 12'hFFF)));
    if (throttle_gap >= 0) write_reg(node, apb, kz_pkg::RegThrottleGap, 32'(throttle_gap & 6'h3F));
    if (use_irq) write_reg(node, apb, kz_pkg::RegIrqEnable, 32'(irq_enable));
    void'(router(node, apb));
  endtask

  function bit [17:0] stored_entry(kz_fw_tables tables, int node, int dest);
    bit [17:0] value = tables.entry(node, dest);
    if (!detour_table) value[17:12] = '0;
    return value;
  endfunction

  // Whole: every existing destination. Otherwise only the entries that differ
  // from the shadow, which must be this bank's last contents; without one the
  // bank's contents are unknown and the load is whole. Loads of several routers
  // run in parallel, so each counts its own writes.
  task load_bank(int node, kz_apb_port apb, kz_fw_tables t, int bank, bit whole,
                 kz_fw_tables shadow = null);
    int expected_index = -1;
    int written = 0;
    kz_fw_router r = router(node, apb);
    foreach (topo.nodes[i]) begin
      int dest = topo.nodes[i];
      bit [17:0] value = stored_entry(t, node, dest);
      if (!whole && shadow != null && stored_entry(shadow, node, dest) == value) continue;
      if (dest != expected_index)
        write_reg(node, apb, kz_pkg::RegTableAddr, 32'(((bank & 1) << 16) | dest));
      write_reg(node, apb, kz_pkg::RegTableData, 32'(value));
      expected_index = (dest + 1) % 4096;
      written++;
    end
    if (whole || shadow == null) r.whole_loads++;
    r.shadow[bank & 1] = t;
    r.last_load_entries = written;
    entries_written = written;
    change_entries += written;
  endtask

  // Every one of the 4,096 entries, for a bank whose contents are unknown after a reset
  task load_bank_all(int node, kz_apb_port apb, kz_fw_tables t, int bank);
    kz_fw_router r = router(node, apb);
    write_reg(node, apb, kz_pkg::RegTableAddr, 32'((bank & 1) << 16));
    for (int dest = 0; dest < 4096; dest++) begin
      bit [17:0] value = topo.exists(dest) ? stored_entry(t, node, dest) : '0;
      write_reg(node, apb, kz_pkg::RegTableData, 32'(value));
    end
    r.whole_loads++;
    r.shadow[bank & 1] = t;
    r.last_load_entries = 4096;
    entries_written = 4096;
  endtask

  // Bank commands
  function bit [31:0] bank_command(kz_pkg::bank_cmd_e command, int bank, int epoch, bit region);
    return 32'((int'(region) << 12) | ((epoch & 15) << 8) | ((bank & 1) << 4) | int'(command));
  endfunction

  task arm(int node, kz_apb_port apb, int bank, int epoch, bit region);
    kz_fw_router r = router(node, apb);
    write_reg(node, apb, kz_pkg::RegBankCmd, bank_command(kz_pkg::BankCmdArm, bank, epoch, region));
    r.live[bank & 1] = 1;
    r.bank_epoch[bank & 1] = 4'(epoch);
  endtask

  task commit(int node, kz_apb_port apb, int bank, int epoch, bit region);
    kz_fw_router r = router(node, apb);
    write_reg(node, apb, kz_pkg::RegBankCmd,
              bank_command(kz_pkg::BankCmdCommit, bank, epoch, region));
    r.current_bank = bank & 1;
  endtask

  // Only for a router that holds no traffic: a live network arms every router
  // before it commits any of them.
  task arm_commit(int node, kz_apb_port apb, int bank, int epoch, bit region);
    arm(node, apb, bank, epoch, region);
    commit(node, apb, bank, epoch, region);
  endtask

  // Words up to the last one that holds an existing node, with the dead nodes firmware knows
  // of: the learned ones once it learns from fault reports
  task write_bitmap(int node, kz_apb_port apb);
    kz_topology net = view != null ? view : topo;
    kz_fw_router r = router(node, apb);
    int last_word = topo.node_id(topo.kx - 1, topo.ky - 1, topo.kz - 1) >> 5;
    write_reg(node, apb, kz_pkg::RegBitmapAddr, 32'h0);
    for (int word = 0; word <= last_word; word++) begin
      bit [31:0] bits = '0;
      for (int i = 0; i < 32; i++)
        bits[i] = net.exists(word * 32 + i) && !net.alive(word * 32 + i);
      write_reg(node, apb, kz_pkg::RegBitmapData, bits);
    end
    r.bitmap_generation = bitmap_generation;
    if (hooks != null) hooks.on_bitmap(node);
  endtask

  task enable(int node, kz_apb_port apb);
    kz_fw_router r = router(node, apb);
    write_reg(node, apb, kz_pkg::RegCtrl, 32'h1);
    r.enabled = 1;
  endtask

`ifdef KZ_TB_LINK_LAYER
  // Link layer at one of the node's ports: every receive lane allowed, default settings
  task enable_link(int node, int port, kz_apb_port apb);
    write_reg(node, apb, kz_ll_pkg::LlRegCtrl, 32'hF1);
  endtask

  task link_status(int node, int port, kz_apb_port apb, output bit [31:0] status);
    read_reg(node, apb, kz_ll_pkg::LlRegStatus, status);
  endtask

  task link_counter(int node, int port, kz_apb_port apb, int counter, output bit [31:0] value);
    read_reg(node, apb, kz_ll_pkg::LlRegCounterBase + 12'(4 * counter), value);
  endtask
`endif

  // Read-back of a bank against the tables, for table checks
  task check_bank(int node, kz_apb_port apb, kz_fw_tables t, int bank, output int mismatches);
    mismatches = 0;
    foreach (topo.nodes[i]) begin
      int dest = topo.nodes[i];
      bit [31:0] data;
      bit [17:0] mask = detour_table ? 18'h3FFFF : 18'h00FFF;
      write_reg(node, apb, kz_pkg::RegTableAddr, 32'(((bank & 1) << 16) | dest));
      read_reg(node, apb, kz_pkg::RegTableData, data);
      if ((data[17:0] & mask) != stored_entry(t, node, dest)) begin
        mismatches++;
        $error("firmware: node %03h bank %0d entry %03h reads %05h, expected %05h", node, bank,
               dest, data[17:0] & mask, stored_entry(t, node, dest));
      end
    end
  endtask

  // Router records
  function kz_fw_router router(int node, kz_apb_port apb = null);
    if (!routers.exists(node)) routers[node] = new(node, apb);
    else if (apb != null) routers[node].apb = apb;
    return routers[node];
  endfunction

  function void fail(string text);
    protocol_errors++;
    if (protocol_errors <= error_limit) $error("firmware: %s", text);
    if (protocol_errors == error_limit) begin
      $display("firmware: stops after %0d protocol errors", error_limit);
      stop = 1;
    end
  endfunction

  function int unsigned clock();
    foreach (routers[node]) if (routers[node].apb != null) return routers[node].apb.now();
    return int'($time);
  endfunction

  task wait_cycles(int unsigned cycles);
    foreach (routers[node])
      if (routers[node].apb != null) begin
        routers[node].apb.wait_cycles(cycles);
        return;
      end
    #(cycles);
  endtask

  // Current epoch and tables after bring-up, and the start of learning from fault reports
  function void adopt(kz_fw_tables tables, int epoch);
    current = tables;
    this.epoch = epoch;
  endfunction

  function void start_learning();
    view = topo.copy();
  endfunction

  task write_try(int node, kz_apb_port apb, bit [11:0] addr, bit [31:0] data, output bit slverr);
    apb.write(addr, data, slverr);
  endtask

  // Reading BANK_STATUS of one bank
  function kz_pkg::bank_state_e status_state(bit [31:0] status, int bank);
    return kz_pkg::bank_state_e'(status[16*bank+:2]);
  endfunction

  function bit [3:0] status_epoch(bit [31:0] status, int bank);
    return status[16*bank+4+:4];
  endfunction

  // A refused arm or commit, or a router found in reset: both shadows are unknown from now
  function void learned_reset(int node);
    kz_fw_router r = routers[node];
    if (r.excluded || r.dead) return;
    r.excluded = 1;
    r.enabled = 0;
    r.changing = 0;
    r.distrust();
    r.resets_learned++;
    foreach (rejoin_pending[i]) if (rejoin_pending[i] == node) return;
    rejoin_pending.push_back(node);
    $display("firmware: router %03h was reset, left out until it rejoins", node);
  endfunction

  // A router that stayed in reset: its links leave the tables in the next change, and every
  // router gets it in the bitmap before that change arms
  function void learned_death(int node);
    kz_fw_router r = routers[node];
    r.dead = 1;
    r.excluded = 1;
    deaths_learned++;
    bitmap_generation++;
    if (view != null) view.fail_node(node);
    pending_faults = 1;
    last_report_cycle = clock();
    $display("firmware: router %03h still in reset after %0d cycles, taken as dead", node, death_wait);
  endfunction

  // Registers of a router in reset give no answer, so firmware leaves it out at once
  function bit unreachable(int node);
    kz_fw_router r = routers[node];
    if (r.dead) return 1;
    if (!r.apb.in_reset()) return 0;
    learned_reset(node);
    return 1;
  endfunction

  task enable_router(int node);
    kz_fw_router r = routers[node];
    write_reg(node, r.apb, kz_pkg::RegCtrl, 32'h1);
    r.enabled = 1;
  endtask

  // Epoch change: load and arm everywhere, commit everywhere, drain check, retire everywhere
  task change(kz_fw_tables next, string reason = "request");
    int new_epoch = (epoch + 1) % 16;
    int old_epoch = epoch;
    int members[$];
    int old_bank[int];
    int failed_before = drain_checks_failed;
    bit passed;
    kz_fw_change_record record;

    busy = 1;
    change_entries = 0;
    change_start_cycle = clock();
    foreach (routers[node])
      if (!routers[node].excluded && routers[node].current_bank >= 0) members.push_back(node);
    $display("firmware: change from epoch %0d to %0d on %0d routers, root %03h", old_epoch,
             new_epoch, members.size(), next.root);
    foreach (members[i]) old_bank[members[i]] = routers[members[i]].current_bank;
    if (hooks != null) hooks.on_tables(next, new_epoch);

    fork
      begin
        foreach (members[i])
          fork
            automatic int node = members[i];
            prepare(node, next, new_epoch, old_bank[node] ^ 1);
          join_none
        wait fork;
      end
    join
    prune(members);

    if (stop) begin
      busy = 0;
      return;
    end
    fork
      begin
        foreach (members[i])
          fork
            automatic int node = members[i];
            commit_router(node, old_bank[node] ^ 1);
          join_none
        wait fork;
      end
    join
    prune(members);

    record.last_commit_cycle = change_start_cycle;
    foreach (members[i])
      if (routers[members[i]].commit_cycle > record.last_commit_cycle)
        record.last_commit_cycle = routers[members[i]].commit_cycle;

    drain_check(old_epoch, members, old_bank, passed);
    if (passed) retire_all(members, old_bank);
    prune(members);

    epoch = new_epoch;
    current = next;
    changes_done++;
    change_end_cycle = clock();
    busy = 0;

    record.old_epoch = old_epoch;
    record.new_epoch = new_epoch;
    record.reason = reason;
    record.members = members.size();
    record.entries = change_entries;
    record.failed_checks = drain_checks_failed - failed_before;
    record.retired = passed;
    record.start_cycle = change_start_cycle;
    record.last_retire_cycle = record.last_commit_cycle;
    foreach (members[i])
      if (routers[members[i]].retire_cycle > record.last_retire_cycle)
        record.last_retire_cycle = routers[members[i]].retire_cycle;
    history.push_back(record);
    $display("firmware: change to epoch %0d done in %0d cycles", new_epoch,
             change_end_cycle - change_start_cycle);
  endtask

  function void prune(ref int members[$]);
    int kept[$];
    foreach (members[i]) if (!routers[members[i]].excluded) kept.push_back(members[i]);
    members = kept;
  endfunction

  // Whole write when the bank's shadow is unknown, otherwise only the entries that differ
  task prepare(int node, kz_fw_tables next, int new_epoch, int bank);
    kz_fw_router r = routers[node];
    bit slverr;
    if (unreachable(node)) return;
    if (r.live[bank]) fail($sformatf("router %03h: bank %0d is still live at the start of a change",
                                     node, bank));
    if (r.bitmap_generation != bitmap_generation) write_bitmap(node, r.apb);
    load_bank(node, r.apb, next, bank, r.shadow[bank] == null, r.shadow[bank]);
    if (hooks != null) hooks.before_arm(node);
    if (r.excluded) return;
    r.arm_cycle = r.apb.now();
    r.changing = 1;
    write_try(node, r.apb, kz_pkg::RegBankCmd,
              bank_command(kz_pkg::BankCmdArm, bank, new_epoch, next.in_region(node)), slverr);
    if (slverr) begin
      $display("firmware: arm of bank %0d refused at %03h", bank, node);
      learned_reset(node);
      return;
    end
    r.live[bank] = 1;
    r.bank_epoch[bank] = 4'(new_epoch);
  endtask

  task commit_router(int node, int bank);
    kz_fw_router r = routers[node];
    bit slverr;
    if (hooks != null) hooks.before_commit(node);
    if (r.excluded || unreachable(node)) return;
    write_try(node, r.apb, kz_pkg::RegBankCmd,
              bank_command(kz_pkg::BankCmdCommit, bank, 0, 0), slverr);
    if (slverr) begin
      $display("firmware: commit of bank %0d refused at %03h", bank, node);
      learned_reset(node);
      return;
    end
    r.commit_cycle = r.apb.now();
    r.current_bank = bank;
  endtask

  // Two passes over the old epoch's bank at every router. A pass reads BANK_STATUS and
  // then DRAIN of the bank it names. Both passes start again until every count is zero,
  // every event counter is unchanged and no router was reset in between.
  task drain_check(int old_epoch, int members[$], int old_bank[int], output bit passed);
    int order[$];
    passed = 0;
    if (drain_order.size() > 0) begin
      foreach (drain_order[i])
        foreach (members[j]) if (members[j] == drain_order[i]) order.push_back(drain_order[i]);
      foreach (members[j]) if (!(members[j] inside {order})) order.push_back(members[j]);
    end else order = members;

    for (int attempt = 0; attempt < drain_attempt_limit && !passed && !stop; attempt++) begin
      bit [31:0] first[int];
      bit skip[int];
      int resets[int];
      bit ok = 1;

      if (attempt > 0) begin
        drain_checks_failed++;
        wait_cycles(drain_retry_gap);
      end
      foreach (order[i]) resets[order[i]] = routers[order[i]].resets_learned;

      foreach (order[i]) begin
        int node = order[i];
        bit [31:0] status, drain;
        if (hooks != null) hooks.before_drain_read(1, node);
        if (routers[node].excluded || unreachable(node)) begin
          skip[node] = 1;
          continue;
        end
        read_reg(node, routers[node].apb, kz_pkg::RegBankStatus, status);
        if (status_state(status, old_bank[node]) != kz_pkg::BankDraining ||
            status_epoch(status, old_bank[node]) != 4'(old_epoch)) begin
          skip[node] = 1;
          continue;
        end
        read_reg(node, routers[node].apb, kz_pkg::RegDrain0 + 12'(4 * old_bank[node]), drain);
        first[node] = drain;
        if (drain[7:0] != 0) ok = 0;
      end
      drain_passes++;
      if (hooks != null) hooks.after_pass(1, ok);
      if (!ok) continue;

      foreach (order[i]) begin
        int node = order[i];
        bit [31:0] status, drain;
        if (skip.exists(node)) continue;
        if (hooks != null) hooks.before_drain_read(2, node);
        if (routers[node].excluded || unreachable(node) ||
            routers[node].resets_learned != resets[node]) begin
          ok = 0;
          continue;
        end
        read_reg(node, routers[node].apb, kz_pkg::RegBankStatus, status);
        if (status_state(status, old_bank[node]) != kz_pkg::BankDraining ||
            status_epoch(status, old_bank[node]) != 4'(old_epoch)) begin
          ok = 0;
          continue;
        end
        read_reg(node, routers[node].apb, kz_pkg::RegDrain0 + 12'(4 * old_bank[node]), drain);
        if (drain != first[node]) ok = 0;
      end
      foreach (order[i]) if (routers[order[i]].resets_learned != resets[order[i]]) ok = 0;
      drain_passes++;
      if (hooks != null) hooks.after_pass(2, ok);
      passed = ok;
    end
    if (!passed)
      fail($sformatf("drain check of epoch %0d did not pass in %0d attempts", old_epoch,
                     drain_attempt_limit));
  endtask

  task retire_all(int members[$], int old_bank[int]);
    fork
      begin
        foreach (members[i])
          fork
            automatic int node = members[i];
            retire_router(node, old_bank[node]);
          join_none
        wait fork;
      end
    join
  endtask

  task retire_router(int node, int bank);
    kz_fw_router r = routers[node];
    bit slverr;
    if (r.excluded || unreachable(node)) return;
    write_try(node, r.apb, kz_pkg::RegBankCmd, bank_command(kz_pkg::BankCmdRetire, bank, 0, 0),
              slverr);
    if (slverr) begin
      bit [31:0] status;
      read_reg(node, r.apb, kz_pkg::RegBankStatus, status);
      if (status_state(status, bank) == kz_pkg::BankFree && status_state(status, bank ^ 1) ==
          kz_pkg::BankFree) begin
        learned_reset(node);
        return;
      end
      fail($sformatf("router %03h: retire of bank %0d refused after the drain check passed, BANK_STATUS %08h",
                     node, bank, status));
      return;
    end
    r.live[bank] = 0;
    r.changing = 0;
    r.retire_cycle = r.apb.now();
  endtask

  // Rejoin of a reset router between changes: whole write, enable, arm and commit
  task rejoin(int node, int threshold, int hop_budget);
    kz_fw_router r = routers[node];
    int unsigned waited = 0;
    bit slverr;
    bit region = current.in_region(node);
    r.rejoins++;
    if (r.rejoins > 4) begin
      fail($sformatf("router %03h: no more rejoins after %0d", node, r.rejoins - 1));
      return;
    end
    if (r.dead) return;
    while (r.apb.in_reset() && waited < death_wait) begin
      r.apb.wait_cycles(8);
      waited += 8;
    end
    if (r.apb.in_reset()) begin
      learned_death(node);
      return;
    end
    if (hooks != null) hooks.before_rejoin(node);
    $display("firmware: rejoin of %03h with epoch %0d", node, epoch);
    configure(node, r.apb, threshold, hop_budget);
    write_bitmap(node, r.apb);
    if (rejoin_all_entries) load_bank_all(node, r.apb, current, 0);
    else load_bank(node, r.apb, current, 0, 1);
    if (probe_disabled_arm) begin
      write_try(node, r.apb, kz_pkg::RegBankCmd, bank_command(kz_pkg::BankCmdArm, 0, epoch, region),
                slverr);
      if (slverr) disabled_arms_refused++;
      else fail($sformatf("router %03h: arm accepted while disabled", node));
    end
    enable_router(node);
    write_try(node, r.apb, kz_pkg::RegBankCmd, bank_command(kz_pkg::BankCmdArm, 0, epoch, region),
              slverr);
    if (slverr) fail($sformatf("router %03h: rejoin arm refused", node));
    write_try(node, r.apb, kz_pkg::RegBankCmd, bank_command(kz_pkg::BankCmdCommit, 0, 0, 0), slverr);
    if (slverr) fail($sformatf("router %03h: rejoin commit refused", node));
    r.live[0] = 1;
    r.bank_epoch[0] = 4'(epoch);
    r.current_bank = 0;
    r.excluded = 0;
  endtask

  // Fault reports at the firmware's node. Two reports of one port can arrive in either order,
  // because a report sent before its router's first commit is ejected there and forwarded hop
  // by hop. Firmware therefore learns the port's present state from the reporter's LINK_STATUS
  // and takes the report only as the cue to look.
  task learn_report(kz_fw_message message);
    int node = message.report_node();
    int port = message.report_port();
    int peer;
    bit sending = 0;
    reports_seen++;
    if (view == null) return;
    peer = view.neighbour(node, port);
    if (peer < 0) begin
      fail($sformatf("fault report from %03h names port %0d", node, port));
      return;
    end
    if (routers.exists(node) && !unreachable(node)) begin
      bit [31:0] status;
      read_reg(node, routers[node].apb, kz_pkg::RegLinkStatus, status);
      sending = status[8+port-1];
    end
    if (message.kind() != (sending ? kz_pkg::ReportLinkUp : kz_pkg::ReportLinkDown)) stale_reports++;
    if (!sending && view.link_ok(node, port)) begin
      view.fail_link(node, port);
      pending_faults = 1;
    end else if (sending && view.channel_failed(node, port) && view.alive(node) && view.alive(peer)) begin
      view.restore_link(node, port);
      pending_faults = 1;
    end
    last_report_cycle = message.cycle;
  endtask

  // A router whose every link is reported down is probed. A router that is in reset or
  // disabled was reset.
  task probe_routers();
    foreach (routers[node]) begin
      kz_fw_router r = routers[node];
      bit [31:0] ctrl;
      bit slverr;
      if (r.excluded || r.dead || view == null || view.live_mask(node) != '0) continue;
      if (r.apb.in_reset()) begin
        learned_reset(node);
        continue;
      end
      r.apb.read(kz_pkg::RegCtrl, ctrl, slverr);
      if (slverr || !ctrl[0]) learned_reset(node);
    end
  endtask

  // Mailbox sends go through a software queue per router, which its mailbox agent empties
  // whenever TX is free. Firmware must never wait for TX while it holds received flits,
  // because the next router may be waiting for this router's RX in turn.
  task send_message(int node, int dest, bit [79:0] payload, bit neighbour, int port,
                    output bit sent);
    kz_fw_router r = routers[node];
    r.tx_payload.push_back(payload);
    r.tx_command.push_back(32'((int'(neighbour) << 16) | ((port & 7) << 12) | (dest & 12'hFFF)));
    sent = 1;
  endtask

  // One queued message into TX, if TX is free; sent tells whether it went
  task transmit(int node, output bit sent);
    kz_fw_router r = routers[node];
    bit [31:0] status;
    bit slverr;
    sent = 0;
    if (r.tx_payload.size() == 0) return;
    r.apb.read(kz_pkg::RegMboxStatus, status, slverr);
    if (slverr || status[0]) return;
    write_reg(node, r.apb, kz_pkg::RegMboxTxData0, r.tx_payload[0][31:0]);
    write_reg(node, r.apb, kz_pkg::RegMboxTxData1, r.tx_payload[0][63:32]);
    write_reg(node, r.apb, kz_pkg::RegMboxTxData2, 32'(r.tx_payload[0][79:64]));
    write_try(node, r.apb, kz_pkg::RegMboxTxCmd, r.tx_command[0], slverr);

    // A fault report can take TX between the status read and the command
    if (slverr) begin
      r.tx_refusals++;
      return;
    end
    void'(r.tx_payload.pop_front());
    void'(r.tx_command.pop_front());
    r.sent++;
    sent = 1;
  endtask

  // Every queued message, for a router model with no agent
  task flush_tx(int node);
    bit sent;
    for (int attempt = 0; attempt < 1000 && routers[node].tx_payload.size() > 0; attempt++) begin
      transmit(node, sent);
      if (!sent) routers[node].apb.wait_cycles(2);
    end
  endtask

  // Next port on a shortest path over the links firmware believes are up
  function int next_port(int node, int dest);
    kz_topology net = view != null ? view : topo;
    int distance[int];
    int pending[$];
    int best = 0;
    distance[dest] = 0;
    pending.push_back(dest);
    while (pending.size() > 0) begin
      int at = pending.pop_front();
      for (int port = 1; port <= 6; port++) begin
        int prev = net.neighbour(at, port);
        if (!net.link_ok(at, port) || distance.exists(prev)) continue;
        distance[prev] = distance[at] + 1;
        pending.push_back(prev);
      end
    end
    for (int port = 1; port <= 6; port++) begin
      int next = net.neighbour(node, port);
      if (net.link_ok(node, port) && distance.exists(next) && distance.exists(node) &&
          distance[next] + 1 == distance[node])
        return port;
    end
    return best;
  endfunction

  // Every flit in the RX FIFO: read, pop, then deliver or forward
  task service_mailbox(int node);
    kz_fw_router r = routers[node];
    bit [31:0] status;
    bit slverr;
    r.apb.read(kz_pkg::RegMboxStatus, status, slverr);
    while (!slverr && status[16]) begin
      kz_fw_message message;
      bit [127:0] flit;
      bit [31:0] word;
      for (int i = 0; i < 4; i++) begin
        read_reg(node, r.apb, kz_pkg::RegMboxRxData0 + 12'(4 * i), word);
        flit[32*i+:32] = word;
      end
      write_reg(node, r.apb, kz_pkg::RegMboxRxPop, 32'h1);
      r.mailbox_reads++;
      message = new(node, flit, r.apb.now());
      if (hooks != null) hooks.on_read(message);
      handle_message(message);
      r.apb.read(kz_pkg::RegMboxStatus, status, slverr);
    end
  endtask

  // A message for this node is delivered. Any other one is passed on: routed again when it
  // came as a routed message (the build without the relay lands every hop in a mailbox),
  // hop by hop over live links when it was ejected or travels by neighbour messages.
  task handle_message(kz_fw_message message);
    kz_pkg::kz_header_t header = message.header();
    int node = message.node;
    bit sent;
    if (trace) $display("firmware: cycle %0d read %s", message.cycle, message.describe());
    if (int'(header.dest) == node) begin
      inbox.push_back(message);
      if (node == firmware_node &&
          message.kind() inside {kz_pkg::ReportLinkDown, kz_pkg::ReportLinkUp})
        learn_report(message);
      if (hooks != null) hooks.on_message(message);
      return;
    end
    if (!header.neighbour && header.eject_cause == kz_pkg::EjectNone) begin
      send_message(node, int'(header.dest), message.flit[127:48], 0, 0, sent);
    end else begin
      int port = next_port(node, int'(header.dest));
      if (port == 0) begin
        undeliverable++;
        $display("firmware: no live path from %03h for %s", node, message.describe());
        return;
      end
      send_message(node, int'(header.dest), message.flit[127:48], 1, port, sent);
    end
    if (sent) forwarded++;
    else undeliverable++;
  endtask

  // Interrupt service: event FIFO, mailbox, and the sticky error bit
  task service_irq(int node);
    kz_fw_router r = routers[node];
    bit [31:0] status, entries, entry;
    read_reg(node, r.apb, kz_pkg::RegIrqStatus, status);
    if (status[kz_pkg::IrqEvent]) begin
      read_reg(node, r.apb, kz_pkg::RegEventStatus, entries);
      for (int i = 0; i < int'(entries[4:0]); i++) begin
        read_reg(node, r.apb, kz_pkg::RegEventData, entry);
        events[node].push_back(entry);
      end
      if (entries[8]) write_reg(node, r.apb, kz_pkg::RegEventStatus, 32'h100);
    end
    if (status[kz_pkg::IrqMailbox]) service_mailbox(node);
    if (status[kz_pkg::IrqError]) write_reg(node, r.apb, kz_pkg::RegIrqStatus, 32'(1 << kz_pkg::IrqError));
    irq_serviced[node]++;
  endtask

  // One process per router: sends while its queue holds messages, otherwise waits for the
  // interrupt or polls the mailbox
  task mailbox_agent(int node);
    kz_fw_router r = routers[node];
    while (!stop) begin
      bit seen, sent;
      if (r.excluded || r.apb.in_reset()) begin
        r.apb.wait_cycles(16);
        continue;
      end
      if (r.tx_payload.size() > 0) begin
        transmit(node, sent);
        if (!r.mailbox_paused) begin
          r.apb.wait_irq(1, seen);
          if (use_irq && seen) begin
            irq_seen[node]++;
            service_irq(node);
          end else if (!use_irq) begin
            service_mailbox(node);
          end
        end
        if (!sent) r.apb.wait_cycles(2);
        continue;
      end
      if (r.mailbox_paused) begin
        r.apb.wait_cycles(16);
        continue;
      end
      if (use_irq) begin
        r.apb.wait_irq(32, seen);
        if (stop) break;
        if (!seen || r.excluded || r.mailbox_paused || r.apb.in_reset()) continue;
        irq_seen[node]++;
        service_irq(node);
      end else begin
        r.apb.wait_cycles(poll_period);
        if (stop || r.excluded || r.mailbox_paused || r.apb.in_reset()) continue;
        service_mailbox(node);
      end
    end
  endtask

  // Changes on learned faults, rejoins between changes
  task agent(int threshold, int hop_budget);
    while (!stop) begin
      wait_cycles(16);
      if (stop) break;
      if (busy) continue;
      if (pending_faults || rejoin_pending.size() > 0) probe_routers();
      while (rejoin_pending.size() > 0) begin
        int node = rejoin_pending.pop_front();
        rejoining = 1;
        rejoin(node, threshold, hop_budget);
        rejoining = 0;
      end
      if (pending_faults && clock() - last_report_cycle >= report_settle) begin
        pending_faults = 0;
        refresh_pending = 0;
        change(compute(), "fault");
      end else if (refresh_pending && !pending_faults) begin
        refresh_pending = 0;
        change(compute(), "refresh");
      end
    end
  endtask

  // Nothing left to do: no fault waiting, no rejoin, no change running or asked for
  function bit settled();
    return !busy && !rejoining && !pending_faults && !refresh_pending && rejoin_pending.size() == 0;
  endfunction
endclass

`endif
