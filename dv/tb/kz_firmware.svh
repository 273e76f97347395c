// Routing-table firmware and the tables of one epoch

`ifndef KZ_FIRMWARE_SVH
`define KZ_FIRMWARE_SVH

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

// Register access, one per router, supplied by the testbench
virtual class kz_apb_port;
  pure virtual task write(bit [11:0] addr, bit [31:0] data, output bit slverr);
  pure virtual task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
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
    kz_topology net = topo.copy();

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
      $error("firmware: PSLVERR on write of %08h to %03h at node %03h", data, addr, node);
    end
  endtask

  task read_reg(int node, kz_apb_port apb, bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    apb.read(addr, data, slverr);
    if (slverr) begin
      apb_errors++;
      $error("firmware: PSLVERR on read of %03h at node %03h", addr, node);
    end
  endtask

  task configure(int node, kz_apb_port apb, int threshold, int hop_budget);
    write_reg(node, apb, kz_pkg::RegNode, 32'(node & 12'hFFF));
    write_reg(node, apb, kz_pkg::RegRadix,
              32'((topo.kz << 16) | (topo.ky << 8) | topo.kx));
    write_reg(node, apb, kz_pkg::RegThreshold, 32'(threshold & 12'hFFF));
    write_reg(node, apb, kz_pkg::RegHopBudget, 32'(hop_budget & 8'hFF));
  endtask

  function bit [17:0] stored_entry(kz_fw_tables tables, int node, int dest);
    bit [17:0] value = tables.entry(node, dest);
    if (!detour_table) value[17:12] = '0;
    return value;
  endfunction

  // Whole: every existing destination. Otherwise only the entries that differ
  // from the shadow, which must be this bank's last contents; without one the
  // bank's contents are unknown and the load is whole.
  task load_bank(int node, kz_apb_port apb, kz_fw_tables t, int bank, bit whole,
                 kz_fw_tables shadow = null);
    int expected_index = -1;
    entries_written = 0;
    foreach (topo.nodes[i]) begin
      int dest = topo.nodes[i];
      bit [17:0] value = stored_entry(t, node, dest);
      if (!whole && shadow != null && stored_entry(shadow, node, dest) == value) continue;
      if (dest != expected_index)
        write_reg(node, apb, kz_pkg::RegTableAddr, 32'(((bank & 1) << 16) | dest));
      write_reg(node, apb, kz_pkg::RegTableData, 32'(value));
      expected_index = (dest + 1) % 4096;
      entries_written++;
    end
  endtask

  // Bank commands
  function bit [31:0] bank_command(kz_pkg::bank_cmd_e command, int bank, int epoch, bit region);
    return 32'((int'(region) << 12) | ((epoch & 15) << 8) | ((bank & 1) << 4) | int'(command));
  endfunction

  task arm(int node, kz_apb_port apb, int bank, int epoch, bit region);
    write_reg(node, apb, kz_pkg::RegBankCmd, bank_command(kz_pkg::BankCmdArm, bank, epoch, region));
  endtask

  task commit(int node, kz_apb_port apb, int bank, int epoch, bit region);
    write_reg(node, apb, kz_pkg::RegBankCmd,
              bank_command(kz_pkg::BankCmdCommit, bank, epoch, region));
  endtask

  // Only for a router that holds no traffic: a live network arms every router
  // before it commits any of them.
  task arm_commit(int node, kz_apb_port apb, int bank, int epoch, bit region);
    arm(node, apb, bank, epoch, region);
    commit(node, apb, bank, epoch, region);
  endtask

  // Words up to the last one that holds an existing node
  task write_bitmap(int node, kz_apb_port apb);
    int last_word = topo.node_id(topo.kx - 1, topo.ky - 1, topo.kz - 1) >> 5;
    write_reg(node, apb, kz_pkg::RegBitmapAddr, 32'h0);
    for (int word = 0; word <= last_word; word++) begin
      bit [31:0] bits = '0;
      for (int i = 0; i < 32; i++)
        bits[i] = topo.exists(word * 32 + i) && !topo.alive(word * 32 + i);
      write_reg(node, apb, kz_pkg::RegBitmapData, bits);
    end
  endtask

  task enable(int node, kz_apb_port apb);
    write_reg(node, apb, kz_pkg::RegCtrl, 32'h1);
  endtask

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
endclass

`endif
