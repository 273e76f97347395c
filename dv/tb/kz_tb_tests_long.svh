// Long network runs: faults one after another, each learned by firmware from the fault reports

class kz_tb_tests_long extends kz_tb_tests_epoch;
  // Faults and change requests of the run, with the cycle each was made
  string event_kind[$];
  int unsigned event_cycle[$];

  function new(kz_tb_env env);
    super.new(env);
  endfunction

  task run_long(string name, output bit found);
    this.name = name;
    found = 1;
    case (name)
      "fault_sequence": fault_sequence();
      "fault_target": fault_target();
      default: found = 0;
    endcase
  endtask

  // Setup
  function void draw_drop_skews();
    foreach (env.topo.nodes[i])
      for (int port = 1; port <= kz_pkg::NumNetPorts; port++)
        env.net.drop_skew[env.link_end(i, port)] = $urandom_range(8, 0);
  endfunction

  function void note_event(string kind);
    event_kind.push_back(kind);
    event_cycle.push_back(env.net.cycle);
  endfunction

  // Every live node reachable from the firmware's node over live links
  function bit connected(kz_topology net);
    bit seen[int];
    int pending[$];
    pending.push_back(fw.firmware_node);
    seen[fw.firmware_node] = 1;
    while (pending.size() > 0) begin
      int node = pending.pop_front();
      for (int port = 1; port <= kz_pkg::NumNetPorts; port++) begin
        int next = net.neighbour(node, port);
        if (!net.link_ok(node, port) || seen.exists(next)) continue;
        seen[next] = 1;
        pending.push_back(next);
      end
    end
    foreach (net.nodes[i]) if (net.alive(net.nodes[i]) && !seen.exists(net.nodes[i])) return 0;
    return 1;
  endfunction

  // A live link whose failure leaves the network in one piece
  function bit pick_link(output int node, output int port);
    for (int attempt = 0; attempt < 200; attempt++) begin
      kz_topology trial = env.topo.copy();
      node = env.topo.nodes[$urandom_range(env.count - 1)];
      port = $urandom_range(kz_pkg::NumNetPorts, 1);
      if (!env.topo.link_ok(node, port)) continue;
      trial.fail_link(node, port);
      if (connected(trial)) return 1;
    end
    return 0;
  endfunction

  // Never the firmware's node, which is also the first root, nor an end of the link given
  function bit pick_victim(output int node, input int link_node = -1, input int link_port = 0);
    int far_end = link_node >= 0 ? env.topo.neighbour(link_node, link_port) : -1;
    for (int attempt = 0; attempt < 200; attempt++) begin
      kz_topology trial = env.topo.copy();
      node = env.topo.nodes[$urandom_range(env.count - 1)];
      if (node == fw.firmware_node || !env.topo.alive(node) || node == link_node || node == far_end)
        continue;
      trial.fail_node(node);
      if (connected(trial)) return 1;
    end
    return 0;
  endfunction

  // The node's router is held in reset for good, and what its user had not sent is gone
  task kill_node(int node);
    int index = env.index(node);
    kz_tb_pkg::node_vif[index].rst_n <= 1'b0;
    env.after_pins();
    scoreboard.node_died(node);
    env.topo.fail_node(node);
    env.wait_cycles(1);
    if (env.ingress[index].current != null)
      env.ingress[index].queue.push_front(env.ingress[index].current);
    env.ingress[index].current = null;
    foreach (env.ingress[index].reinject_store[k]) env.ingress[index].queue.push_back(env.ingress[index].reinject_store[k]);
    env.ingress[index].reinject_store.delete();
    foreach (env.ingress[index].queue[k])
      if (env.ingress[index].queue[k].state == PacketQueued) begin
        env.ingress[index].queue[k].state = PacketLost;
        scoreboard.packets.delete(env.ingress[index].queue[k].id);
      end
    env.ingress[index].queue.delete();
    $display("cycle %0d: node %03h dies", env.net.cycle, node);
  endtask

  // Until firmware has taken every fault in and its tables match the network
  task wait_learned(int unsigned limit);
    int unsigned waited = 0, quiet = 0;
    while (waited < limit && quiet < 100 && !fw.stop) begin
      env.wait_cycles(20);
      waited += 20;
      if (fw.settled() && view_matches()) quiet += 20;
      else quiet = 0;
    end
    if (quiet < 100)
      kz_tb_pkg::tb_error($sformatf("firmware has not taken the fault in after %0d cycles: busy %0b rejoining %0b faults pending %0b links learned %0b",
                                    limit, fw.busy, fw.rejoining, fw.pending_faults, view_matches()));
  endtask

  // One change with no fault behind it
  task refresh(int unsigned limit);
    int done_before = fw.changes_done;
    int unsigned waited = 0;
    note_event("refresh");
    fw.refresh_pending = 1;
    while (fw.changes_done == done_before && waited < limit && !fw.stop) begin
      env.wait_cycles(16);
      waited += 16;
    end
    if (fw.changes_done == done_before)
      kz_tb_pkg::tb_error($sformatf("firmware did not run the requested change in %0d cycles", limit));
  endtask

  // Last fault or request at or before the cycle
  function int event_before(int unsigned cycle);
    int found = -1;
    foreach (event_cycle[k]) if (event_cycle[k] <= cycle) found = k;
    return found;
  endfunction

  // Per change: cycles from its fault, or from its own start when none caused it, to the last
  // commit and to the last retire
  function void report_changes(string test, output int unsigned longest_commit,
                               output int unsigned longest_retire, output int wraps);
    longest_commit = 0;
    longest_retire = 0;
    wraps = 0;
    foreach (fw.history[k]) begin
      kz_fw_change_record change = fw.history[k];
      int cause = event_before(change.start_cycle);
      string kind = cause >= 0 ? event_kind[cause] : "none";
      int unsigned from = change.start_cycle;
      if (change.reason == "fault" && cause >= 0 && kind != "refresh") from = event_cycle[cause];
      else kind = change.reason;
      if (change.new_epoch < change.old_epoch) wraps++;
      if (change.last_commit_cycle - from > longest_commit) longest_commit = change.last_commit_cycle - from;
      if (change.last_retire_cycle - from > longest_retire) longest_retire = change.last_retire_cycle - from;
      $display("RESULT %s change %0d epoch %0d to %0d cause %s from_cycle %0d to_last_commit %0d to_retire %0d routers %0d entries %0d failed_checks %0d",
               test, k + 1, change.old_epoch, change.new_epoch, kind, from,
               change.last_commit_cycle - from, change.last_retire_cycle - from, change.members,
               change.entries, change.failed_checks);
      if (!change.retired)
        kz_tb_pkg::tb_error($sformatf("%s: change %0d to epoch %0d never retired its old bank", test,
                                      k + 1, change.new_epoch));
    end
  endfunction

  // Every live router has the firmware's epoch current, in the bank firmware believes
  task check_current_banks();
    foreach (env.topo.nodes[i]) begin
      int node = env.topo.nodes[i];
      kz_fw_router r = fw.routers[node];
      bit [31:0] status;
      if (!env.topo.alive(node)) continue;
      if (r.excluded || r.current_bank < 0) begin
        kz_tb_pkg::tb_error($sformatf("node %03h: left out of the epochs at the end", node));
        continue;
      end
      read_reg(node, kz_pkg::RegBankStatus, status);
      if (fw.status_state(status, r.current_bank) != kz_pkg::BankCurrent ||
          fw.status_epoch(status, r.current_bank) != 4'(fw.epoch) ||
          fw.status_state(status, r.current_bank ^ 1) != kz_pkg::BankFree)
        kz_tb_pkg::tb_error($sformatf("node %03h: BANK_STATUS %08h, expected bank %0d current with epoch %0d and the other free",
                                      node, status, r.current_bank, fw.epoch));
    end
  endtask

  // The faults of a long job, one after another under uniform random traffic, each learned and
  // handled by firmware, with changes that no fault asked for in between until the epoch number
  // has wrapped
  task fault_sequence();
    int changes = plusarg("changes", 17);
    int links = plusarg("links", 3);
    int gap = plusarg("gap", 60);
    int unsigned limit = plusarg("settle_limit", 20000);
    string plan[$];
    int failed_node[$];
    int failed_port[$];
    int victim = -1;
    int unsigned longest_commit, longest_retire;
    int wraps;

    // Link failures, the node death third, the first link back after it, and the rest
    for (int k = 0; k < links; k++) begin
      if (k == 2) plan.push_back("node_death");
      if (k == 3) plan.push_back("link_up");
      plan.push_back("link_down");
    end
    if (links < 3) plan.push_back("node_death");
    if (links < 4) plan.push_back("link_up");

    draw_drop_skews();
    start_epoch();
    traffic(plusarg("load", 300), 90, 10);
    env.wait_cycles(plusarg("warmup", 300));

    foreach (plan[step]) begin
      int target = ((step + 1) * changes + plan.size() - 1) / plan.size();
      int node, port;
      case (plan[step])
        "link_down": begin
          if (!pick_link(node, port)) begin
            kz_tb_pkg::tb_error("fault_sequence: no link left to fail without splitting the network");
            continue;
          end
          note_event("link_down");
          fail_link(node, port);
          failed_node.push_back(node);
          failed_port.push_back(port);
        end
        "node_death": begin
          if (!pick_victim(victim, failed_node.size() > 0 ? failed_node[0] : -1,
                           failed_port.size() > 0 ? failed_port[0] : 0)) begin
            kz_tb_pkg::tb_error("fault_sequence: no node can die without splitting the network");
            continue;
          end
          note_event("node_death");
          kill_node(victim);
        end
        "link_up": begin
          if (failed_node.size() == 0) continue;
          note_event("link_up");
          restore_link(failed_node[0], failed_port[0]);
        end
        default: ;
      endcase
      wait_learned(limit);
      env.wait_cycles(gap);

      // Changes without a fault until this step's share of the run is done
      while (fw.changes_done < target && !fw.stop) begin
        refresh(limit);
        env.wait_cycles(gap);
      end
    end

    finish_epoch(20000, 1);
    check_current_banks();
    report_changes("fault_sequence", longest_commit, longest_retire, wraps);
    $display("RESULT fault_sequence changes %0d epoch_wraps %0d final_epoch %0d dead_learned %0d longest_to_last_commit %0d longest_to_retire %0d delivered %0d ejected %0d truncated %0d drained %0d dead %0d lost_in_resets %0d",
             fw.changes_done, wraps, fw.epoch, fw.deaths_learned, longest_commit, longest_retire,
             scoreboard.delivered, scoreboard.ejected, scoreboard.truncations, scoreboard.drains,
             scoreboard.dead_drops + scoreboard.dead_losses, scoreboard.reset_losses);
    if (fw.changes_done <= 16 || wraps == 0)
      kz_tb_pkg::tb_error($sformatf("fault_sequence: %0d changes and %0d wraps of the epoch number, expected more than 16 and a wrap",
                                    fw.changes_done, wraps));
    if (victim >= 0 && (fw.deaths_learned != 1 || fw.view.alive(victim) || !fw.routers[victim].dead))
      kz_tb_pkg::tb_error($sformatf("fault_sequence: firmware did not learn the death of %03h", victim));
    if (failed_node.size() > 0 && !fw.view.link_ok(failed_node[0], failed_port[0]))
      kz_tb_pkg::tb_error("fault_sequence: the link that came back is still out of the tables");
    if (!view_matches()) kz_tb_pkg::tb_error("fault_sequence: firmware's links differ from the network's");
  endtask

  // The specification's target run: uniform random traffic, one link failing (or one node
  // dying) at a cycle drawn from the seed, learned from the fault reports, and a new epoch
  // under traffic
  task fault_target();
    int cycles = plusarg("cycles", 6000);
    bit death = plusarg("dead_node", 0) != 0;
    int unsigned fault_cycle;
    int node, port;
    int unsigned longest_commit, longest_retire;
    int wraps;
    draw_drop_skews();
    start_epoch();
    traffic(plusarg("load", 300), 90, 10);
    env.wait_cycles($urandom_range(cycles / 2, 300));

    fault_cycle = env.net.cycle;
    if (death) begin
      if (!pick_victim(node)) begin
        kz_tb_pkg::tb_error("fault_target: no node can die without splitting the network");
        return;
      end
      note_event("node_death");
      kill_node(node);
    end else begin
      if (!pick_link(node, port)) begin
        kz_tb_pkg::tb_error("fault_target: no link can fail without splitting the network");
        return;
      end
      note_event("link_down");
      fail_link(node, port);
    end
    wait_learned(plusarg("settle_limit", 20000));
    if (env.net.cycle < cycles) env.wait_cycles(cycles - env.net.cycle);
    finish_epoch(20000, 1);
    check_current_banks();
    report_changes("fault_target", longest_commit, longest_retire, wraps);
    $display("RESULT fault_target %0s at cycle %0d delivered %0d ejected %0d truncated %0d drained %0d dead %0d changes %0d to_last_commit %0d to_retire %0d",
             death ? "node death" : "link failure", fault_cycle, scoreboard.delivered,
             scoreboard.ejected, scoreboard.truncations, scoreboard.drains,
             scoreboard.dead_drops + scoreboard.dead_losses, fw.changes_done, longest_commit,
             longest_retire);
    if (fw.changes_done == 0) kz_tb_pkg::tb_error("fault_target: firmware made no change");
    if (death && fw.deaths_learned != 1)
      kz_tb_pkg::tb_error($sformatf("fault_target: firmware learned %0d deaths", fw.deaths_learned));
  endtask
endclass
