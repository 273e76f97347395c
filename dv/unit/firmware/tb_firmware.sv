// Self-test of the topology, firmware and route model classes

package tb_firmware_pkg;
  `include "kz_topology.svh"
  `include "kz_firmware.svh"
  `include "kz_route_model.svh"

  // Order of the bank commands and drain reads over all routers
  class fake_log;
    string entries[$];
  endclass

  // Register block of one router, as the interface description gives it
  class fake_regs extends kz_apb_port;
    fake_log log;
    int id;
    bit [31:0] fault_report_reg;
    bit [5:0] throttle_reg;
    bit [2:0] irq_enable_reg;

    // Drain status per bank: resident counts served to successive reads, then zero
    int resident_script[2][$];
    bit [23:0] events[2];
    int drain_reads;

    // Mailbox: flits waiting in RX, and messages sent from TX
    bit [127:0] rx[$];
    bit [31:0] tx_data[3];
    bit [31:0] tx_sent[$];
    bit [79:0] tx_payload[$];

    bit [11:0] node_reg;
    bit [31:0] radix_reg = 32'h0010_1010;
    bit [11:0] threshold_reg = 12'd128;
    bit [7:0] budget_reg = 8'd64;
    bit enable_reg;

    kz_pkg::bank_state_e state[2];
    bit [3:0] epoch[2];
    bit region[2];
    bit [17:0] table_mem[int];
    bit [11:0] table_index;
    bit table_bank;
    bit [31:0] bitmap[128];
    bit [6:0] bitmap_index;
    int writes;

    // A router held in reset for good gives no answer
    bit held;

    // Ports sending, as LINK_STATUS shows them
    bit [5:0] sending = '1;

    function new(fake_log log = null, int id = 0);
      this.log = log;
      this.id = id;
      state[0] = kz_pkg::BankFree;
      state[1] = kz_pkg::BankFree;
    endfunction

    virtual function bit in_reset();
      return held;
    endfunction

    function void note(string text);
      if (log != null) log.entries.push_back($sformatf("%0d %s", id, text));
    endfunction

    // A reset: banks free, registers back to their reset values
    function void reset();
      state[0] = kz_pkg::BankFree;
      state[1] = kz_pkg::BankFree;
      enable_reg = 0;
      events[0] = 0;
      events[1] = 0;
    endfunction

    function bit [17:0] stored(int bank, int index);
      int key = bank * 4096 + index;
      return table_mem.exists(key) ? table_mem[key] : 18'h3FFFF;
    endfunction

    task write(bit [11:0] addr, bit [31:0] data, output bit slverr);
      #1;
      writes++;
      slverr = 0;
      case (addr)
        kz_pkg::RegCtrl: enable_reg = data[0];
        kz_pkg::RegFaultReport: fault_report_reg = data;
        kz_pkg::RegThrottleGap: throttle_reg = data[5:0];
        kz_pkg::RegIrqEnable: irq_enable_reg = data[2:0];
        kz_pkg::RegMboxTxData0: tx_data[0] = data;
        kz_pkg::RegMboxTxData1: tx_data[1] = data;
        kz_pkg::RegMboxTxData2: tx_data[2] = data;
        kz_pkg::RegMboxTxCmd: begin
          if (!enable_reg || (data[16] && (data[14:12] < 1 || data[14:12] > 6))) slverr = 1;
          else begin
            tx_sent.push_back(data);
            tx_payload.push_back({tx_data[2][15:0], tx_data[1], tx_data[0]});
          end
        end
        kz_pkg::RegMboxRxPop: begin
          if (rx.size() == 0) slverr = 1;
          else void'(rx.pop_front());
        end
        kz_pkg::RegNode: node_reg = data[11:0];
        kz_pkg::RegRadix: begin
          for (int field = 0; field < 3; field++)
            if (data[8*field+:5] < 1 || data[8*field+:5] > 16) slverr = 1;
          if (!slverr) radix_reg = data;
        end
        kz_pkg::RegThreshold: threshold_reg = data[11:0];
        kz_pkg::RegHopBudget: budget_reg = data[7:0];
        kz_pkg::RegBankCmd: bank_command(data, slverr);
        kz_pkg::RegTableAddr: begin
          table_index = data[11:0];
          table_bank = data[16];
        end
        kz_pkg::RegTableData: begin
          if (state[table_bank] != kz_pkg::BankFree) slverr = 1;
          else begin
            table_mem[table_bank * 4096 + table_index] = data[17:0];
            table_index++;
          end
        end
        kz_pkg::RegBitmapAddr: bitmap_index = data[6:0];
        kz_pkg::RegBitmapData: begin
          bitmap[bitmap_index] = data;
          bitmap_index++;
        end
        default: slverr = 1;
      endcase
    endtask

    task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
      #1;
      slverr = 0;
      data = '0;
      case (addr)
        kz_pkg::RegId: data = kz_pkg::KzIdValue;
        kz_pkg::RegTableData: data = 32'(stored(table_bank, table_index));
        kz_pkg::RegBitmapData: data = bitmap[bitmap_index];
        kz_pkg::RegCtrl: data = 32'(enable_reg);
        kz_pkg::RegLinkStatus: data = {18'b0, sending, 2'b0, sending};
        kz_pkg::RegBankStatus:
          data = {7'b0, region[1], epoch[1], 2'b0, state[1], 7'b0, region[0], epoch[0], 2'b0, state[0]};
        kz_pkg::RegDrain0, kz_pkg::RegDrain1: begin
          int bank = addr == kz_pkg::RegDrain1;
          int resident = resident_script[bank].size() > 0 ? resident_script[bank].pop_front() : 0;
          drain_reads++;
          note($sformatf("drain %0d", bank));
          data = {events[bank], 8'(resident)};
        end
        kz_pkg::RegMboxStatus: data = {15'b0, rx.size() > 0, 4'b0, 4'(rx.size()), 8'b0};
        kz_pkg::RegMboxRxData0, kz_pkg::RegMboxRxData1, kz_pkg::RegMboxRxData2,
        kz_pkg::RegMboxRxData3:
          if (rx.size() > 0) data = rx[0][32*((addr - kz_pkg::RegMboxRxData0) / 4)+:32];
        default: slverr = 1;
      endcase
    endtask

    function void bank_command(bit [31:0] data, output bit slverr);
      int bank = int'(data[4]);
      slverr = 0;
      case (data[1:0])
        kz_pkg::BankCmdArm: begin
          note("arm");
          if (!enable_reg || state[bank] != kz_pkg::BankFree ||
              (state[bank^1] != kz_pkg::BankFree && epoch[bank^1] == data[11:8]))
            slverr = 1;
          else begin
            state[bank] = kz_pkg::BankLoaded;
            epoch[bank] = data[11:8];
            region[bank] = data[12];
          end
        end
        kz_pkg::BankCmdCommit: begin
          int loaded = -1;
          note("commit");
          for (int b = 0; b < 2; b++) if (state[b] == kz_pkg::BankLoaded) loaded = b;
          if (loaded < 0 || !enable_reg) slverr = 1;
          else begin
            for (int b = 0; b < 2; b++)
              if (state[b] == kz_pkg::BankCurrent) state[b] = kz_pkg::BankDraining;
            state[loaded] = kz_pkg::BankCurrent;
          end
        end
        kz_pkg::BankCmdRetire: begin
          note("retire");
          if (state[bank] != kz_pkg::BankDraining || resident_script[bank].size() > 0) slverr = 1;
          else state[bank] = kz_pkg::BankFree;
        end
        default: slverr = 1;
      endcase
    endfunction
  endclass

  // Changes the event counter of one router's old bank between the passes of a drain check,
  // or resets one router just before its arm
  class test_hooks extends kz_fw_hooks;
    fake_regs target;
    int bumps;
    int reset_node = -1;

    virtual task after_pass(int pass, bit passed);
      if (pass == 1 && passed && bumps > 0) begin
        target.events[0]++;
        bumps--;
      end
    endtask

    virtual task before_arm(int node);
      if (node == reset_node) target.reset();
    endtask
  endclass
endpackage

module tb_firmware;
  import tb_firmware_pkg::*;

  localparam int AdaptiveLane = int'(kz_pkg::LaneAdaptive);
  localparam int EscapeLane = int'(kz_pkg::LaneEscape);
  localparam int ControlLane = int'(kz_pkg::LaneControl);

  int failures = 0;
  int checks = 0;

  // Pairs whose table routes have two lengths, from the last up*/down* check
  int uneven_pairs;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("%s", what);
    end
  endfunction

  // Node n of the 4-ary 2-cube figure, numbered y*4+x
  function automatic int fig(kz_topology net, int n);
    return net.node_id(n % 4, n / 4, 0);
  endfunction

  // Figure numbers reached through the ports of a mask, as a 16-bit set
  function automatic bit [15:0] fig_set(kz_topology net, int node, bit [5:0] mask);
    bit [15:0] set = '0;
    for (int port = 1; port <= 6; port++)
      if (mask[port-1]) begin
        int x, y, z;
        net.coords(net.neighbour(node, port), x, y, z);
        set[y*4+x] = 1;
      end
    return set;
  endfunction

  function automatic bit [15:0] region_set(kz_topology net, kz_fw_tables t);
    bit [15:0] set = '0;
    for (int n = 0; n < 16; n++) set[n] = t.in_region(fig(net, n));
    return set;
  endfunction

  // Hop distances over built links between live nodes, Floyd-Warshall
  function automatic void all_distances(kz_topology net, bit live_only, ref int hop_count[int]);
    int count = net.nodes.size();
    int far_node = 1 << 20;
    hop_count.delete();
    for (int i = 0; i < count; i++)
      for (int j = 0; j < count; j++) hop_count[i*count+j] = (i == j) ? 0 : far_node;
    for (int i = 0; i < count; i++)
      for (int port = 1; port <= 6; port++) begin
        int other = net.neighbour(net.nodes[i], port);
        bit usable = live_only ? net.link_ok(net.nodes[i], port) :
                     net.alive(net.nodes[i]) && net.alive(other);
        if (other < 0 || !usable) continue;
        for (int j = 0; j < count; j++) if (net.nodes[j] == other) hop_count[i*count+j] = 1;
      end
    for (int k = 0; k < count; k++)
      for (int i = 0; i < count; i++)
        for (int j = 0; j < count; j++)
          if (hop_count[i*count+k] + hop_count[k*count+j] < hop_count[i*count+j])
            hop_count[i*count+j] = hop_count[i*count+k] + hop_count[k*count+j];
  endfunction

  function automatic int index_of(kz_topology net, int node);
    foreach (net.nodes[i]) if (net.nodes[i] == node) return i;
    return -1;
  endfunction

  // BFS levels against shortest live distances from the root
  function automatic void check_tree(kz_topology net, kz_fw_tables t, string name);
    int hop_count[int];
    int count = net.nodes.size();
    int root_index = index_of(net, t.root);
    all_distances(net, 1, hop_count);
    foreach (net.nodes[i]) begin
      int node = net.nodes[i];
      bit reachable = net.alive(node) && hop_count[root_index*count+i] < (1 << 20);
      check(t.in_tree(node) == reachable,
            $sformatf("%s: node %03h in tree %0b, reachable %0b", name, node, t.in_tree(node),
                      reachable));
      if (!reachable || !t.in_tree(node)) continue;
      check(t.level[node] == hop_count[root_index*count+i],
            $sformatf("%s: node %03h level %0d, distance %0d", name, node, t.level[node],
                      hop_count[root_index*count+i]));
      if (node == t.root) continue;
      check(t.level[t.parent[node]] == t.level[node] - 1,
            $sformatf("%s: node %03h parent %03h not one level up", name, node, t.parent[node]));
      begin
        bit linked = 0;
        for (int port = 1; port <= 6; port++)
          if (net.neighbour(node, port) == t.parent[node] && net.link_ok(node, port)) linked = 1;
        check(linked, $sformatf("%s: node %03h parent %03h not on a live link", name, node,
                                t.parent[node]));
      end
    end
  endfunction

  // Up*/down* tables against an independent search of the up*/down* state
  // graph. Returns the longest route that the tables allow.
  function automatic int check_up_down(kz_topology net, kz_fw_tables t, string name);
    int longest_route = 0;
    int pairs = 0;
    uneven_pairs = 0;
    foreach (net.nodes[i]) begin
      int dest = net.nodes[i];
      int best[int];
      int low[int];
      int high[int];
      bit reached[int];
      int pending[$];
      bit progress;

      best.delete();
      low.delete();
      high.delete();
      reached.delete();
      pending.delete();
      if (!t.in_tree(dest)) begin
        foreach (net.nodes[j]) begin
          check(t.up_mask(net.nodes[j], dest) == 0 && t.down_mask(net.nodes[j], dest) == 0,
                $sformatf("%s: entry %03h at %03h for a node outside the tree", name, dest,
                          net.nodes[j]));
        end
        continue;
      end

      // Shortest legal route per state (node*2 + phase), searched backwards
      best[dest*2] = 0;
      best[dest*2+1] = 0;
      pending.push_back(dest * 2);
      pending.push_back(dest * 2 + 1);
      while (pending.size() > 0) begin
        int state = pending.pop_front();
        int node = state / 2;
        bit phase = state[0];
        for (int port = 1; port <= 6; port++) begin
          int prev = net.neighbour(node, port);
          bit prev_goes_down;
          if (!net.link_ok(node, port)) continue;
          prev_goes_down = t.level[prev] < t.level[node] ||
                           (t.level[prev] == t.level[node] && prev < node);
          if (phase == 1 && prev_goes_down) begin
            if (!best.exists(prev * 2 + 1)) begin
              best[prev*2+1] = best[state] + 1;
              pending.push_back(prev * 2 + 1);
            end
            if (!best.exists(prev * 2)) begin
              best[prev*2] = best[state] + 1;
              pending.push_back(prev * 2);
            end
          end
          if (phase == 0 && !prev_goes_down && !best.exists(prev * 2)) begin
            best[prev*2] = best[state] + 1;
            pending.push_back(prev * 2);
          end
        end
      end

      // Masks hold exactly the ports on shortest routes: up*/down* from phase 0
      // for the up mask, all-down for the down mask
      foreach (t.order[j]) begin
        int node = t.order[j];
        bit [5:0] expect_up = '0;
        bit [5:0] expect_down = '0;
        if (node == dest) continue;
        for (int port = 1; port <= 6; port++) begin
          int next = net.neighbour(node, port);
          if (!net.link_ok(node, port)) continue;
          if (t.level[next] > t.level[node] || (t.level[next] == t.level[node] && next > node))
            expect_down[port-1] = best.exists(node * 2 + 1) && best.exists(next * 2 + 1) &&
                                  best[next*2+1] + 1 == best[node*2+1];
          else
            expect_up[port-1] = best.exists(next * 2) && best[next*2] + 1 == best[node*2];
        end
        check(t.up_mask(node, dest) == expect_up && t.down_mask(node, dest) == expect_down,
              $sformatf("%s: masks at %03h to %03h are up %02h down %02h, expected %02h %02h",
                        name, node, dest, t.up_mask(node, dest), t.down_mask(node, dest),
                        expect_up, expect_down));
      end

      // States the tables can reach from any source in phase 0
      foreach (t.order[j]) if (t.order[j] != dest) pending.push_back(t.order[j] * 2);
      while (pending.size() > 0) begin
        int state = pending.pop_front();
        int node = state / 2;
        bit phase = state[0];
        bit [5:0] up_ports = t.up_mask(node, dest);
        bit [5:0] down_ports = t.down_mask(node, dest);
        if (reached.exists(state)) continue;
        reached[state] = 1;
        if (node == dest) continue;
        if (phase) up_ports = '0;
        check((up_ports | down_ports) != 0,
              $sformatf("%s: no route from %03h (phase %0d) to %03h", name, node, phase, dest));
        for (int port = 1; port <= 6; port++) begin
          int next = net.neighbour(node, port);
          bit goes_down;
          if (!up_ports[port-1] && !down_ports[port-1]) continue;
          if (!net.link_ok(node, port)) begin
            check(0, $sformatf("%s: %03h to %03h uses dead port %0d", name, node, dest, port));
            continue;
          end
          goes_down = t.level[next] > t.level[node] ||
                      (t.level[next] == t.level[node] && next > node);
          check(!up_ports[port-1] || !goes_down,
                $sformatf("%s: up mask at %03h to %03h holds down port %0d", name, node, dest,
                          port));
          check(!down_ports[port-1] || goes_down,
                $sformatf("%s: down mask at %03h to %03h holds up port %0d (up after down)", name,
                          node, dest, port));
          check(t.is_down_link(node, port) == goes_down,
                $sformatf("%s: is_down_link(%03h, %0d) wrong", name, node, port));
          pending.push_back(next * 2 + (down_ports[port-1] ? 1 : 0));
        end
      end

      // Shortest and longest table route per reached state, settled once
      // every successor is settled; anything left over is a cycle
      low[dest*2] = 0;
      low[dest*2+1] = 0;
      high[dest*2] = 0;
      high[dest*2+1] = 0;
      do begin
        progress = 0;
        foreach (reached[state]) begin
          int node = state / 2;
          bit [5:0] up_ports = state[0] ? 6'b0 : t.up_mask(node, dest);
          bit [5:0] down_ports = t.down_mask(node, dest);
          int shortest = 1 << 20;
          int longest = -1;
          bit settled = 1;
          if (low.exists(state)) continue;
          for (int port = 1; port <= 6; port++) begin
            int next;
            if (!up_ports[port-1] && !down_ports[port-1]) continue;
            next = net.neighbour(node, port) * 2 + (down_ports[port-1] ? 1 : 0);
            if (!low.exists(next)) settled = 0;
            else begin
              if (low[next] + 1 < shortest) shortest = low[next] + 1;
              if (high[next] + 1 > longest) longest = high[next] + 1;
            end
          end
          if (!settled || longest < 0) continue;
          low[state] = shortest;
          high[state] = longest;
          progress = 1;
        end
      end while (progress);

      foreach (reached[state]) begin
        check(low.exists(state),
              $sformatf("%s: routes from %03h to %03h never end", name, state / 2, dest));
      end
      foreach (t.order[j]) begin
        int source = t.order[j];
        if (source == dest || !low.exists(source * 2)) continue;
        pairs++;
        check(best.exists(source * 2) && low[source*2] == best[source*2],
              $sformatf("%s: %03h to %03h shortest table route %0d, up*/down* distance %0d", name,
                        source, dest, low[source*2], best[source*2]));
        check(low[source*2] <= t.level[source] + t.level[dest],
              $sformatf("%s: %03h to %03h longer than the tree path", name, source, dest));
        if (high[source*2] > longest_route) longest_route = high[source*2];
        if (high[source*2] != low[source*2]) uneven_pairs++;
      end
    end
    check(t.diameter() == longest_route,
          $sformatf("%s: diameter %0d, longest checked route %0d", name, t.diameter(),
                    longest_route));
    $display("%s: %0d pairs routed (%0d with routes of two lengths), levels up to %0d, %s %0d",
             name, pairs, uneven_pairs, t.level[t.order[$]], "diameter", longest_route);
    return longest_route;
  endfunction

  // Regions against distances over built links to the live ends of failed channels
  function automatic void check_regions(kz_topology net, kz_fw_tables t, string name);
    int hop_count[int];
    int count = net.nodes.size();
    all_distances(net, 0, hop_count);
    foreach (net.nodes[i]) begin
      bit expect_region = 0;
      if (net.alive(net.nodes[i]))
        foreach (net.nodes[j]) begin
          bit end_node = 0;
          if (!net.alive(net.nodes[j])) continue;
          for (int port = 1; port <= 6; port++)
            if (net.channel_failed(net.nodes[j], port)) end_node = 1;
          if (end_node && hop_count[i*count+j] <= t.fault_distance - 1) expect_region = 1;
        end
      check(t.in_region(net.nodes[i]) == expect_region,
            $sformatf("%s: node %03h region %0b, expected %0b", name, net.nodes[i],
                      t.in_region(net.nodes[i]), expect_region));
    end
  endfunction

  // Detour masks use live ports only, and never leave a reachable packet stranded
  function automatic void check_detours(kz_topology net, kz_fw_tables t, string name);
    int hop_count[int];
    int count = net.nodes.size();
    all_distances(net, 1, hop_count);
    foreach (net.nodes[i]) begin
      int node = net.nodes[i];
      foreach (net.nodes[j]) begin
        int dest = net.nodes[j];
        bit [5:0] mask = t.detour_mask(node, dest);
        bit reachable = hop_count[i*count+j] < (1 << 20);
        if (!t.in_region(node) || dest == node || !net.alive(node)) begin
          check(mask == 0, $sformatf("%s: detour at %03h to %03h outside a region", name, node,
                                     dest));
          continue;
        end
        check((mask & ~net.live_mask(node)) == 0,
              $sformatf("%s: detour at %03h to %03h uses a dead port", name, node, dest));
        check((mask != 0) == (reachable && net.alive(dest)),
              $sformatf("%s: detour at %03h to %03h is %02h", name, node, dest, mask));
      end
    end
  endfunction

  // Packets walked along random legal choices of the route model. Recovery
  // starts at the hop budget or on an empty adaptive set, and the escape part
  // must never go up after down. Delivery within budget plus diameter.
  function automatic void walk_packets(kz_topology net, kz_fw_tables t, int budget,
                                       int diameter, int walks, string name);
    kz_route_model model = new(net, t);
    int longest = 0;
    int recovered = 0;
    for (int w = 0; w < walks; w++) begin
      int source = net.nodes[$urandom_range(net.nodes.size() - 1)];
      int dest = net.nodes[$urandom_range(net.nodes.size() - 1)];
      int node = source;
      int lane = AdaptiveLane;
      bit phase = 0;
      int hops = 0;
      if (!t.in_tree(source) || !t.in_tree(dest)) continue;
      while (node != dest && hops <= budget + diameter) begin
        bit [20:0] set = model.legal_set(node, dest, lane, phase, 1'b0);
        bit [20:0] pick_from;
        int choices[$];
        int choice, port;
        choices.delete();
        if (lane == AdaptiveLane && (hops >= budget || set == 0)) begin
          set = model.legal_set(node, dest, lane, phase, 1'b1);
          pick_from = '0;
          for (int p = 0; p <= 6; p++)
            pick_from[p*3+EscapeLane] = set[p*3+EscapeLane];
          recovered++;
        end else pick_from = set;
        for (int b = 0; b < 21; b++) if (pick_from[b]) choices.push_back(b);
        if (choices.size() == 0) begin
          check(0, $sformatf("%s: no legal choice at %03h toward %03h", name, node, dest));
          break;
        end
        choice = choices[$urandom_range(choices.size() - 1)];
        port = choice / 3;
        lane = choice % 3;
        if (port == 0) begin
          check(0, $sformatf("%s: ejected at %03h toward %03h", name, node, dest));
          break;
        end
        if (lane != AdaptiveLane) begin
          check(!phase || t.is_down_link(node, port),
                $sformatf("%s: up link after a down link at %03h toward %03h", name, node, dest));
          phase |= model.sets_phase(node, dest, port);
        end
        node = net.neighbour(node, port);
        hops++;
      end
      check(node == dest && hops <= budget + diameter,
            $sformatf("%s: %03h to %03h not delivered in %0d hops", name, source, dest, hops));
      if (hops > longest) longest = hops;
    end
    $display("%s: %0d walks, longest %0d hops, %0d recoveries, bound %0d", name, walks, longest,
             recovered, budget + diameter);
  endfunction

  // Topology basics
  task automatic test_topology();
    kz_topology net = new(4, 4, 1);
    int x, y, z;
    check(net.num_nodes() == 16 && net.nodes.size() == 16, "4x4x1 node count");
    check(net.node_id(3, 2, 0) == 'h023, "node id layout");
    net.coords('h312, x, y, z);
    check(x == 2 && y == 1 && z == 3, "coords of 312");
    check(net.neighbour(net.node_id(3, 0, 0), 1) == net.node_id(0, 0, 0), "X+ wraps");
    check(net.neighbour(net.node_id(0, 0, 0), 4) == net.node_id(0, 3, 0), "Y- wraps");
    check(net.neighbour(0, 5) == -1 && net.neighbour(0, 6) == -1, "z absent at radix 1");
    check(!net.link_ok(0, 5), "absent link is not ok");
    check(net.minimal_ports(0, net.node_id(2, 1, 0)) == 6'b000111, "tie at k/2 gives both");
    net.fail_link(net.node_id(1, 1, 0), 2);
    check(!net.link_ok(net.node_id(0, 1, 0), 1), "failed link is down at the far_node end");
    check(net.link_ok(net.node_id(0, 1, 0), 2), "other links stay up");
    net.fail_node(net.node_id(2, 2, 0));
    check(!net.link_ok(net.node_id(2, 1, 0), 3), "link into a dead node is down");
    net.restore_node(net.node_id(2, 2, 0));
    net.restore_link(net.node_id(0, 1, 0), 1);
    check(net.link_ok(net.node_id(2, 1, 0), 3) && net.link_ok(net.node_id(1, 1, 0), 2),
          "restored");
    begin
      kz_topology pair = new(2, 1, 1);
      check(pair.neighbour(0, 1) == 1 && pair.neighbour(0, 2) == 1, "radix 2 neighbours");
      pair.fail_link(0, 1);
      check(!pair.link_ok(1, 2) && pair.link_ok(0, 2) && pair.link_ok(1, 1),
            "radix 2 keeps the second link");
    end
  endtask

  // The worked example of the specification
  task automatic test_worked_example();
    kz_topology net = new(4, 4, 1);
    kz_firmware firmware;
    kz_fw_tables near_tables, wide_tables;
    kz_route_model model;
    bit [20:0] set;
    string paths[$];
    int stack_node[$];
    bit stack_phase[$];
    string stack_path[$];
    int n5, n4, n6;

    n4 = fig(net, 4);
    n5 = fig(net, 5);
    n6 = fig(net, 6);
    net.fail_link(n5, kz_pkg::PortXMinus);
    check(!net.link_ok(n4, kz_pkg::PortXPlus), "channel 4-5 failed");

    firmware = new(net, 0, 1);
    near_tables = firmware.compute();
    firmware = new(net, 0, 2);
    wide_tables = firmware.compute();

    // Regions: {4,5} and {0,1,4..9}
    check(region_set(net, near_tables) == 16'h0030,
          $sformatf("distance 1 region %04h, expected 0030", region_set(net, near_tables)));
    check(region_set(net, wide_tables) == 16'h03F3,
          $sformatf("distance 2 region %04h, expected 03F3", region_set(net, wide_tables)));

    // Node 5 to node 4 detours through 1 or 9
    check(fig_set(net, n5, near_tables.detour_mask(n5, n4)) == 16'h0202,
          $sformatf("detour 5 to 4 at distance 1 reaches %04h, expected 0202",
                    fig_set(net, n5, near_tables.detour_mask(n5, n4))));
    check(fig_set(net, n5, wide_tables.detour_mask(n5, n4)) == 16'h0202,
          "detour 5 to 4 at distance 2");

    // Node 6 to node 4 detours through 2 or A; the minimal port to 7 stays
    begin
      bit [5:0] mask = wide_tables.detour_mask(n6, n4);
      bit [5:0] off_minimal = mask & ~net.minimal_ports(n6, n4);
      check(fig_set(net, n6, off_minimal) == 16'h0404,
            $sformatf("detour 6 to 4 leaves minimal for %04h, expected 0404",
                      fig_set(net, n6, off_minimal)));
      check(fig_set(net, n6, mask) == 16'h0484,
            $sformatf("detour set 6 to 4 reaches %04h, expected 0484", fig_set(net, n6, mask)));
      check(!near_tables.in_region(n6), "node 6 outside the distance 1 region");
    end

    // Legal sets at node 5: adaptive through 1 or 9, plus escape toward 1 on recovery
    model = new(net, near_tables);
    set = model.legal_set(n5, n4, AdaptiveLane, 0, 0);
    check(set == ((21'b1 << (kz_pkg::PortYPlus * 3)) | (21'b1 << (kz_pkg::PortYMinus * 3))),
          $sformatf("adaptive legal set at 5 is %06h", set));
    set = model.legal_set(n5, n4, AdaptiveLane, 0, 1);
    check(kz_route_model::allows(set, kz_pkg::PortYMinus, EscapeLane) &&
          (set & 21'h092492) == (21'b1 << (kz_pkg::PortYMinus * 3 + 1)),
          $sformatf("recovery set at 5 is %06h", set));
    check(near_tables.root == 0, "root stays at node 0");

    // Every escape route of a recovery at node 5
    stack_node.push_back(n5);
    stack_phase.push_back(0);
    stack_path.push_back("5");
    while (stack_node.size() > 0) begin
      int node = stack_node.pop_back();
      bit phase = stack_phase.pop_back();
      string path = stack_path.pop_back();
      if (node == n4) begin
        paths.push_back(path);
        continue;
      end
      set = (node == n5) ? model.legal_set(node, n4, AdaptiveLane, 0, 1) :
                           model.legal_set(node, n4, EscapeLane, phase, 0);
      for (int port = 0; port <= 6; port++) begin
        int next, x, y, z;
        if (!kz_route_model::allows(set, port, EscapeLane)) continue;
        if (port == 0) begin
          paths.push_back({path, "-eject"});
          continue;
        end
        next = net.neighbour(node, port);
        net.coords(next, x, y, z);
        stack_node.push_back(next);
        stack_phase.push_back(phase | model.sets_phase(node, n4, port));
        stack_path.push_back($sformatf("%s-%0d", path, y * 4 + x));
      end
    end
    check(paths.size() == 1 && paths[0] == "5-1-0-4",
          $sformatf("recovery at 5 takes %p, expected 5-1-0-4", paths));

    // A new failure under the same tables leaves node 5 without an escape port
    net.fail_link(n5, kz_pkg::PortYMinus);
    set = model.legal_set(n5, n4, EscapeLane, 0, 0);
    check(set == 21'b10, $sformatf("lost escape path at 5 gives %06h", set));
    set = model.legal_set(n5, n4, ControlLane, 0, 0);
    check(set == 21'b100, "lost escape path on the control lane");
    net.restore_link(n5, kz_pkg::PortYMinus);

    check_tree(net, near_tables, "example");
    void'(check_up_down(net, near_tables, "example"));
    check_regions(net, wide_tables, "example distance 2");
    check_detours(net, wide_tables, "example distance 2");
    $display("worked example: regions %04h and %04h, recovery path %s",
             region_set(net, near_tables), region_set(net, wide_tables),
             paths.size() > 0 ? paths[0] : "none");
  endtask

  // Legal sets at other hops
  task automatic test_legal_sets();
    kz_topology net = new(4, 4, 4);
    kz_firmware firmware = new(net);
    kz_fw_tables t;
    kz_route_model model;
    int node = net.node_id(1, 2, 3);
    int dest = net.node_id(3, 0, 3);
    bit [20:0] set;

    net.fail_link(net.node_id(1, 1, 1), kz_pkg::PortXPlus);
    t = firmware.compute();
    model = new(net, t);

    for (int lane = 0; lane < 3; lane++) begin
      set = model.legal_set(node, node, lane, 1, 1);
      check(set == (21'b1 << lane), $sformatf("ejection at the destination on lane %0d", lane));
    end

    // Outside a region: ties at k/2 in x and y, z at the destination coordinate
    set = model.legal_set(node, dest, AdaptiveLane, 0, 0);
    check(!t.in_region(node) && set == 21'h001248, $sformatf("minimal set %06h", set));

    // Escape by phase, control lane alike
    for (int phase_index = 0; phase_index < 2; phase_index++) begin
      bit phase = phase_index[0];
      bit [5:0] ports = t.down_mask(node, dest) | (phase ? 6'b0 : t.up_mask(node, dest));
      bit [20:0] expect_escape = '0;
      bit [20:0] expect_control = '0;
      for (int port = 1; port <= 6; port++)
        if (ports[port-1]) begin
          expect_escape[port*3+1] = 1;
          expect_control[port*3+2] = 1;
        end
      if (ports == 0) begin
        expect_escape = 21'b10;
        expect_control = 21'b100;
      end
      check(model.legal_set(node, dest, EscapeLane, phase, 0) == expect_escape,
            $sformatf("escape set in phase %0d", phase));
      check(model.legal_set(node, dest, ControlLane, phase, 1) == expect_control,
            $sformatf("control set in phase %0d", phase));
    end

    // Recovery adds the escape ports of phase 0
    set = model.legal_set(node, dest, AdaptiveLane, 1, 1);
    check(set == (21'h001248 | model.legal_set(node, dest, EscapeLane, 0, 0)),
          $sformatf("adaptive set with recovery %06h", set));

    // Links failed after the tables were built are masked
    net.fail_link(node, kz_pkg::PortXPlus);
    set = model.legal_set(node, dest, AdaptiveLane, 0, 0);
    check(set == 21'h001240, $sformatf("minimal set with X+ down %06h", set));

    // Region nodes use the detour mask; the reduced build ignores it
    begin
      int region_node = net.node_id(1, 1, 1);
      int target = net.node_id(2, 1, 1);
      check(t.in_region(region_node), "end node of the failed link in a region");
      set = model.legal_set(region_node, target, AdaptiveLane, 0, 0);
      check(set != 0 && (set & 21'h000008) == 0 && (set & ~21'h049248) == 0,
            $sformatf("detour set around the failed link %06h", set));
      model.detour_table = 0;
      set = model.legal_set(region_node, target, AdaptiveLane, 0, 0);
      check(set == 0, "reduced build keeps the minimal port, which is down");
    end
  endtask

  // BFS trees and up*/down* tables on both network sizes
  task automatic test_trees();
    int sizes[2] = '{1, 4};
    foreach (sizes[s]) begin
      for (int faults = 0; faults < 2; faults++) begin
        kz_topology net = new(4, 4, sizes[s]);
        kz_firmware firmware = new(net, 0, 2);
        kz_fw_tables t;
        string name = $sformatf("4x4x%0d no fault", sizes[s]);
        int diameter;
        if (faults > 0) begin
          name = $sformatf("4x4x%0d one failed link", sizes[s]);
          net.fail_link(net.node_id(2, 1, sizes[s] > 1 ? 1 : 0), kz_pkg::PortYPlus);
        end
        t = firmware.compute();
        check(t.root == 0, $sformatf("%s: root kept", name));
        check_tree(net, t, name);
        diameter = check_up_down(net, t, name);
        check(diameter >= (sizes[s] > 1 ? 6 : 4), $sformatf("%s: diameter %0d", name, diameter));
        check_regions(net, t, name);
        check_detours(net, t, name);
        walk_packets(net, t, 16, diameter, 400, name);
      end
    end
  endtask

  // Odd radices give links between nodes of one level, where the id decides
  task automatic test_odd_radix();
    kz_topology net = new(3, 3, 3);
    kz_firmware firmware = new(net, 0, 2);
    kz_fw_tables t;
    int diameter;
    int level_links = 0;

    t = firmware.compute();
    foreach (net.nodes[i])
      for (int port = 1; port <= 6; port++)
        if (t.level[net.nodes[i]] == t.level[net.neighbour(net.nodes[i], port)]) level_links++;
    check(level_links > 0, "3x3x3 has links within a level");
    check(t.is_down_link(net.node_id(0, 0, 1), kz_pkg::PortZPlus) &&
          !t.is_down_link(net.node_id(0, 0, 2), kz_pkg::PortZMinus),
          "link 100-200 goes up from the higher id");
    check_tree(net, t, "3x3x3 no fault");
    diameter = check_up_down(net, t, "3x3x3 no fault");
    walk_packets(net, t, 10, diameter, 400, "3x3x3 no fault");

    net.fail_link(net.node_id(1, 1, 1), kz_pkg::PortYMinus);
    net.fail_link(net.node_id(2, 0, 2), kz_pkg::PortXPlus);
    t = firmware.compute();
    check_tree(net, t, "3x3x3 two failed links");
    diameter = check_up_down(net, t, "3x3x3 two failed links");
    check_regions(net, t, "3x3x3 two failed links");
    check_detours(net, t, "3x3x3 two failed links");
    walk_packets(net, t, 10, diameter, 400, "3x3x3 two failed links");

    net = new(5, 3, 1);
    firmware = new(net, net.node_id(2, 1, 0), 1);
    net.fail_link(net.node_id(4, 2, 0), kz_pkg::PortXPlus);
    t = firmware.compute();
    check(t.root == net.node_id(2, 1, 0), "root away from node 0 kept");
    check_tree(net, t, "5x3x1 one failed link");
    diameter = check_up_down(net, t, "5x3x1 one failed link");
    check_regions(net, t, "5x3x1 one failed link");
    check_detours(net, t, "5x3x1 one failed link");
    walk_packets(net, t, 10, diameter, 400, "5x3x1 one failed link");

    // Here an all-down path is longer than the best route up first, so the
    // longest route that the tables allow is longer than the shortest
    net = new(5, 3, 1);
    firmware = new(net, 0, 1);
    net.fail_link('h010, kz_pkg::PortXMinus);
    net.fail_link('h003, kz_pkg::PortYMinus);
    net.fail_link('h011, kz_pkg::PortXMinus);
    net.fail_link('h011, kz_pkg::PortYMinus);
    t = firmware.compute();
    check_tree(net, t, "5x3x1 four failed links");
    diameter = check_up_down(net, t, "5x3x1 four failed links");
    check(uneven_pairs > 0, "a pair with up and down routes of two lengths");
    walk_packets(net, t, 10, diameter, 400, "5x3x1 four failed links");
  endtask

  // A fault next to the root moves it and rewrites the tables
  task automatic test_root_fault();
    kz_topology net = new(4, 4, 4);
    kz_firmware firmware = new(net, 0, 1);
    kz_fw_tables old_tables, new_tables, repaired;
    fake_regs regs = new();
    int changed = 0, total = 0, mismatches, diameter;
    int router = 'h013;

    old_tables = firmware.compute();
    net.fail_link(0, kz_pkg::PortXPlus);
    new_tables = firmware.compute();
    check(new_tables.root == net.node_id(2, 0, 0),
          $sformatf("new root %03h, expected the lowest untouched node 002", new_tables.root));
    check_tree(net, new_tables, "root fault");
    diameter = check_up_down(net, new_tables, "root fault");
    check_regions(net, new_tables, "root fault");
    check_detours(net, new_tables, "root fault");
    walk_packets(net, new_tables, 8, diameter, 400, "root fault");

    foreach (net.nodes[i])
      foreach (net.nodes[j]) begin
        total++;
        if (old_tables.entry(net.nodes[i], net.nodes[j]) !=
            new_tables.entry(net.nodes[i], net.nodes[j]))
          changed++;
      end
    $display("root fault: %0d of %0d entries change", changed, total);
    check(changed * 2 > total, "moving the root changes most entries");

    // A diff load on top of the old contents gives the new tables
    firmware.load_bank(router, regs, old_tables, 1, 1);
    check(firmware.entries_written == 64, "whole load writes every destination");
    firmware.load_bank(router, regs, new_tables, 1, 0, old_tables);
    begin
      int expected = 0;
      foreach (net.nodes[j])
        if (old_tables.entry(router, net.nodes[j]) != new_tables.entry(router, net.nodes[j]))
          expected++;
      check(firmware.entries_written == expected,
            $sformatf("diff wrote %0d entries, %0d differ", firmware.entries_written, expected));
    end
    firmware.check_bank(router, regs, new_tables, 1, mismatches);
    check(mismatches == 0, "diff load reads back as the new tables");

    // The moved root is kept once the link is back
    net.restore_link(0, kz_pkg::PortXPlus);
    repaired = firmware.compute();
    check(repaired.root == new_tables.root, "root kept after the repair");
  endtask

  // Two failed links whose distance-2 regions overlap
  task automatic test_overlap();
    kz_topology net = new(4, 4, 1);
    kz_firmware firmware = new(net, 0, 2);
    kz_fw_tables t;
    int diameter;

    net.fail_link(fig(net, 5), kz_pkg::PortXMinus);
    net.fail_link(fig(net, 6), kz_pkg::PortXPlus);
    t = firmware.compute();
    check(region_set(net, t) == 16'h0FFF,
          $sformatf("overlapping regions %04h, expected 0FFF", region_set(net, t)));
    check(fig_set(net, fig(net, 5), t.detour_mask(fig(net, 5), fig(net, 7))) == 16'h0202,
          "node 5 to 7 sidesteps through 1 or 9");
    check(fig_set(net, fig(net, 6), t.detour_mask(fig(net, 6), fig(net, 4))) == 16'h0404,
          "node 6 to 4 sidesteps through 2 or A");
    check_tree(net, t, "overlap 4x4x1");
    diameter = check_up_down(net, t, "overlap 4x4x1");
    check_regions(net, t, "overlap 4x4x1");
    check_detours(net, t, "overlap 4x4x1");
    walk_packets(net, t, 12, diameter, 1000, "overlap 4x4x1");

    net = new(4, 4, 4);
    firmware = new(net, 0, 2);
    net.fail_link(net.node_id(1, 1, 1), kz_pkg::PortZPlus);
    net.fail_link(net.node_id(1, 2, 2), kz_pkg::PortXPlus);
    net.fail_node(net.node_id(3, 3, 3));
    t = firmware.compute();
    check(!t.in_tree(net.node_id(3, 3, 3)), "dead node outside the tree");
    check(t.in_region(net.node_id(1, 2, 1)), "node between both faults in the region");
    check_tree(net, t, "overlap 4x4x4");
    diameter = check_up_down(net, t, "overlap 4x4x4");
    check_regions(net, t, "overlap 4x4x4");
    check_detours(net, t, "overlap 4x4x4");
    walk_packets(net, t, 12, diameter, 1000, "overlap 4x4x4");
  endtask

  // Register programming of one router
  task automatic test_programming();
    kz_topology net = new(4, 5, 4);
    kz_firmware firmware = new(net, 0, 2);
    kz_fw_tables t;
    fake_regs regs = new();
    int node = net.node_id(1, 1, 0);
    int last_word = net.node_id(3, 4, 3) >> 5;
    int mismatches;

    net.fail_link(node, kz_pkg::PortXMinus);
    net.fail_node(net.node_id(2, 3, 1));
    net.fail_node(net.node_id(3, 4, 3));
    t = firmware.compute();

    firmware.configure(node, regs, 300, 40);
    check(regs.node_reg == 12'h011 && regs.radix_reg == 32'h0004_0504 &&
          regs.threshold_reg == 300 && regs.budget_reg == 40 && !regs.enable_reg,
          $sformatf("configuration registers, radix %08h", regs.radix_reg));

    // Whole load into bank 1
    firmware.load_bank(node, regs, t, 1, 1);
    check(firmware.entries_written == 80, "whole load count");
    foreach (net.nodes[j]) begin
      int dest = net.nodes[j];
      check(regs.stored(1, dest) == t.entry(node, dest),
            $sformatf("bank 1 entry %03h is %05h, expected %05h", dest, regs.stored(1, dest),
                      t.entry(node, dest)));
    end
    check(regs.table_mem.size() == 80, "no entry outside the network written");
    check(regs.stored(1, net.node_id(1, 2, 0)) == {t.detour_mask(node, net.node_id(1, 2, 0)),
                                                   t.up_mask(node, net.node_id(1, 2, 0)),
                                                   t.down_mask(node, net.node_id(1, 2, 0))},
          "entry layout detour, up, down");
    check(t.detour_mask(node, net.node_id(0, 1, 0)) != 0 &&
          !t.detour_mask(node, net.node_id(0, 1, 0))[kz_pkg::PortXMinus-1],
          "region entry detours around the failed port");

    // Arm and commit are refused until the router is enabled
    firmware.enable(node, regs);
    check(regs.enable_reg, "enable");
    firmware.arm_commit(node, regs, 1, 3, t.in_region(node));
    check(regs.state[1] == kz_pkg::BankCurrent && regs.epoch[1] == 3 && regs.region[1] == 1 &&
          regs.state[0] == kz_pkg::BankFree, "bank 1 current with epoch 3 and the region flag");

    // Bitmap: dead existing nodes only
    firmware.write_bitmap(node, regs);
    for (int word = 0; word < 128; word++)
      for (int i = 0; i < 32; i++) begin
        int id = word * 32 + i;
        bit expect_dead = word <= last_word && net.exists(id) && !net.alive(id);
        check(regs.bitmap[word][i] == expect_dead, $sformatf("bitmap bit of %03h", id));
      end
    check(regs.bitmap[net.node_id(3, 4, 3) >> 5] != 0, "last dead node word written");

    // Reduced build into bank 0: detour bits are never written
    firmware.detour_table = 0;
    firmware.load_bank(node, regs, t, 0, 1);
    check(regs.stored(0, net.node_id(0, 1, 0)) ==
          {6'b0, t.up_mask(node, net.node_id(0, 1, 0)), t.down_mask(node, net.node_id(0, 1, 0))},
          "reduced build entry");
    firmware.check_bank(node, regs, t, 0, mismatches);
    check(mismatches == 0, "reduced build read-back");
    firmware.detour_table = 1;
    firmware.arm(node, regs, 0, 4, 0);
    firmware.commit(node, regs, 0, 4, 0);
    check(regs.state[0] == kz_pkg::BankCurrent && regs.epoch[0] == 4 && regs.region[0] == 0 &&
          regs.state[1] == kz_pkg::BankDraining, "second commit leaves bank 1 draining");

    check(firmware.apb_errors == 0, "no PSLVERR");
    $display("programming: %0d register writes", regs.writes);
  endtask

  // A region router whose minimal ports are all cut off and which has no
  // sidestep falls back to the shortest live paths
  task automatic test_detour_fallback();
    kz_topology net = new(4, 4, 1);
    kz_firmware firmware = new(net, 0, 1);
    kz_fw_tables t;
    int node = net.node_id(1, 1, 0);
    int dest = net.node_id(2, 2, 0);

    net.fail_link(node, kz_pkg::PortXPlus);
    net.fail_link(node, kz_pkg::PortYPlus);
    t = firmware.compute();
    check(t.detour_mask(node, dest) == 6'b001010,
          $sformatf("fallback detour %02h, expected X- and Y-", t.detour_mask(node, dest)));
    check_detours(net, t, "fallback");
  endtask


  // Routers of a small network on register models, epoch 1 current in bank 0
  task automatic bring_up_fakes(kz_topology net, kz_firmware firmware, fake_log log,
                                ref fake_regs regs[int], output kz_fw_tables t);
    t = firmware.compute();
    foreach (net.nodes[i]) begin
      int node = net.nodes[i];
      regs[node] = new(log, node);
      firmware.configure(node, regs[node], 128, 64);
      firmware.load_bank(node, regs[node], t, 0, 1);
      firmware.enable(node, regs[node]);
      firmware.arm_commit(node, regs[node], 0, 1, t.in_region(node));
    end
    firmware.adopt(t, 1);
  endtask

  function automatic int first_of(fake_log log, string what);
    foreach (log.entries[i]) if (log.entries[i].substr(log.entries[i].len() - what.len(), log.entries[i].len() - 1) == what) return i;
    return -1;
  endfunction

  function automatic int last_of(fake_log log, string what);
    int found = -1;
    foreach (log.entries[i]) if (log.entries[i].substr(log.entries[i].len() - what.len(), log.entries[i].len() - 1) == what) found = i;
    return found;
  endfunction

  // One change by the protocol, then a second one that diffs against the other bank's shadow
  task automatic test_epoch_change();
    kz_topology net = new(3, 2, 1);
    kz_firmware firmware = new(net, 0, 1);
    fake_log log = new();
    fake_regs regs[int];
    kz_fw_tables t, next;

    bring_up_fakes(net, firmware, log, regs, t);
    log.entries.delete();
    net.fail_link(net.node_id(1, 0, 0), kz_pkg::PortXPlus);
    next = firmware.compute();
    firmware.change(next);
    check(last_of(log, "arm") < first_of(log, "commit"), "every arm before the first commit");
    check(last_of(log, "commit") < first_of(log, "drain 0"), "every commit before the drain check");
    check(last_of(log, "drain 0") < first_of(log, "retire"), "the drain check before the first retire");
    foreach (regs[node]) begin
      check(regs[node].drain_reads == 2, $sformatf("router %03h: %0d drain reads, one per pass", node,
                                                  regs[node].drain_reads));
      check(regs[node].state[1] == kz_pkg::BankCurrent && regs[node].epoch[1] == 2 &&
            regs[node].state[0] == kz_pkg::BankFree,
            $sformatf("router %03h: bank 1 current with epoch 2, bank 0 free", node));
      check(regs[node].region[1] == next.in_region(node), $sformatf("router %03h region flag", node));
    end
    check(firmware.epoch == 2 && firmware.current == next && !firmware.busy, "firmware at epoch 2");
    check(firmware.protocol_errors == 0 && firmware.apb_errors == 0, "change without errors");

    // Back to the first tables in bank 0, whose shadow holds exactly them
    net.restore_link(net.node_id(1, 0, 0), kz_pkg::PortXPlus);
    firmware.change(firmware.compute());
    check(firmware.change_entries == 0,
          $sformatf("diff against bank 0's shadow wrote %0d entries", firmware.change_entries));
    foreach (regs[node])
      check(regs[node].state[0] == kz_pkg::BankCurrent && regs[node].epoch[0] == 3,
            $sformatf("router %03h: bank 0 current with epoch 3", node));
    check(firmware.protocol_errors == 0 && firmware.apb_errors == 0, "second change without errors");
  endtask

  // A count that stays up, and an event counter that moves between the passes, repeat the check
  task automatic test_drain_retry();
    kz_topology net = new(3, 2, 1);
    kz_firmware firmware = new(net, 0, 1);
    fake_log log = new();
    fake_regs regs[int];
    test_hooks hooks = new();
    kz_fw_tables t;
    int busy_node = net.node_id(2, 1, 0);

    bring_up_fakes(net, firmware, log, regs, t);
    firmware.drain_retry_gap = 1;
    regs[busy_node].resident_script[0] = '{1, 2};
    hooks.target = regs[net.node_id(1, 1, 0)];
    hooks.bumps = 1;
    firmware.hooks = hooks;
    firmware.change(firmware.compute());
    check(firmware.drain_checks_failed == 3,
          $sformatf("%0d failed drain checks, expected two counts and one moved counter",
                    firmware.drain_checks_failed));
    check(regs[busy_node].state[0] == kz_pkg::BankFree, "retired once the count read zero");
    check(firmware.protocol_errors == 0, "drain retries without errors");
  endtask

  // A router reset before its arm is left out, distrusted and rejoined whole
  task automatic test_refused_arm();
    kz_topology net = new(3, 2, 1);
    kz_firmware firmware = new(net, 0, 1);
    fake_log log = new();
    fake_regs regs[int];
    test_hooks hooks = new();
    kz_fw_tables t;
    int victim = net.node_id(1, 1, 0);
    kz_fw_router r;

    bring_up_fakes(net, firmware, log, regs, t);
    firmware.change(firmware.compute());
    hooks.target = regs[victim];
    hooks.reset_node = victim;
    firmware.hooks = hooks;
    log.entries.delete();
    firmware.change(firmware.compute());
    r = firmware.routers[victim];
    check(r.excluded && r.shadow[0] == null && r.shadow[1] == null && r.resets_learned == 1,
          "refused arm: router left out with both shadows unknown");
    check(firmware.rejoin_pending.size() == 1 && firmware.rejoin_pending[0] == victim,
          "refused arm: rejoin pending");
    foreach (log.entries[i])
      check(log.entries[i] != $sformatf("%0d retire", victim) &&
            log.entries[i] != $sformatf("%0d commit", victim), "nothing after the refused arm");
    foreach (regs[node])
      if (node != victim)
        check(regs[node].state[0] == kz_pkg::BankCurrent && regs[node].epoch[0] == 3,
              $sformatf("router %03h changed without the reset one", node));

    hooks.reset_node = -1;
    firmware.probe_disabled_arm = 1;
    firmware.rejoin_all_entries = 1;
    void'(firmware.rejoin_pending.pop_front());
    firmware.rejoin(victim, 128, 64);
    check(firmware.disabled_arms_refused == 1, "rejoin: arm refused before the enable");
    check(regs[victim].enable_reg && regs[victim].state[0] == kz_pkg::BankCurrent &&
          regs[victim].epoch[0] == 3 && !r.excluded, "rejoin: bank 0 current with epoch 3");
    check(r.last_load_entries == 4096 && regs[victim].table_mem.size() >= 4096, "rejoin writes every entry");
    firmware.change(firmware.compute());
    check(r.last_load_entries == net.nodes.size(), "first change after the rejoin loads bank 1 whole");
    check(regs[victim].state[1] == kz_pkg::BankCurrent && regs[victim].epoch[1] == 4,
          "rejoined router takes part in the next change");
  endtask

  // A router whose links are all reported down and that stays in reset is dead: it leaves the
  // tables, the others get it in their bitmap before the arm, and the change is recorded
  task automatic test_death();
    kz_topology net = new(3, 2, 1);
    kz_firmware firmware = new(net, 0, 1);
    fake_log log = new();
    fake_regs regs[int];
    kz_fw_tables t, next;
    int home = net.node_id(0, 0, 0), victim = net.node_id(2, 1, 0);
    int victim_writes;

    bring_up_fakes(net, firmware, log, regs, t);
    firmware.start_learning();
    firmware.death_wait = 64;
    regs[victim].held = 1;
    victim_writes = regs[victim].writes;
    for (int port = 1; port <= 6; port++) begin
      int peer = net.neighbour(victim, port);
      kz_pkg::kz_header_t header = '0;
      bit [127:0] flit = '0;
      if (peer < 0) continue;
      header.dest = kz_pkg::node_t'(home);
      header.src = kz_pkg::node_t'(peer);
      header.control = 1;
      flit[47:0] = header;
      flit[51:48] = kz_pkg::ReportLinkDown;
      flit[54:52] = 3'(kz_topology::opposite(port));
      flit[66:55] = 12'(peer);
      regs[peer].sending[kz_topology::opposite(port)-1] = 0;
      regs[home].rx.push_back(flit);
    end
    firmware.service_mailbox(home);
    check(firmware.view.live_mask(victim) == '0, "every link of the victim learned down");
    firmware.probe_routers();
    check(firmware.rejoin_pending.size() == 1 && firmware.rejoin_pending[0] == victim,
          "router in reset found by the probe");
    void'(firmware.rejoin_pending.pop_front());
    firmware.rejoin(victim, 128, 64);
    check(firmware.routers[victim].dead && firmware.deaths_learned == 1 && !firmware.view.alive(victim) &&
          firmware.pending_faults, "router that stays in reset taken as dead");

    next = firmware.compute();
    check(!next.in_tree(victim), "dead router out of the tree");
    firmware.change(next, "fault");
    check(regs[victim].writes == victim_writes, "nothing written to the dead router");
    foreach (regs[node]) begin
      if (node == victim) continue;
      check(regs[node].bitmap[victim >> 5][victim & 31] && regs[node].state[1] == kz_pkg::BankCurrent &&
            regs[node].epoch[1] == 2, $sformatf("router %03h: bitmap marks the victim, epoch 2 current", node));
    end
    check(firmware.history.size() == 1 && firmware.history[0].reason == "fault" &&
          firmware.history[0].members == 5 && firmware.history[0].retired &&
          firmware.history[0].old_epoch == 1 && firmware.history[0].new_epoch == 2,
          "change recorded with its five routers");
    check(firmware.history[0].last_commit_cycle >= firmware.history[0].start_cycle &&
          firmware.history[0].last_retire_cycle > firmware.history[0].last_commit_cycle,
          "commit before retire in the record");
    check(firmware.protocol_errors == 0 && firmware.apb_errors == 0, "death handled without errors");
  endtask

  // Fault reports are learned, other messages forwarded routed or hop by hop
  task automatic test_mailbox();
    kz_topology net = new(3, 2, 1);
    kz_firmware firmware = new(net, 0, 1);
    fake_log log = new();
    fake_regs regs[int];
    kz_fw_tables t;
    kz_pkg::kz_header_t header;
    bit [127:0] flit;
    int home = net.node_id(0, 0, 0), reporter = net.node_id(1, 0, 0), far_node = net.node_id(2, 1, 0);
    int port;

    bring_up_fakes(net, firmware, log, regs, t);
    firmware.start_learning();

    // Link-down report from the reporter's X+ port
    header = '0;
    header.dest = kz_pkg::node_t'(home);
    header.src = kz_pkg::node_t'(reporter);
    header.control = 1;
    flit = '0;
    flit[47:0] = header;
    flit[51:48] = kz_pkg::ReportLinkDown;
    flit[54:52] = 3'(kz_pkg::PortXPlus);
    flit[66:55] = 12'(reporter);
    regs[reporter].sending[kz_pkg::PortXPlus-1] = 0;
    regs[home].rx.push_back(flit);
    firmware.service_mailbox(home);
    check(regs[home].rx.size() == 0, "report popped");
    check(!firmware.view.link_ok(reporter, kz_pkg::PortXPlus) && firmware.pending_faults &&
          firmware.reports_seen == 1, "link-down report learned");

    // A late link-up report of the same port, while LINK_STATUS shows it down, changes nothing
    flit[51:48] = kz_pkg::ReportLinkUp;
    firmware.pending_faults = 0;
    regs[home].rx.push_back(flit);
    firmware.service_mailbox(home);
    check(!firmware.view.link_ok(reporter, kz_pkg::PortXPlus) && !firmware.pending_faults &&
          firmware.stale_reports == 1, "stale link-up report not believed");
    flit[51:48] = kz_pkg::ReportLinkDown;
    begin
      kz_fw_tables learned = firmware.compute();
      foreach (net.nodes[j])
        check(!learned.up_mask(reporter, net.nodes[j])[kz_pkg::PortXPlus-1] &&
              !learned.down_mask(reporter, net.nodes[j])[kz_pkg::PortXPlus-1],
              $sformatf("tables toward %03h leave out the reported link", net.nodes[j]));
    end

    // A routed message for another node is sent on routed, with the same payload
    header.dest = kz_pkg::node_t'(far_node);
    flit[47:0] = header;
    flit[127:48] = {kz_fw_message::test_payload(7, reporter)};
    regs[reporter].rx.push_back(flit);
    firmware.service_mailbox(reporter);
    firmware.flush_tx(reporter);
    check(regs[reporter].tx_sent.size() == 1 && regs[reporter].tx_sent[0] == 32'(far_node) &&
          regs[reporter].tx_payload[0] == flit[127:48], "routed message forwarded routed");

    // An ejected one goes hop by hop over links firmware believes are up
    header.eject_cause = kz_pkg::EjectLostPath;
    flit[47:0] = header;
    regs[reporter].rx.push_back(flit);
    firmware.service_mailbox(reporter);
    firmware.flush_tx(reporter);
    port = firmware.next_port(reporter, far_node);
    check(port != 0 && port != kz_pkg::PortXPlus, "next hop avoids the reported link");
    check(regs[reporter].tx_sent.size() == 2 &&
          regs[reporter].tx_sent[1] == 32'((1 << 16) | (port << 12) | far_node),
          $sformatf("ejected message forwarded to the neighbour on port %0d, command %08h", port,
                    regs[reporter].tx_sent.size() > 1 ? regs[reporter].tx_sent[1] : 0));

    // A message for this node ends in the inbox
    header.dest = kz_pkg::node_t'(far_node);
    header.eject_cause = kz_pkg::EjectNone;
    flit[47:0] = header;
    regs[far_node].rx.push_back(flit);
    firmware.service_mailbox(far_node);
    check(firmware.inbox.size() == 3 && firmware.inbox[2].serial() == 7 &&
          firmware.inbox[2].origin() == reporter && firmware.inbox[2].node == far_node,
          "message delivered with its serial and origin");
    check(regs[far_node].tx_sent.size() == 0, "nothing forwarded from the destination");
  endtask

  initial begin
    test_topology();
    test_worked_example();
    test_legal_sets();
    test_trees();
    test_odd_radix();
    test_root_fault();
    test_overlap();
    test_programming();
    test_detour_fallback();
    test_epoch_change();
    test_drain_retry();
    test_refused_arm();
    test_mailbox();
    test_death();
    $display("%0d checks, %0d failures", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
