// Network tests of epoch changes, control messages and the local interface

// Heads on the links and firmware test messages, for the checks of single tests
class kz_tb_epoch_monitor extends kz_tb_hop_observer;
  kz_tb_env env;
  kz_tb_scoreboard sb;
  kz_topology topo;

  // Escape heads that left a router, for directed checks
  int watch_node = -1;
  int unsigned watch_from;
  int unsigned watch_until;
  int unsigned watch_departures;
  int watch_stamps[$];

  // Control messages on the links
  int unsigned control_flits;
  bit trace_control;
  int unsigned control_cycles[int][$];

  // Test messages sent by firmware, by serial number
  int unsigned next_serial = 1;
  int message_origin[int unsigned];
  int message_dest[int unsigned];
  int unsigned message_sent[int unsigned];
  int unsigned message_arrived[int unsigned];
  int unsigned messages_delivered;
  int unsigned reports_delivered;

  // Head time per hop, from arrival on a link to departure, while measuring
  bit measuring;
  int unsigned longest_hop;
  string longest_hop_text;

  function new(kz_tb_env env);
    this.env = env;
    sb = env.scoreboard;
    topo = env.topo;
  endfunction

  function void error(string text);
    kz_tb_pkg::tb_error(text);
  endfunction

  virtual function void on_hop(int node, int link_end, kz_pkg::kz_flit_t flit,
                               kz_tb_packet packet, int unsigned cycle);
    kz_pkg::kz_header_t header = kz_pkg::header_of(flit.data);
    if (flit.lane == kz_pkg::LaneControl) begin
      control_flits++;
      if (trace_control) control_cycles[link_end].push_back(cycle);
      if (watch_node == node && cycle >= watch_from && cycle < watch_until) watch_departures++;
      return;
    end
    if (packet == null) return;
    if (watch_node == node && flit.lane != kz_pkg::LaneAdaptive) begin
      watch_stamps.push_back(int'(header.epoch));
      if (cycle >= watch_from && cycle < watch_until) watch_departures++;
    end
    if (measuring && packet.by_link && cycle - packet.arrive_cycle > longest_hop) begin
      longest_hop = cycle - packet.arrive_cycle;
      longest_hop_text = $sformatf("%s at %03h, cycle %0d", packet.describe(), node, cycle);
    end
  endfunction

  // Test messages
  function int unsigned expect_message(int origin, int dest, int unsigned cycle);
    int unsigned serial = next_serial++;
    message_origin[serial] = origin;
    message_dest[serial] = dest;
    message_sent[serial] = cycle;
    return serial;
  endfunction

  function void on_message(kz_fw_message message);
    kz_pkg::kz_header_t header = message.header();
    if (message.kind() inside {kz_pkg::ReportLinkDown, kz_pkg::ReportLinkUp}) begin
      reports_delivered++;
      if (message.node != env.firmware.firmware_node)
        error($sformatf("fault report delivered at %03h: %s", message.node, message.describe()));
      return;
    end
    if (message.kind() != kz_fw_message::KindTest) begin
      error($sformatf("unknown %s", message.describe()));
      return;
    end
    if (!message_dest.exists(message.serial())) begin
      error($sformatf("message %0d was never sent: %s", message.serial(), message.describe()));
      return;
    end
    if (message_arrived.exists(message.serial())) begin
      error($sformatf("message %0d delivered twice: %s", message.serial(), message.describe()));
      return;
    end
    if (message.node != message_dest[message.serial()] ||
        message.origin() != message_origin[message.serial()])
      error($sformatf("message %0d from %03h to %03h: %s", message.serial(),
                      message_origin[message.serial()], message_dest[message.serial()],
                      message.describe()));
    message_arrived[message.serial()] = message.cycle;
    messages_delivered++;
  endfunction

  function int unsigned messages_missing();
    int unsigned missing = 0;
    foreach (message_dest[serial]) if (!message_arrived.exists(serial)) missing++;
    return missing;
  endfunction
endclass

// Firmware hooks of the epoch tests
class kz_tb_epoch_hooks extends kz_tb_fw_hooks;
  kz_tb_tests_epoch test;

  function new(kz_tb_tests_epoch test);
    super.new(test.scoreboard);
    this.test = test;
  endfunction

  virtual task before_arm(int node);
    test.hook_before_arm(node);
  endtask

  virtual task before_commit(int node);
    test.hook_before_commit(node);
  endtask

  virtual task before_drain_read(int pass, int node);
    test.hook_before_drain_read(pass, node);
  endtask

  virtual task after_pass(int pass, bit passed);
    test.hook_after_pass(pass, passed);
  endtask

  virtual task before_rejoin(int node);
    test.hook_before_rejoin(node);
  endtask

  virtual function void on_message(kz_fw_message message);
    test.monitor.on_message(message);
  endfunction

  virtual function void on_bitmap(int node);
    test.scoreboard.bitmap_written(node);
  endfunction
endclass

class kz_tb_tests_epoch extends kz_tb_tests;
  kz_tb_epoch_monitor monitor;
  kz_firmware fw;
  string name;

  // Directed-test state the hooks use
  int hook_node = -1;
  int hook_count;
  int hook_delay[int];
  bit hook_done;
  int passes_failed[2];
  int unsigned status_at_rejoin;

  function new(kz_tb_env env);
    super.new(env);
  endfunction

  task run_epoch(string name, output bit found);
    this.name = name;
    found = 1;
    case (name)
      "epoch_switch": epoch_switch();
      "epoch_second_fault": epoch_second_fault();
      "epoch_root_fault": epoch_root_fault();
      "epoch_overlap": epoch_overlap();
      "epoch_throttle": epoch_throttle();
      "control_messages": control_messages();
      "irq_service": irq_service();
      "reinject_load": reinject_load();
      "region_one_flit": region_one_flit();
      "stale_arm_after_reset": stale_arm_after_reset();
      "unbound_head_at_rejoin": unbound_head_at_rejoin();
      "reset_between_drain_reads": reset_between_drain_reads();
      "retire_same_cycle_as_head": retire_same_cycle_as_head();
      "arm_while_head_waits_for_route": arm_while_head_waits_for_route();
      "two_epoch_ring": two_epoch_ring();
      "link_drop_during_drain": link_drop_during_drain();
      "commit_while_recovering_head_waits": commit_while_recovering_head_waits();
      default: found = 0;
    endcase
  endtask

  // Bring-up with the firmware's register settings, then the agents
  task start_epoch(bit reports = 1, bit irq = 1, int gap = -1, bit learning = 1, bit mailboxes = 1);
    monitor = new(env);
    scoreboard.observer = monitor;
    env.reset_all(10);
    env.compute_tables();
    fw = env.firmware;
    fw.reports_enabled = reports;
    fw.use_irq = irq;
    fw.throttle_gap = gap;
    fw.firmware_node = env.topo.nodes[0];
    fw.trace = plusarg("trace", 0) != 0;
    fw.hooks = kz_tb_epoch_hooks'(new_hooks());
    fw.adopt(env.tables, env.epoch);
    env.apply_faults();
    fork
      begin
        foreach (env.apb[i]) begin
          fork
            automatic int node_index = i;
            env.configure_node(node_index);
          join_none
        end
        wait fork;
      end
    join
    if (fw.apb_errors != 0)
      kz_tb_pkg::tb_error($sformatf("firmware: %0d register errors in bring-up", fw.apb_errors));
    env.wait_links();
    if (learning) fw.start_learning();
    foreach (env.topo.nodes[i]) begin
      int node = env.topo.nodes[i];
      if (!env.topo.alive(node) || !mailboxes) continue;
      fork
        automatic int agent_node = node;
        fw.mailbox_agent(agent_node);
      join_none
    end
    if (learning)
      fork
        fw.agent(env.threshold, env.hop_budget);
      join_none
  endtask

  function kz_tb_epoch_hooks new_hooks();
    kz_tb_epoch_hooks hooks = new(this);
    return hooks;
  endfunction

  // Hooks, by test
  task hook_before_arm(int node);
    if (name == "stale_arm_after_reset" && node == hook_node && !hook_done) begin
      hook_done = 1;
      reset_router(node, 10);
    end
  endtask

  task hook_before_commit(int node);
    if (hook_delay.exists(node)) env.wait_cycles(hook_delay[node]);
  endtask

  // reset_between_drain_reads: hook_count is C, whose mailbox opens after three failed passes
  task hook_before_drain_read(int pass, int node);
    if (name == "reset_between_drain_reads" && pass == 2 && node == hook_node && !hook_done &&
        !fw.routers[hook_count].mailbox_paused) begin
      hook_done = 1;
      reset_router(node, 10);
      env.wait_cycles(40);
    end
  endtask

  task hook_after_pass(int pass, bit passed);
    if (!passed) passes_failed[pass-1]++;
    if (name == "reset_between_drain_reads" && passes_failed[0] >= 3)
      fw.routers[hook_count].mailbox_paused = 0;
    if (name == "epoch_second_fault" && pass == 1 && !hook_done) begin
      hook_done = 1;
      $display("fault: second link fails during the drain check");
      env.topo.fail_link(address(2, 2), kz_pkg::PortYPlus);
      env.apply_faults();
    end
  endtask

  task hook_before_rejoin(int node);
    bit [31:0] status;
    if (name != "stale_arm_after_reset") return;
    env.apb[env.index(node)].read_checked(kz_pkg::RegBankStatus, status);
    status_at_rejoin = status;
  endtask

  // Helpers
  task reset_router(int node, int cycles);
    env.reset_router(node, cycles);
  endtask

  task fail_link(int node, int port);
    $display("cycle %0d: link from %03h on port %0d fails", env.net.cycle, node, port);
    env.topo.fail_link(node, port);
    env.apply_faults();
  endtask

  task restore_link(int node, int port);
    $display("cycle %0d: link from %03h on port %0d comes back", env.net.cycle, node, port);
    env.topo.restore_link(node, port);
    env.apply_faults();
  endtask

  // Firmware's links against the network's
  function bit view_matches();
    foreach (env.topo.nodes[i])
      for (int port = 1; port <= kz_pkg::NumNetPorts; port++)
        if (env.topo.link_ok(env.topo.nodes[i], port) != fw.view.link_ok(env.topo.nodes[i], port))
          return 0;
    return 1;
  endfunction

  // Until firmware has learned every link and finished every change and rejoin
  task wait_settled(int unsigned limit);
    int unsigned waited = 0, quiet = 0;
    while (waited < limit && quiet < 300 && !fw.stop) begin
      env.wait_cycles(50);
      waited += 50;
      if (fw.settled() && (fw.view == null || view_matches())) quiet += 50;
      else quiet = 0;
    end
    if (quiet < 300)
      kz_tb_pkg::tb_error($sformatf("firmware not settled after %0d cycles: busy %0b faults pending %0b rejoins %0d links learned %0b",
                                    limit, fw.busy, fw.pending_faults, fw.rejoin_pending.size(),
                                    fw.view == null || view_matches()));
  endtask

  task wait_idle_firmware();
    while (fw.busy) env.wait_cycles(16);
  endtask

  // Mailboxes read empty everywhere
  task wait_mailboxes(int unsigned limit);
    int unsigned waited = 0;
    bit empty = 0;
    while (!empty && waited < limit) begin
      empty = 1;
      foreach (env.topo.nodes[i]) begin
        bit [31:0] status;
        int node = env.topo.nodes[i];
        if (!env.topo.alive(node) || fw.routers[node].excluded) continue;
        env.apb[i].read_checked(kz_pkg::RegMboxStatus, status);
        if (status[16] || status[0] || fw.routers[node].tx_payload.size() != 0) empty = 0;
      end
      if (!empty) begin
        env.wait_cycles(64);
        waited += 64;
      end
    end
    if (!empty) kz_tb_pkg::tb_error($sformatf("mailboxes not empty after %0d cycles", limit));
  endtask

  task send_message(int origin, int dest, bit neighbour = 0, int port = 0);
    int unsigned serial = monitor.expect_message(origin, dest, env.net.cycle);
    bit sent;
    fw.send_message(origin, dest, kz_fw_message::test_payload(serial, origin), neighbour, port, sent);
    if (!sent)
      kz_tb_pkg::tb_error($sformatf("mailbox at %03h refused message %0d to %03h", origin, serial,
                                    dest));
  endtask

  // Counters of every router: the causes the scoreboard predicts, reinjections and mailbox
  // pushes against what the user and the firmware did
  task check_counters_by_cause();
    int unsigned reinjected = 0;
    check_fault_counters();
    foreach (env.topo.nodes[i]) begin
      int node = env.topo.nodes[i];
      int unsigned reinject, mailbox, sent_again, unsure, popped;
      if (!env.topo.alive(node) || scoreboard.in_reset.exists(node)) continue;
      env.read_counter(i, kz_pkg::RegCntReinject, reinject);
      env.read_counter(i, kz_pkg::RegCntMailbox, mailbox);
      sent_again = scoreboard.reinjects_at.exists(node) ? scoreboard.reinjects_at[node] : 0;
      unsure = scoreboard.reinjects_unsure_at.exists(node) ? scoreboard.reinjects_unsure_at[node] : 0;
      popped = scoreboard.mailbox_pops_at.exists(node) ? scoreboard.mailbox_pops_at[node] : 0;
      reinjected += reinject;
      if (reinject < sent_again || reinject > sent_again + unsure)
        kz_tb_pkg::tb_error($sformatf("node %03h: CNT_REINJECT %0d, %0d reinjected packets sent and %0d more to a dead node",
                                      node, reinject, sent_again, unsure));
      if (mailbox != popped)
        kz_tb_pkg::tb_error($sformatf("node %03h: CNT_MAILBOX %0d, %0d control flits popped", node,
                                      mailbox, popped));
    end
    $display("counters: lost-path %0d timeout %0d reinjected %0d", scoreboard.lost_paths,
             scoreboard.timeouts, reinjected);
  endtask

  // Common end: drain, empty mailboxes, every loss explained, counters, firmware errors
  task finish_epoch(int unsigned drain_limit, bit faults, bit credits = 1);
    drain_quiet(drain_limit);
    wait_mailboxes(4000);
    if (credits) env.check_credits();
    scoreboard.resolve_losses();
    check_counters_by_cause();
    if (monitor.messages_missing() != 0)
      kz_tb_pkg::tb_error($sformatf("%0d control messages never arrived", monitor.messages_missing()));
    if (fw.protocol_errors != 0 || fw.apb_errors != 0)
      kz_tb_pkg::tb_error($sformatf("firmware: %0d protocol errors, %0d register errors",
                                    fw.protocol_errors, fw.apb_errors));
    if (!faults && scoreboard.lost != 0)
      kz_tb_pkg::tb_error($sformatf("%0d packets lost without a fault", scoreboard.lost));
    fw.stop = 1;
    $display("firmware: %0d changes, %0d drain passes, %0d failed checks, %0d reports (%0d not matching the port's state when read), %0d forwarded",
             fw.changes_done, fw.drain_passes, fw.drain_checks_failed, fw.reports_seen,
             fw.stale_reports, fw.forwarded);
  endtask

  task traffic(int load, int ready = 100, int gaps = 0);
    env.load_milli = load;
    env.set_ready(ready);
    env.set_gaps(gaps);
    env.generating = 1;
  endtask

  function int unsigned reinjected_total();
    int unsigned total = 0;
    foreach (env.ingress[i]) total += env.ingress[i].reinjected;
    return total;
  endfunction

  function int reinject_high();
    int high = 0;
    foreach (env.ingress[i]) if (env.ingress[i].reinject_high > high) high = env.ingress[i].reinject_high;
    return high;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Epoch switch with no fault under traffic: nothing lost, no long stall
  task epoch_switch();
    int unsigned ingress_stall = 0, entries_second;
    string where = "";
    int limit = plusarg("stall_limit", 64);
    start_epoch(0, 0);
    traffic(plusarg("load", 150), 100, 0);
    env.wait_cycles(600);

    foreach (env.ingress[i]) env.ingress[i].measuring = 1;
    monitor.measuring = 1;
    fw.change(fw.compute());
    env.wait_cycles(200);
    fw.change(fw.compute());
    entries_second = fw.change_entries;
    env.wait_cycles(200);
    monitor.measuring = 0;
    foreach (env.ingress[i]) begin
      env.ingress[i].measuring = 0;
      if (env.ingress[i].longest_stall > ingress_stall) begin
        ingress_stall = env.ingress[i].longest_stall;
        where = $sformatf("node %03h cycle %0d", env.topo.nodes[i], env.ingress[i].longest_stall_cycle);
      end
    end
    $display("RESULT epoch_switch longest_ingress_stall %0d longest_hop %0d change_cycles %0d diff_entries %0d",
             ingress_stall, monitor.longest_hop, fw.change_end_cycle - fw.change_start_cycle,
             entries_second);
    if (ingress_stall > limit)
      kz_tb_pkg::tb_error($sformatf("epoch_switch: ingress stalled %0d cycles at %s", ingress_stall, where));
    if (monitor.longest_hop > limit)
      kz_tb_pkg::tb_error($sformatf("epoch_switch: a head waited %0d cycles: %s", monitor.longest_hop,
                                    monitor.longest_hop_text));
    if (entries_second != 0)
      kz_tb_pkg::tb_error($sformatf("epoch_switch: the second change wrote %0d entries into a bank whose shadow matched",
                                    entries_second));
    if (fw.changes_done != 2) kz_tb_pkg::tb_error("epoch_switch: the changes did not finish");
    finish_epoch(20000, 0);
  endtask

  // A second link fails during the drain check; the running change finishes first
  task epoch_second_fault();
    start_epoch();
    traffic(plusarg("load", 150), 90, 10);
    env.wait_cycles(400);
    fail_link(address(1, 1), kz_pkg::PortXPlus);
    wait_settled(60000);
    if (!hook_done) kz_tb_pkg::tb_error("epoch_second_fault: the second fault was never injected");
    if (fw.changes_done < 2)
      kz_tb_pkg::tb_error($sformatf("epoch_second_fault: %0d changes, expected one per fault",
                                    fw.changes_done));
    env.wait_cycles(300);
    finish_epoch(30000, 1);
  endtask

  // A fault at the root moves it: the diff against a trusted shadow rewrites most entries
  task epoch_root_fault();
    int unsigned total = 0;
    start_epoch();
    traffic(plusarg("load", 150), 90, 10);
    env.wait_cycles(300);

    // Two quiet changes, so both banks have trusted shadows
    wait_idle_firmware();
    fw.change(fw.compute());
    fw.change(fw.compute());
    fail_link(env.topo.nodes[0], kz_pkg::PortXPlus);
    wait_settled(60000);
    foreach (fw.routers[node]) total += env.topo.nodes.size();
    $display("RESULT epoch_root_fault root %03h entries_written %0d of %0d", fw.current.root,
             fw.change_entries, total);
    if (fw.current.root == env.topo.nodes[0])
      kz_tb_pkg::tb_error("epoch_root_fault: the root did not move");
    if (2 * fw.change_entries < total)
      kz_tb_pkg::tb_error($sformatf("epoch_root_fault: only %0d of %0d entries rewritten",
                                    fw.change_entries, total));
    finish_epoch(30000, 1);
  endtask

  // Two faults whose distance-2 regions overlap, one after the other, with region flags checked
  task epoch_overlap();
    env.fault_distance = 2;
    start_epoch();
    traffic(plusarg("load", 150), 90, 10);
    env.wait_cycles(300);
    fail_link(example(5), kz_pkg::PortXMinus);
    wait_settled(60000);
    fail_link(example(6), kz_pkg::PortXPlus);
    wait_settled(60000);
    check_region_flags();
    finish_epoch(30000, 1);
  endtask

  task check_region_flags();
    int overlap = 0;
    foreach (env.topo.nodes[i]) begin
      int node = env.topo.nodes[i];
      kz_fw_router r = fw.routers[node];
      bit [31:0] status;
      if (r.excluded) continue;
      read_reg(node, kz_pkg::RegBankStatus, status);
      if (fw.current.in_region(node)) overlap++;
      if (fw.status_state(status, r.current_bank) != kz_pkg::BankCurrent ||
          fw.status_epoch(status, r.current_bank) != 4'(fw.epoch) ||
          (env.detour_table && status[16*r.current_bank+8] != fw.current.in_region(node)))
        kz_tb_pkg::tb_error($sformatf("node %03h: BANK_STATUS %08h, expected bank %0d current with epoch %0d region %0b",
                                      node, status, r.current_bank, fw.epoch,
                                      fw.current.in_region(node)));
    end
    $display("RESULT epoch_overlap region_routers %0d", overlap);
  endtask

  // Throttling during a change: new packets keep the gap, reinjected packets and mailbox
  // messages pass
  task epoch_throttle();
    int gap = plusarg("gap", 20);
    int unsigned min_new = '1, min_reinject = '1, admitted = 0, exempt = 0, gap_after = '1;
    int source = env.index(address(1, 1));
    start_epoch(0, 0, gap);
    traffic(plusarg("load", 400), 100, 0);
    env.wait_cycles(300);
    foreach (env.ingress[i]) env.ingress[i].recording = 1;

    // The change runs alongside: reinjected one-flit packets queued at (1,1), and mailbox
    // messages sent, while every router throttles
    fork
      fw.change(fw.compute());
      begin
        while (!fw.routers[address(1, 1)].changing) env.wait_cycles(1);
        env.wait_cycles(30);
        repeat (6) begin
          kz_tb_packet packet = env.scoreboard.create(address(1, 1), env.pick_dest(source), 1,
                                                      env.net.cycle);
          packet.reinject = 1;
          env.ingress[source].store(packet);
        end
        repeat (3) send_message(address(1, 1), address(3, 2));
      end
    join
    env.wait_cycles(400);
    foreach (env.ingress[i]) env.ingress[i].recording = 0;

    foreach (env.topo.nodes[i]) begin
      kz_fw_router r = fw.routers[env.topo.nodes[i]];
      int unsigned starts[$] = env.ingress[i].new_starts;
      int unsigned from = r.arm_cycle + 4, upto = r.retire_cycle - 4;
      for (int k = 1; k < starts.size(); k++) begin
        if (starts[k-1] >= from && starts[k] <= upto) begin
          admitted++;
          if (starts[k] - starts[k-1] < min_new) min_new = starts[k] - starts[k-1];
        end
        if (starts[k-1] > r.retire_cycle + 8 && starts[k] - starts[k-1] < gap_after)
          gap_after = starts[k] - starts[k-1];
      end
      starts = env.ingress[i].reinject_starts;
      for (int k = 1; k < starts.size(); k++)
        if (starts[k-1] >= from && starts[k] <= upto) begin
          exempt++;
          if (starts[k] - starts[k-1] < min_reinject) min_reinject = starts[k] - starts[k-1];
        end
    end
    $display("epoch_throttle: reinjected packets started at%s, change window at (1,1) %0d to %0d",
             cycles_text(env.ingress[source].reinject_starts), fw.routers[address(1, 1)].arm_cycle,
             fw.routers[address(1, 1)].retire_cycle);
    $display("RESULT epoch_throttle gap %0d new_pairs %0d min_new_gap %0d reinjected_pairs %0d min_reinject_gap %0d min_gap_after %0d",
             gap, admitted, min_new, exempt, min_reinject, gap_after);
    if (admitted == 0) kz_tb_pkg::tb_error("epoch_throttle: no new packets admitted during the change");
    else if (min_new < gap)
      kz_tb_pkg::tb_error($sformatf("epoch_throttle: new packets %0d cycles apart during the change, gap %0d",
                                    min_new, gap));
    if (exempt == 0 || min_reinject >= gap)
      kz_tb_pkg::tb_error($sformatf("epoch_throttle: reinjected packets %0d cycles apart at best, not exempt",
                                    min_reinject));
    if (gap_after >= gap)
      kz_tb_pkg::tb_error("epoch_throttle: throttling still on after the retire");
    finish_epoch(20000, 0);
  endtask

  // Routed and neighbour messages end to end, then the control lane's rate
  task control_messages();
    int count = plusarg("messages", 24);
    int rate_messages = plusarg("rate_messages", 32);
    int origin = address(1, 1), target = address(2, 1);
    int unsigned first_send, last_arrival, busiest = 0, span;
    int link_end = -1;
    start_epoch();
    traffic(plusarg("load", 100), 100, 10);

    // Between random nodes and to each neighbour, from several senders at once
    fork
      begin
        foreach (env.topo.nodes[i]) begin
          fork
            automatic int node = env.topo.nodes[i];
            begin
              int dest;
              do dest = env.topo.nodes[$urandom_range(env.count - 1)]; while (dest == node);
              send_message(node, dest);
              for (int port = 1; port <= kz_pkg::NumNetPorts; port++)
                if (env.topo.link_ok(node, port)) send_message(node, env.topo.neighbour(node, port), 1, port);
            end
          join_none
        end
        wait fork;
      end
    join
    repeat (count) begin
      int a = env.topo.nodes[$urandom_range(env.count - 1)];
      int b;
      do b = env.topo.nodes[$urandom_range(env.count - 1)]; while (b == a);
      send_message(a, b);
    end
    // Delivery time depends on how fast each firmware node empties its mailbox, which the
    // specification leaves to firmware, so the wait is a bound of the test and not a target
    first_send = env.net.cycle;
    env.wait_cycles(2000);
    while (monitor.messages_missing() != 0 && env.net.cycle - first_send < plusarg("message_wait", 20000))
      env.wait_cycles(16);
    if (monitor.messages_missing() != 0)
      kz_tb_pkg::tb_error($sformatf("control_messages: %0d of %0d messages missing",
                                    monitor.messages_missing(), monitor.message_dest.size()));

    // Rate: one sender as fast as its mailbox takes messages, to its neighbour, so that every
    // message takes the same link
    env.generating = 0;
    env.wait_cycles(500);
    monitor.trace_control = 1;
    monitor.control_cycles.delete();
    first_send = env.net.cycle;
    repeat (rate_messages) send_message(origin, target);
    while (monitor.messages_missing() != 0 && env.net.cycle - first_send < 20000) env.wait_cycles(16);
    last_arrival = 0;
    foreach (monitor.message_arrived[serial])
      if (monitor.message_arrived[serial] > last_arrival) last_arrival = monitor.message_arrived[serial];
    monitor.trace_control = 0;
    foreach (monitor.control_cycles[e])
      if (monitor.control_cycles[e].size() > busiest) begin
        busiest = monitor.control_cycles[e].size();
        link_end = e;
      end
    span = link_end >= 0 ? monitor.control_cycles[link_end][busiest-1] - monitor.control_cycles[link_end][0] : 0;
    $display("RESULT control_lane relay %0d messages %0d link_flits %0d link_cycles %0d link_rate %0.4f end_to_end_cycles %0d messages_per_cycle %0.4f",
             kz_pkg::KzDefaultCfg.ControlRelay, rate_messages, busiest, span,
             span == 0 ? 0.0 : real'(busiest - 1) / span, last_arrival - first_send,
             real'(rate_messages) / (last_arrival - first_send + 1));
    if (busiest != rate_messages)
      kz_tb_pkg::tb_error($sformatf("control_messages: %0d control flits on the link to the neighbour for %0d messages",
                                    busiest, rate_messages));
    finish_epoch(20000, 0);
  endtask

  // The firmware services the mailbox and the event FIFO on the interrupt
  task irq_service();
    int target = address(2, 2);
    int i = env.index(target);
    bit [31:0] status;
    bit link_down_event = 0;
    start_epoch();

    // The link-up reports of the bring-up reach the firmware's node first
    env.wait_cycles(1500);
    send_message(address(0, 1), target);
    for (int waited = 0; waited < 1000 && monitor.messages_missing() != 0; waited += 10)
      env.wait_cycles(10);
    if (!fw.irq_seen.exists(target) || fw.irq_seen[target] == 0)
      kz_tb_pkg::tb_error($sformatf("irq_service: no interrupt seen at %03h", target));
    if (monitor.messages_missing() != 0) kz_tb_pkg::tb_error("irq_service: message not serviced");

    // A link drop gives link-down events at both ends
    fail_link(target, kz_pkg::PortXPlus);
    env.wait_cycles(600);
    if (fw.events.exists(target))
      for (int k = 0; k < fw.events[target].size(); k++)
        if (fw.events[target][k][3:0] == kz_pkg::EventLinkDown &&
            fw.events[target][k][11:8] == kz_pkg::PortXPlus)
          link_down_event = 1;
    if (!link_down_event)
      kz_tb_pkg::tb_error($sformatf("irq_service: no link-down event for port 1 read at %03h (%0d events)",
                                    target, fw.events.exists(target) ? fw.events[target].size() : 0));
    wait_settled(40000);
    read_reg(target, kz_pkg::RegIrqStatus, status);
    if (status[1:0] != 0 || kz_tb_pkg::node_vif[i].irq !== 1'b0)
      kz_tb_pkg::tb_error($sformatf("irq_service: IRQ_STATUS %08h and irq_o %b after service", status,
                                    kz_tb_pkg::node_vif[i].irq));
    $display("RESULT irq_service interrupts %0d serviced %0d events %0d", fw.irq_seen[target],
             fw.irq_serviced[target], fw.events.exists(target) ? fw.events[target].size() : 0);
    restore_link(target, kz_pkg::PortXPlus);
    wait_settled(40000);
    finish_epoch(20000, 1);
  endtask

  // Ejections under load, reinjected by the user, with no deadlock
  task reinject_load();
    int unsigned drops_seen = 0;
    env.threshold = plusarg("threshold", 2);
    scoreboard.lost_trace = plusarg("lost_trace", 0) != 0;
    foreach (env.ingress[i]) env.ingress[i].reinject_depth = plusarg("reinject_depth", 64);
    start_epoch();
    fw.report_settle = plusarg("settle", 1500);
    traffic(plusarg("load", 500), 100, 0);
    env.wait_cycles(500);
    fail_link(address(1, 1), kz_pkg::PortXPlus);
    env.wait_cycles(400);
    fail_link(address(2, 2), kz_pkg::PortYMinus);
    wait_settled(80000);
    env.wait_cycles(plusarg("cycles", 1000));
    finish_epoch(40000, 1);
    $display("RESULT reinject_load ejected_lost_path %0d ejected_timeout %0d reinjected %0d storage_high %0d dropped_lost_path %0d dropped_timeout %0d",
             scoreboard.lost_paths, scoreboard.timeouts, reinjected_total(), reinject_high(),
             scoreboard.user_drops[int'(kz_pkg::EjectLostPath)],
             scoreboard.user_drops[int'(kz_pkg::EjectTimeout)]);
    if (scoreboard.lost_paths + scoreboard.timeouts == 0)
      kz_tb_pkg::tb_error("reinject_load: no packet was ejected");

    // Every drop is one ejection the user could not keep, and every packet is accounted for
    foreach (env.ingress[i]) drops_seen += env.ingress[i].dropped;
    if (drops_seen != scoreboard.dropped || scoreboard.dropped != scoreboard.dropped_ids.size() ||
        scoreboard.user_drops[int'(kz_pkg::EjectLostPath)] + scoreboard.user_drops[int'(kz_pkg::EjectTimeout)] != scoreboard.dropped)
      kz_tb_pkg::tb_error($sformatf("reinject_load: %0d drops by the users, %0d in the scoreboard, %0d by cause",
                                    drops_seen, scoreboard.dropped,
                                    scoreboard.user_drops[int'(kz_pkg::EjectLostPath)] +
                                    scoreboard.user_drops[int'(kz_pkg::EjectTimeout)]));
    if (scoreboard.created != scoreboard.delivered + scoreboard.mailbox_delivered + scoreboard.lost +
        scoreboard.dead_drops + scoreboard.dropped)
      kz_tb_pkg::tb_error($sformatf("reinject_load: %0d packets created, %0d delivered, %0d to mailboxes, %0d lost, %0d to dead nodes, %0d dropped by the users",
                                    scoreboard.created, scoreboard.delivered,
                                    scoreboard.mailbox_delivered, scoreboard.lost,
                                    scoreboard.dead_drops, scoreboard.dropped));
  endtask

  // One-flit packets in a network whose every router is in a fault region
  task region_one_flit();
    int first = plusarg("load_first", 150);
    int step = plusarg("load_step", 100);
    int last = plusarg("load_last", 150);
    int window = plusarg("window", 1500);
    env.fault_distance = 8;
    env.topo.fail_link(address(1, 1), kz_pkg::PortXPlus);
    start_epoch(0, 0, -1, 0, 0);
    env.min_length = 1;
    env.max_length = 1;
    for (int load = first; load <= last; load += step) begin
      real accepted;
      scoreboard.window_flits = 0;
      traffic(load, 100, 0);
      env.wait_cycles(500);
      scoreboard.measuring = 1;
      env.wait_cycles(window);
      scoreboard.measuring = 0;
      env.drain(40000);
      accepted = real'(scoreboard.window_flits) / (env.count * window);
      $display("RESULT region_one_flit offered %0.3f accepted %0.3f", load / 1000.0, accepted);
    end
    foreach (env.topo.nodes[i])
      if (!env.tables.in_region(env.topo.nodes[i]))
        kz_tb_pkg::tb_error($sformatf("region_one_flit: node %03h outside the region", env.topo.nodes[i]));
    fw.stop = 1;
    env.finish_traffic(20000);
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed cases of the epoch models

  // Epoch E current in bank 1 at every router, bank 0 free with the tables of E-1
  task second_bank_current();
    wait_idle_firmware();
    fw.busy = 1;
    fw.change(fw.compute());
  endtask

  task stale_arm_after_reset();
    int victim = address(2, 1);
    int mismatches;
    kz_fw_router r;
    start_epoch();
    second_bank_current();
    traffic(plusarg("load", 100), 100, 10);
    env.wait_cycles(300);
    hook_node = victim;
    fw.probe_disabled_arm = 1;
    fail_link(address(0, 0), kz_pkg::PortXPlus);
    wait_settled(80000);
    r = fw.routers[victim];
    if (!hook_done) kz_tb_pkg::tb_error("stale_arm_after_reset: the reset was never applied");
    if (r.resets_learned != 1)
      kz_tb_pkg::tb_error($sformatf("stale_arm_after_reset: firmware learned %0d resets of %03h",
                                    r.resets_learned, victim));
    if (status_at_rejoin != 0)
      kz_tb_pkg::tb_error($sformatf("stale_arm_after_reset: BANK_STATUS of %03h reads %08h before the rejoin",
                                    victim, status_at_rejoin));
    if (fw.disabled_arms_refused != 1)
      kz_tb_pkg::tb_error("stale_arm_after_reset: the arm before enable was not refused");
    if (r.whole_loads == 0)
      kz_tb_pkg::tb_error("stale_arm_after_reset: the rejoin did not write the tables whole");
    fw.check_bank(victim, r.apb, fw.current, r.current_bank, mismatches);
    if (mismatches != 0)
      kz_tb_pkg::tb_error($sformatf("stale_arm_after_reset: %0d entries of %03h differ from the tables",
                                    mismatches, victim));
    finish_epoch(30000, 1);
  endtask

  // The rejoining router is the middle of a two-hop route that the tables leave no choice
  // on, so that control messages from its neighbour must reach it
  task unbound_head_at_rejoin();
    int victim, sender, dest;
    int unsigned reached, of_control;
    kz_fw_router r;
    bit [31:0] drain;
    int unsigned commit_cycle;
    start_epoch();
    if (!forced_route(fw.current, sender, victim, dest)) begin
      kz_tb_pkg::tb_error("unbound_head_at_rejoin: no forced two-hop route");
      return;
    end
    $display("unbound_head_at_rejoin: sender %03h rejoining %03h destination %03h", sender, victim,
             dest);
    env.apb[env.index(sender)].write_checked(kz_pkg::RegThreshold, 32'd1);
    fw.busy = 1;
    reset_router(victim, 10);
    fw.learned_reset(victim);
    void'(fw.rejoin_pending.pop_back());
    r = fw.routers[victim];

    // Rejoin up to enable, then 300 cycles of traffic before the arm and commit
    fw.configure(victim, r.apb, env.threshold, env.hop_budget);
    fw.write_bitmap(victim, r.apb);
    fw.load_bank_all(victim, r.apb, fw.current, 0);
    fw.enable_router(victim);
    monitor.watch_node = victim;
    monitor.watch_from = env.net.cycle;
    for (int k = 0; k < 30; k++) begin
      void'(env.send(env.index(sender), dest, $urandom_range(9, 1)));
      if (k % 3 == 0) send_message(sender, dest);
      env.wait_cycles(10);
    end
    fw.arm(victim, r.apb, 0, fw.epoch, fw.current.in_region(victim));
    fw.commit(victim, r.apb, 0, fw.epoch, 0);
    commit_cycle = env.net.cycle;
    monitor.watch_until = commit_cycle;
    r.excluded = 0;
    fw.busy = 0;
    env.wait_cycles(600);
    env.apb[env.index(victim)].read_checked(kz_pkg::RegDrain0, drain);
    reached = scoreboard.ejections_at.exists(victim) ? scoreboard.ejections_at[victim] : 0;
    of_control = scoreboard.control_ejections_at.exists(victim) ?
        scoreboard.control_ejections_at[victim] : 0;
    $display("RESULT unbound_head_at_rejoin ejected_at_victim %0d of_control %0d escape_departures_before_commit %0d drain0 %08h",
             reached, of_control, monitor.watch_departures, drain);
    if (reached == 0)
      kz_tb_pkg::tb_error($sformatf("unbound_head_at_rejoin: no head reached %03h before its commit",
                                    victim));
    if (monitor.watch_departures != 0)
      kz_tb_pkg::tb_error($sformatf("unbound_head_at_rejoin: %0d escape heads left %03h before its commit",
                                    monitor.watch_departures, victim));
    if (drain[7:0] != 0)
      kz_tb_pkg::tb_error($sformatf("unbound_head_at_rejoin: DRAIN0 of %03h reads %08h when quiet",
                                    victim, drain));

    // The next change over a new fault drains and retires everywhere
    fail_link(address(0, 0), kz_pkg::PortXMinus);
    wait_settled(80000);
    finish_epoch(30000, 1);
  endtask

  // Two hops the tables leave no choice on, a to b to c, none of them the firmware's node
  function bit forced_route(kz_fw_tables t, output int a, output int b, output int c);
    foreach (env.topo.nodes[i])
      foreach (env.topo.nodes[j]) begin
        int from = env.topo.nodes[i], dest = env.topo.nodes[j];
        bit [5:0] mask = t.up_mask(from, dest) | t.down_mask(from, dest);
        if (from == dest || from == fw.firmware_node || dest == fw.firmware_node) continue;
        if (!$onehot(mask)) continue;
        for (int port = 1; port <= kz_pkg::NumNetPorts; port++) begin
          int middle = env.topo.neighbour(from, port);
          bit [5:0] next_mask;
          if (!mask[port-1] || middle == dest || middle == fw.firmware_node) continue;
          next_mask = t.down_mask(middle, dest) | (t.is_down_link(from, port) ? 6'b0 : t.up_mask(middle, dest));
          for (int hop = 1; hop <= kz_pkg::NumNetPorts; hop++)
            if (next_mask == 6'(1 << (hop - 1)) && env.topo.neighbour(middle, hop) == dest) begin
              a = from;
              b = middle;
              c = dest;
              return 1;
            end
        end
      end
    return 0;
  endfunction

  function int port_to(int from, int to);
    for (int port = 1; port <= kz_pkg::NumNetPorts; port++)
      if (env.topo.neighbour(from, port) == to) return port;
    return 0;
  endfunction

  // Arm everywhere with the next tables, commit everywhere but the routers named
  task arm_all_commit_but(kz_fw_tables next, int held[$], ref int members[$], ref int old_bank[int]);
    int new_epoch = (fw.epoch + 1) % 16;
    scoreboard.add_epoch_tables(next, new_epoch);
    members.delete();
    foreach (fw.routers[node])
      if (!fw.routers[node].excluded) begin
        members.push_back(node);
        old_bank[node] = fw.routers[node].current_bank;
      end
    foreach (members[k]) fw.prepare(members[k], next, new_epoch, old_bank[members[k]] ^ 1);
    foreach (members[k])
      if (!(members[k] inside {held})) fw.commit_router(members[k], old_bank[members[k]] ^ 1);
  endtask

  // P is a control message of the old epoch from A to C through B, held at C by a full
  // mailbox. The drain check fails while P is held, and fails again when B is reset
  // between its two reads after P has gone.
  task reset_between_drain_reads();
    int a, b, c;
    int old_bank[int];
    int members[$];
    kz_fw_tables next;
    bit passed;
    int unsigned serial;
    foreach (env.topo.nodes[i])
      for (int port = 1; port <= kz_pkg::NumNetPorts; port++)
        env.net.latency[env.link_end(i, port)] = 6;
    start_epoch(1, 1, -1, 1);
    wait_idle_firmware();
    fw.busy = 1;
    if (!forced_route(fw.current, a, b, c)) begin
      kz_tb_pkg::tb_error("reset_between_drain_reads: no forced two-hop route");
      return;
    end
    $display("reset_between_drain_reads: A %03h B %03h C %03h", a, b, c);
    hook_node = b;
    hook_count = c;

    // C's mailbox fills, then P stops in C's control slot
    fw.routers[c].mailbox_paused = 1;
    repeat (kz_pkg::KzDefaultCfg.MailboxDepth)
      send_message(env.topo.neighbour(c, port_to(c, b) == 1 ? 2 : 1), c);
    env.wait_cycles(300);
    next = fw.compute();
    arm_all_commit_but(next, '{a}, members, old_bank);
    serial = monitor.next_serial;
    send_message(a, c);
    env.wait_cycles(100);
    fw.commit_router(a, old_bank[a] ^ 1);

    fw.drain_order = '{c, b, a};
    fw.drain_check(fw.epoch, members, old_bank, passed);
    if (passed) fw.retire_all(members, old_bank);
    fw.drain_order.delete();
    $display("RESULT reset_between_drain_reads failed_first_passes %0d failed_second_passes %0d",
             passes_failed[0], passes_failed[1]);
    if (passes_failed[0] < 3)
      kz_tb_pkg::tb_error("reset_between_drain_reads: the check did not fail while P was held at C");
    if (!hook_done || passes_failed[1] == 0)
      kz_tb_pkg::tb_error("reset_between_drain_reads: the second pass did not fail after the reset of B");
    if (!monitor.message_arrived.exists(serial))
      kz_tb_pkg::tb_error("reset_between_drain_reads: P was not delivered");
    fw.epoch = (fw.epoch + 1) % 16;
    fw.current = next;
    fw.changes_done++;
    fw.busy = 0;
    wait_settled(80000);
    finish_epoch(30000, 1);
  endtask

  // A control message from SENDER on PORT; the bank command is written at ROUTER a chosen
  // number of cycles after the flit enters the link
  task control_into(int sender, int port, int router, int dest, bit [31:0] command, int delay,
                    output bit slverr, output bit ejected);
    int link_end = env.link_end(env.index(sender), port);
    int unsigned seen, waited = 0;
    int unsigned ejected_before = scoreboard.control_ejections_at.exists(router) ?
        scoreboard.control_ejections_at[router] : 0;
    seen = monitor.control_cycles.exists(link_end) ? monitor.control_cycles[link_end].size() : 0;
    monitor.trace_control = 1;
    send_message(sender, dest);
    while ((!monitor.control_cycles.exists(link_end) || monitor.control_cycles[link_end].size() == seen) &&
           waited < 500) begin
      env.wait_cycles(1);
      waited++;
    end
    if (waited >= 500)
      kz_tb_pkg::tb_error($sformatf("control message from %03h never left on port %0d", sender, port));
    env.wait_cycles(delay);
    env.apb[env.index(router)].write(kz_pkg::RegBankCmd, command, slverr);
    env.wait_cycles(400);
    ejected = scoreboard.control_ejections_at.exists(router) &&
        scoreboard.control_ejections_at[router] != ejected_before;
  endtask

  // The retire lands in each cycle around the arrival of an old-epoch control head at R
  task retire_same_cycle_as_head();
    int sender, router;
    int refused = 0, accepted = 0;
    start_epoch(1, 1, -1, 0);
    sender = env.topo.nodes[1];
    router = env.topo.neighbour(sender, kz_pkg::PortYPlus);
    for (int delay = 0; delay <= plusarg("sweep", 8); delay++) begin
      bit slverr, ejected;
      bit [31:0] drain;
      int members[$];
      int old_bank[int];
      kz_fw_tables next;
      wait_idle_firmware();
      fw.busy = 1;
      next = fw.compute();
      arm_all_commit_but(next, '{sender}, members, old_bank);
      env.wait_cycles(50);
      control_into(sender, kz_pkg::PortYPlus, router, router,
                   fw.bank_command(kz_pkg::BankCmdRetire, old_bank[router], 0, 0), delay, slverr,
                   ejected);
      $display("retire_same_cycle_as_head: delay %0d retire %0s", delay, slverr ? "refused" : "accepted");
      if (slverr) refused++;
      else accepted++;
      env.apb[env.index(router)].read_checked(kz_pkg::RegDrain0 + 12'(4 * old_bank[router]), drain);
      if (drain[7:0] != 0)
        kz_tb_pkg::tb_error($sformatf("retire_same_cycle_as_head: delay %0d: resident count %0d at the end",
                                      delay, drain[7:0]));
      env.apb[env.index(router)].read_checked(kz_pkg::RegDrain0 + 12'(4 * (old_bank[router] ^ 1)), drain);
      if (drain[7:0] != 0)
        kz_tb_pkg::tb_error($sformatf("retire_same_cycle_as_head: delay %0d: resident count %0d of the new bank",
                                      delay, drain[7:0]));
      fw.commit_router(sender, old_bank[sender] ^ 1);
      if (!slverr) begin
        fw.routers[router].live[old_bank[router]] = 0;
        fw.routers[router].changing = 0;
        fw.routers[router].retire_cycle = env.net.cycle;
      end
      foreach (members[k])
        if (members[k] != router || slverr) fw.retire_router(members[k], old_bank[members[k]]);
      fw.epoch = (fw.epoch + 1) % 16;
      fw.current = next;
      fw.changes_done++;
      fw.busy = 0;
    end
    $display("RESULT retire_same_cycle_as_head refused %0d accepted %0d", refused, accepted);
    if (refused == 0 || accepted == 0)
      kz_tb_pkg::tb_error($sformatf("retire_same_cycle_as_head: %0d retires refused and %0d accepted over the sweep",
                                    refused, accepted));
    finish_epoch(20000, 0);
  endtask

  // An arm of E+1 lands at R around the arrival of an E+1 control head that R cannot bind
  task arm_while_head_waits_for_route();
    int sender, router, dest;
    int first_ejected = -1, last_routed = -1;
    start_epoch(1, 1, -1, 0);
    if (!forced_route(fw.compute(), sender, router, dest)) begin
      kz_tb_pkg::tb_error("arm_while_head_waits_for_route: no forced two-hop route");
      return;
    end
    $display("arm_while_head_waits_for_route: sender %03h R %03h dest %03h", sender, router, dest);
    for (int delay = 0; delay <= plusarg("sweep", 8); delay++) begin
      bit slverr, ejected;
      bit [31:0] drain;
      kz_fw_tables next;
      int members[$];
      int old_bank[int];
      int new_epoch;
      wait_idle_firmware();
      fw.busy = 1;
      next = fw.compute();
      new_epoch = (fw.epoch + 1) % 16;
      scoreboard.add_epoch_tables(next, new_epoch);

      // Everyone but R changes to E+1; R only has the new tables written
      foreach (fw.routers[node]) begin
        members.push_back(node);
        old_bank[node] = fw.routers[node].current_bank;
      end
      foreach (members[k])
        if (members[k] != router) fw.prepare(members[k], next, new_epoch, old_bank[members[k]] ^ 1);
      fw.load_bank(router, fw.routers[router].apb, next, old_bank[router] ^ 1, 1);
      foreach (members[k])
        if (members[k] != router) fw.commit_router(members[k], old_bank[members[k]] ^ 1);
      env.wait_cycles(50);
      control_into(sender, port_to(sender, router), router, dest,
                   fw.bank_command(kz_pkg::BankCmdArm, old_bank[router] ^ 1, new_epoch,
                                   next.in_region(router)), delay, slverr, ejected);
      if (slverr) kz_tb_pkg::tb_error($sformatf("arm_while_head_waits_for_route: delay %0d: arm refused", delay));
      $display("arm_while_head_waits_for_route: delay %0d message %0s", delay,
               ejected ? "ejected at R" : "routed by the new bank");
      if (ejected && first_ejected < 0) first_ejected = delay;
      if (!ejected) begin
        last_routed = delay;
        if (first_ejected >= 0)
          kz_tb_pkg::tb_error($sformatf("arm_while_head_waits_for_route: delay %0d routed by the new bank after an earlier arm ejected it",
                                        delay));
      end
      env.apb[env.index(router)].read_checked(kz_pkg::RegDrain0 + 12'(4 * (old_bank[router] ^ 1)), drain);
      if (drain[7:0] != 0)
        kz_tb_pkg::tb_error($sformatf("arm_while_head_waits_for_route: delay %0d: new bank resident count %0d",
                                      delay, drain[7:0]));

      // R catches up, and the old epoch is retired everywhere
      fw.routers[router].live[old_bank[router] ^ 1] = 1;
      fw.routers[router].bank_epoch[old_bank[router] ^ 1] = 4'(new_epoch);
      fw.routers[router].changing = 1;
      fw.routers[router].arm_cycle = env.net.cycle;
      fw.commit_router(router, old_bank[router] ^ 1);
      env.wait_cycles(100);
      foreach (members[k]) fw.retire_router(members[k], old_bank[members[k]]);
      fw.epoch = new_epoch;
      fw.current = next;
      fw.changes_done++;
      fw.busy = 0;
    end
    $display("RESULT arm_while_head_waits_for_route first_ejected_delay %0d last_routed_delay %0d",
             first_ejected, last_routed);
    if (first_ejected < 0)
      kz_tb_pkg::tb_error("arm_while_head_waits_for_route: no head that arrived before the arm was ejected");
    finish_epoch(20000, 0);
  endtask

  // The y = 0 ring during a change that turns links around, threshold 1
  task two_epoch_ring();
    int ring[$];
    env.threshold = 1;
    env.topo.fail_link(address(0, 0), kz_pkg::PortXPlus);
    start_epoch();
    for (int x = 0; x < env.kx; x++) ring.push_back(address(x, 0));
    hook_delay[address(0, 0)] = 0;
    foreach (ring[k]) if (ring[k] != address(0, 0)) hook_delay[ring[k]] = 60;
    hook_delay[address(2, 0)] = 200;
    restore_link(address(0, 0), kz_pkg::PortXPlus);
    while (!fw.busy) begin
      env.wait_cycles(4);
      if (env.net.cycle > 100000) break;
    end
    while (fw.busy) begin
      foreach (ring[k])
        if ($urandom_range(2) == 0)
          void'(env.send(env.index(ring[k]), address((k + 2) % env.kx, 0), $urandom_range(9, 1)));
      env.wait_cycles(2);
    end
    wait_settled(80000);
    $display("RESULT two_epoch_ring timeouts %0d lost_path %0d changes %0d", scoreboard.timeouts,
             scoreboard.lost_paths, fw.changes_done);
    finish_epoch(40000, 0);
  endtask

  // A control head held at A for its credit when link A-B drops is released from the count
  task link_drop_during_drain();
    int a, b, far_node;
    int members[$];
    int old_bank[int];
    kz_fw_tables next;
    bit [31:0] drain_before, drain_after;
    bit passed;
    int unsigned serial;
    start_epoch(1, 1, -1, 1);
    wait_idle_firmware();
    fw.busy = 1;
    if (!forced_route(fw.current, a, b, far_node)) begin
      kz_tb_pkg::tb_error("link_drop_during_drain: no forced two-hop route");
      return;
    end
    $display("link_drop_during_drain: A %03h B %03h next hop %03h", a, b, far_node);
    env.apb[env.index(b)].write_checked(kz_pkg::RegThreshold, 32'd4000);

    // The next router's mailbox fills and one more message from B waits in its control slot
    fw.routers[far_node].mailbox_paused = 1;
    repeat (kz_pkg::KzDefaultCfg.MailboxDepth + 1) send_message(b, far_node);
    env.wait_cycles(200);

    // Arm everywhere, commit all but A, send P from A, then commit A
    next = fw.compute();
    arm_all_commit_but(next, '{a}, members, old_bank);
    serial = monitor.next_serial;
    send_message(a, far_node);
    env.wait_cycles(100);
    fw.commit_router(a, old_bank[a] ^ 1);
    env.wait_cycles(50);

    env.apb[env.index(a)].read_checked(kz_pkg::RegDrain0 + 12'(4 * old_bank[a]), drain_before);
    fail_link(a, port_to(a, b));
    env.wait_cycles(20);
    env.apb[env.index(a)].read_checked(kz_pkg::RegDrain0 + 12'(4 * old_bank[a]), drain_after);
    $display("RESULT link_drop_during_drain drain_before %08h drain_after %08h", drain_before, drain_after);
    if (drain_before[7:0] == 0 || drain_after[7:0] != drain_before[7:0] - 1 ||
        drain_after[31:8] == drain_before[31:8])
      kz_tb_pkg::tb_error($sformatf("link_drop_during_drain: DRAIN of A %08h before the drop, %08h after",
                                    drain_before, drain_after));

    // The next router's mailbox is read again, P leaves B, and the check passes
    fw.routers[far_node].mailbox_paused = 0;
    fw.drain_check(fw.epoch, members, old_bank, passed);
    if (!passed) kz_tb_pkg::tb_error("link_drop_during_drain: the drain check did not pass");
    else fw.retire_all(members, old_bank);
    if (!monitor.message_arrived.exists(serial))
      kz_tb_pkg::tb_error("link_drop_during_drain: P was not delivered");
    fw.epoch = (fw.epoch + 1) % 16;
    fw.current = next;
    fw.changes_done++;
    fw.busy = 0;
    wait_settled(80000);
    finish_epoch(30000, 1);
  endtask

  // A recovered head waits for credits while R commits; it leaves with the old stamp
  task commit_while_recovering_head_waits();
    int r = address(1, 1), d = address(2, 1);
    kz_fw_router rr;
    kz_fw_tables next;
    bit slverr;
    int old_bank, old_epoch, stamped_old = 0;
    int unsigned commit_cycle;
    start_epoch(0, 0, -1, 0);
    foreach (env.topo.nodes[i])
      env.apb[i].write_checked(kz_pkg::RegThreshold, env.topo.nodes[i] == r ? 32'd1 : 32'd4000);
    rr = fw.routers[r];
    old_bank = rr.current_bank;
    old_epoch = fw.epoch;
    next = fw.compute();
    scoreboard.add_epoch_tables(next, (fw.epoch + 1) % 16);
    fw.load_bank(r, rr.apb, next, old_bank ^ 1, 1);

    // D's egress held: lanes from R to D fill, and R's recovered heads wait for credits
    env.egress[env.index(d)].hold_off = 1;
    // One-flit packets, so that the front of R's local lane is always a whole packet
    repeat (64) void'(env.send(env.index(r), d, 1));
    env.wait_cycles(600);
    if (link_credits(r, kz_pkg::PortXPlus, int'(kz_pkg::LaneEscape)) != 0)
      kz_tb_pkg::tb_error($sformatf("commit_while_recovering_head_waits: escape lane toward %03h holds %0d credits",
                                    d, link_credits(r, kz_pkg::PortXPlus, int'(kz_pkg::LaneEscape))));
    monitor.watch_node = r;
    fw.arm(r, rr.apb, old_bank ^ 1, (fw.epoch + 1) % 16, next.in_region(r));
    rr.arm_cycle = env.net.cycle;
    rr.changing = 1;
    fw.commit(r, rr.apb, old_bank ^ 1, 0, 0);
    commit_cycle = env.net.cycle;
    monitor.watch_from = commit_cycle;
    monitor.watch_until = '1;
    monitor.watch_stamps.delete();
    env.apb[env.index(r)].write(kz_pkg::RegBankCmd,
                                fw.bank_command(kz_pkg::BankCmdRetire, old_bank, 0, 0), slverr);
    if (!slverr)
      kz_tb_pkg::tb_error("commit_while_recovering_head_waits: retire accepted while a recovered head of the old bank waits");
    env.egress[env.index(d)].hold_off = 0;
    env.drain(20000);
    foreach (monitor.watch_stamps[k]) if (monitor.watch_stamps[k] == old_epoch) stamped_old++;
    $display("RESULT commit_while_recovering_head_waits escape_heads_after_commit %0d stamped_old %0d",
             monitor.watch_stamps.size(), stamped_old);
    if (stamped_old == 0)
      kz_tb_pkg::tb_error("commit_while_recovering_head_waits: no head recovered before the commit left with the old stamp");
    fw.retire_router(r, old_bank);
    fw.epoch = (fw.epoch + 1) % 16;
    finish_epoch(20000, 0);
  endtask
endclass
