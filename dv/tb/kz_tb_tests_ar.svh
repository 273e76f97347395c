// Network tests with an all-reduce engine at every node, selected by +test=NAME

class kz_tb_tests_ar extends kz_tb_tests_long;
  typedef kz_ar_tb_pkg::kz_ar_tb_comm comm_t;
  typedef kz_ar_tb_pkg::kz_ar_tb_coll coll_t;

  kz_tb_ar_env ar;

  // Reinjected host packets: cycle each became whole in the engine, per node, and the waits
  int unsigned whole_at[int][$];
  int unsigned reinject_waits;
  int unsigned longest_wait;
  int unsigned longest_wait_node;
  int unsigned longest_wait_cycle;

  function new(kz_tb_env env);
    super.new(env);
  endfunction

  static function bit has(string name);
    return name inside {"ar_smoke", "ar_types", "ar_link_fault", "ar_node_death", "ar_epoch",
                        "ar_host_load", "ar_bandwidth", "ar_latency"};
  endfunction

  task run_ar(string name);
    this.name = name;
    case (name)
      "ar_smoke": ar_smoke();
      "ar_types": ar_types();
      "ar_link_fault": ar_link_fault();
      "ar_node_death": ar_node_death();
      "ar_epoch": ar_epoch();
      "ar_host_load": ar_host_load();
      "ar_bandwidth": ar_bandwidth();
      "ar_latency": ar_latency();
      default: tb_error($sformatf("no test named '%s'", name));
    endcase
  endtask

  // Engines and their memories first, so that their buses are driven from reset on, then the
  // routers under the firmware loop
  task start_ar(int gap = -1);
    ar = new(env);
    ar.retx_time = plusarg("retx_time", ar.retx_time);
    ar.retry_limit = plusarg("retry_limit", ar.retry_limit);
    ar.recv_timeout = plusarg("recv_timeout", ar.recv_timeout);
    ar.ack_coalesce = plusarg("ack_coalesce", ar.ack_coalesce);
    ar.special_percent = plusarg("special", ar.special_percent);
    foreach (ar.memory[i]) ar.memory[i].latency_mean = plusarg("mem_latency", 100);
    fork
      ar.run();
    join_none
    start_epoch(1, 1, gap);
  endtask

  task end_ar(bit faults, int unsigned drain_limit = 40000);
    ar.finish();
    finish_epoch(drain_limit, faults);
    if (ar.memory_errors() != 0)
      tb_error($sformatf("%0d memory interface errors", ar.memory_errors()));
  endtask

  task run_coll(coll_t coll, int unsigned stagger = 20);
    ar.post_all(coll, stagger);
    ar.wait_coll(coll, plusarg("coll_limit", 200000));
  endtask

  // Cycles from the last doorbell to the last completion
  function int unsigned coll_time(coll_t coll);
    int unsigned last_bell = 0, last_done = 0;
    foreach (coll.rung_at[i]) if (coll.rung_at[i] > last_bell) last_bell = coll.rung_at[i];
    foreach (coll.done_at[i]) if (coll.done_at[i] > last_done) last_done = coll.done_at[i];
    return last_done > last_bell ? last_done - last_bell : 0;
  endfunction

  // A complete rank grid of the live nodes, its two sizes as close together as they go
  function comm_t live_comm();
    int members[$];
    int kx;
    foreach (env.topo.nodes[i]) if (env.topo.alive(env.topo.nodes[i])) members.push_back(i);
    kx = members.size();
    for (int d = 1; d <= 16; d++)
      if (members.size() % d == 0 && d * d >= members.size() && members.size() / d <= 16) begin
        kx = d;
        break;
      end
    return ar.make_comm(kx, members.size() / kx, 1, members);
  endfunction

  // One fp32 sum over the torus
  task ar_smoke();
    comm_t comm;
    coll_t coll;
    start_ar();
    comm = ar.torus_comm();
    ar.form(comm);
    coll = ar.make_coll(comm, plusarg("elements", 300), kz_ar_pkg::TypeFp32, kz_ar_pkg::OpSum);
    run_coll(coll);
    $display("RESULT ar_smoke_cycles = %0d cycles", coll_time(coll));
    end_ar(0);
  endtask

  // Every type and operation, sizes from one element up, in place and apart, three at a time
  // from the descriptor queue
  task ar_types();
    int unsigned sizes[] = '{1, 3, 32, 33, 64, 100, 160, 255, 513};
    int unsigned largest = plusarg("max_elements", 600);
    coll_t batch[$];
    comm_t comm;
    int serial = 0;
    start_ar();
    comm = ar.torus_comm();
    ar.form(comm);
    for (int dtype = 0; dtype < 3; dtype++)
      for (int op = 0; op < 3; op++) begin
        int unsigned elements = serial < sizes.size() ? sizes[serial] : $urandom_range(largest, 1);
        batch.push_back(ar.make_coll(comm, elements, kz_ar_pkg::dtype_e'(dtype),
                                     kz_ar_pkg::op_e'(op), serial % 2 == 1));
        serial++;
        if (batch.size() == 3) begin
          foreach (batch[k]) ar.post_all(batch[k], 10);
          foreach (batch[k]) ar.wait_coll(batch[k], plusarg("coll_limit", 200000));
          foreach (batch[k])
            $display("RESULT ar_types_%s_%s_%0d = %0d cycles", batch[k].dtype.name(),
                     batch[k].op.name(), batch[k].count, coll_time(batch[k]));
          batch.delete();
        end
      end
    end_ar(0);
  endtask

  // A link fails at a random cycle in a collective, and firmware takes it in. Every member must
  // complete with the reference's bits, and a second collective runs on the new tables.
  task ar_link_fault();
    comm_t comm;
    coll_t coll, after;
    int node, port;
    int unsigned fault_at, baseline = 0;
    longint unsigned retransmits;
    start_ar();
    comm = ar.torus_comm();
    ar.form(comm);

    // With +baseline=1 the same collective runs first without a fault, for the time it may take
    if (plusarg("baseline", 0) != 0) begin
      ar.special_percent = 0;
      coll = ar.make_coll(comm, plusarg("elements", 4096), kz_ar_pkg::TypeFp32, kz_ar_pkg::OpSum);
      run_coll(coll, 0);
      baseline = coll_time(coll);
      $display("RESULT ar_link_fault_baseline_cycles = %0d cycles", baseline);
    end
    coll = ar.make_coll(comm, plusarg("elements", 4096), kz_ar_pkg::TypeFp32, kz_ar_pkg::OpSum);
    fork
      run_coll(coll);
      begin
        env.wait_cycles($urandom_range(plusarg("fault_window", 3000), 100));
        if (!pick_link(node, port)) tb_error("ar_link_fault: no link can fail without splitting the network");
        else begin
          fault_at = env.net.cycle;
          fail_link(node, port);
        end
      end
    join
    wait_learned(plusarg("settle_limit", 20000));
    counter_total(kz_ar_pkg::CntRetransmit, retransmits);
    $display("RESULT ar_link_fault_at = %0d cycle", fault_at);
    $display("RESULT ar_link_fault_cycles = %0d cycles", coll_time(coll));
    $display("RESULT ar_link_fault_retransmits = %0d packets", retransmits);
    if (baseline != 0)
      ar.target("ar_link_fault_extra_cycles", real'(coll_time(coll)) - real'(baseline), "cycles",
                20000.0, 1);
    after = ar.make_coll(comm, plusarg("elements", 4096), kz_ar_pkg::TypeBf16, kz_ar_pkg::OpMax);
    run_coll(after);
    $display("RESULT ar_link_fault_after_cycles = %0d cycles", coll_time(after));
    end_ar(1);
  endtask

  task counter_total(int counter, output longint unsigned total);
    ar.counter_total(counter, total);
  endtask

  // A node dies in a collective. Every survivor halts on that collective within the bound, and
  // a collective on a communicator of the live nodes completes afterwards.
  task ar_node_death();
    comm_t comm, survivors;
    coll_t coll, after;
    int victim;
    int unsigned death_at, bound, last_halt = 0;
    int unsigned halted_at[int];
    int unsigned allowed = kz_ar_tb_pkg::cause_bit(kz_ar_pkg::CauseNone) |
                           kz_ar_tb_pkg::cause_bit(kz_ar_pkg::CauseAbortPkt) |
                           kz_ar_tb_pkg::cause_bit(kz_ar_pkg::CauseRetryLimit) |
                           kz_ar_tb_pkg::cause_bit(kz_ar_pkg::CauseProbeLimit);
    start_ar();
    bound = ar.recv_timeout + 2 * ar.retry_limit * ar.retx_time + 2000;
    comm = ar.torus_comm();
    ar.form(comm);
    coll = ar.make_coll(comm, plusarg("elements", 4096), kz_ar_pkg::TypeInt32, kz_ar_pkg::OpSum);
    foreach (comm.member[r]) coll.allowed[comm.member[r]] = allowed;
    ar.post_all(coll, 20);
    env.wait_cycles($urandom_range(plusarg("death_window", 2000), 200));
    if (!pick_victim(victim)) begin
      tb_error("ar_node_death: no node can die without splitting the network");
      return;
    end
    death_at = env.net.cycle;
    kill_node(victim);
    coll.allowed.delete(env.index(victim));

    // Halts seen by polling STATUS at every survivor
    while (halted_at.size() < env.count - 1 && env.net.cycle - death_at <= bound + 4000) begin
      foreach (env.topo.nodes[i]) begin
        kz_ar_tb_firmware::status_t status;
        if (!ar.live(i) || halted_at.exists(i)) continue;
        ar.fw[i].read_status(status);
        if (status.halted) halted_at[i] = env.net.cycle - death_at;
      end
      env.wait_cycles(50);
    end
    foreach (env.topo.nodes[i]) begin
      kz_ar_tb_firmware::error_info_t info;
      if (!ar.live(i)) continue;
      if (!halted_at.exists(i)) begin
        tb_error($sformatf("ar_node_death: node %03h not halted %0d cycles after the death",
                           env.topo.nodes[i], bound + 4000));
        continue;
      end
      if (halted_at[i] > last_halt) last_halt = halted_at[i];
      ar.fw[i].read_error(info);
      if (!info.valid || info.coll != coll.number)
        tb_error($sformatf("ar_node_death: node %03h halted with ERR_INFO valid %0b collective %0d cause %s, expected collective %0d",
                           env.topo.nodes[i], info.valid, info.coll, info.cause.name(), coll.number));
    end
    $display("RESULT ar_node_death_victim = %0d node", victim);
    $display("RESULT ar_node_death_last_halt = %0d cycles", last_halt);
    if (last_halt > bound)
      tb_error($sformatf("ar_node_death: last survivor halted %0d cycles after the death, bound %0d",
                         last_halt, bound));
    ar.wait_coll(coll, 2000);

    // New communicator of the live nodes once every abort has gone by
    wait_learned(plusarg("settle_limit", 20000));
    env.wait_cycles(2000);
    foreach (env.topo.nodes[i]) if (ar.live(i)) ar.fw[i].halt_clear();
    survivors = live_comm();
    ar.form(survivors);
    after = ar.make_coll(survivors, plusarg("elements", 4096), kz_ar_pkg::TypeFp32,
                         kz_ar_pkg::OpSum);
    run_coll(after);
    $display("RESULT ar_node_death_after_cycles = %0d cycles", coll_time(after));
    end_ar(1);
  endtask

  // Reinjected host packets at every live node: from the cycle each is whole in the engine to
  // the cycle its head is offered to the router, less the cycles in between in which the router
  // held back a beat offered to it (the throttle gap included). While one waits, no new head of
  // another packet may be offered. The engine is given two cycles to take a whole packet in.
  task watch_reinjection();
    int unsigned stall_at[int][$];
    int unsigned stalls[int];
    bit offered[int];
    bit head_shown[int];
    forever begin
      @(posedge env.net.clk_i);
      foreach (env.topo.nodes[i]) begin
        virtual kz_tb_node_if host = node_vif[i];
        virtual kz_ar_tb_node_if engine = ar_vif[i];
        kz_pkg::kz_axis_in_req_t req = engine.rtr_in_req;
        bit ready = engine.rtr_in_rsp.tready === 1'b1;
        bit waiting;
        if (host.rst_n !== 1'b1) begin
          whole_at.delete(i);
          stall_at.delete(i);
          offered.delete(i);
          head_shown.delete(i);
          continue;
        end
        if (!stalls.exists(i)) stalls[i] = 0;
        if (req.tvalid === 1'b1 && !ready) stalls[i]++;
        waiting = whole_at.exists(i) && whole_at[i].size() > 0;
        if (waiting && env.net.cycle > whole_at[i][0] + 2 && req.tvalid === 1'b1 &&
            req.tuser.first === 1'b1 && req.tuser.reinject !== 1'b1 && !head_shown.exists(i))
          tb_error($sformatf("ar_epoch: node %03h offers a new head while a reinjected packet waits since cycle %0d",
                             env.topo.nodes[i], whole_at[i][0]));
        if (req.tvalid === 1'b1 && req.tuser.first === 1'b1 && !ready) head_shown[i] = 1;
        else head_shown.delete(i);

        if (host.ingress_req.tvalid === 1'b1 && host.ingress_rsp.tready === 1'b1 &&
            host.ingress_req.tuser.reinject === 1'b1 && host.ingress_req.tlast === 1'b1) begin
          whole_at[i].push_back(env.net.cycle);
          stall_at[i].push_back(stalls[i]);
        end
        if (waiting && req.tvalid === 1'b1 && req.tuser.first === 1'b1 &&
            req.tuser.reinject === 1'b1 && !offered.exists(i)) begin
          int unsigned wait_cycles = env.net.cycle - whole_at[i][0] - (stalls[i] - stall_at[i][0]);
          offered[i] = 1;
          reinject_waits++;
          if (wait_cycles > longest_wait) begin
            longest_wait = wait_cycles;
            longest_wait_node = env.topo.nodes[i];
            longest_wait_cycle = env.net.cycle;
          end
        end
        if (req.tvalid === 1'b1 && ready && req.tuser.first === 1'b1 && req.tuser.reinject === 1'b1) begin
          if (waiting) begin
            void'(whole_at[i].pop_front());
            void'(stall_at[i].pop_front());
          end
          offered.delete(i);
        end
      end
    end
  endtask

  // An epoch change with the throttle gap set, under a collective and host traffic, with a low
  // recovery threshold and a link failure to force ejections
  task ar_epoch();
    int gap = plusarg("gap", 20);
    comm_t comm;
    coll_t coll;
    int node, port;
    int unsigned bound = gap + kz_pkg::MaxPacketFlits + 2;
    env.threshold = plusarg("threshold", 2);
    start_ar(gap);
    fork
      watch_reinjection();
    join_none
    traffic(plusarg("load", 300), 100, 0);
    comm = ar.torus_comm();
    ar.form(comm);
    coll = ar.make_coll(comm, plusarg("elements", 4096), kz_ar_pkg::TypeFp32, kz_ar_pkg::OpSum);
    fork
      run_coll(coll);
      begin
        env.wait_cycles($urandom_range(plusarg("fault_window", 1500), 200));
        if (!pick_link(node, port)) tb_error("ar_epoch: no link can fail without splitting the network");
        else fail_link(node, port);
      end
    join
    wait_learned(plusarg("settle_limit", 20000));
    $display("RESULT ar_epoch_engine_ejected = %0d packets", ar.engine_total(engine_ejected));
    $display("RESULT ar_epoch_host_reinjected = %0d packets", reinjected_total());
    $display("RESULT ar_epoch_reinject_longest_wait = %0d cycles (bound %0d, node %03h, cycle %0d, %0d waits)",
             longest_wait, bound, longest_wait_node, longest_wait_cycle, reinject_waits);
    $display("RESULT ar_epoch_changes = %0d changes", fw.changes_done);
    if (ar.engine_total(engine_ejected) == 0)
      tb_error("ar_epoch: no engine packet was ejected, so the drop at the engine went unchecked");
    if (reinject_waits == 0)
      tb_error("ar_epoch: no host packet was reinjected, so the wait went unchecked");
    if (longest_wait > bound)
      tb_error($sformatf("ar_epoch: a reinjected host packet at %03h waited %0d cycles, bound %0d",
                         longest_wait_node, longest_wait, bound));
    if (fw.changes_done == 0) tb_error("ar_epoch: firmware made no epoch change");
    end_ar(1);
  endtask

  // Host traffic at the given load through every engine while collectives run
  task ar_host_load();
    comm_t comm;
    int unsigned delivered_before;
    start_ar();
    traffic(plusarg("load", 200), 100, 10);
    comm = ar.torus_comm();
    ar.form(comm);
    delivered_before = scoreboard.delivered;
    for (int k = 0; k < plusarg("collectives", 3); k++) begin
      coll_t coll = ar.make_coll(comm, plusarg("elements", 2048), kz_ar_pkg::dtype_e'(k % 3),
                                 kz_ar_pkg::op_e'((k + 1) % 3), k % 2 == 1);
      run_coll(coll);
      $display("RESULT ar_host_load_coll_%0d = %0d cycles", k, coll_time(coll));
    end
    $display("RESULT ar_host_load_host_delivered = %0d packets", scoreboard.delivered - delivered_before);
    end_ar(0);
  endtask

  // Bus bandwidth of a large fp32 sum: bytes moved per node, 2(P-1)/P of the vector, over the
  // cycles from the last doorbell to the last completion. With +fail_links=1 one link is down
  // and its tables are loaded before the collective.
  task ar_bandwidth();
    int unsigned bytes = plusarg("bytes", 1 << 20);
    int failures = plusarg("fail_links", 0);
    real goal = failures > 0 ? 9.0 : 11.0;
    comm_t comm;
    coll_t coll;
    int unsigned cycles;
    real moved, rate;
    longint unsigned reads = 0;
    if (failures > 0) begin
      env.fault_distance = 1;
      fail_random_links(failures);
    end
    start_ar();
    ar.special_percent = 0;
    comm = ar.torus_comm();
    ar.form(comm);
    coll = ar.make_coll(comm, bytes / 4, kz_ar_pkg::TypeFp32, kz_ar_pkg::OpSum);
    foreach (ar.memory[i]) ar.memory[i].read_count = 0;
    run_coll(coll, 0);
    cycles = coll_time(coll);
    moved = 2.0 * (comm.count() - 1) / comm.count() * bytes;
    rate = cycles > 0 ? moved / cycles : 0.0;
    foreach (ar.memory[i]) reads += ar.memory[i].read_count;
    $display("RESULT ar_bandwidth_cycles = %0d cycles", cycles);
    ar.target(failures > 0 ? "ar_bandwidth_fault" : "ar_bandwidth", rate, "bytes/cycle/node",
              goal, 0);
    ar.result("ar_memory_read_rate", cycles > 0 ? 128.0 * reads / env.count / cycles : 0.0,
              "bytes/cycle/node");
    end_ar(failures > 0, 200000);
  endtask

  // A 256-byte fp32 all-reduce: time from the last doorbell to the last completion, and the
  // share of each phase by the STATUS phase field at the first node
  task ar_latency();
    comm_t comm;
    coll_t coll;
    int unsigned phase_cycles[7];
    int unsigned cycles;
    start_ar();
    comm = ar.torus_comm();
    ar.form(comm);
    coll = ar.make_coll(comm, plusarg("bytes", 256) / 4, kz_ar_pkg::TypeFp32, kz_ar_pkg::OpSum);
    fork
      run_coll(coll, 0);
      begin
        kz_ar_tb_firmware::status_t status;
        int unsigned last = env.net.cycle;
        do begin
          ar.fw[0].read_status(status);
          if (status.running && status.phase < 7) phase_cycles[status.phase] += env.net.cycle - last;
          last = env.net.cycle;
        end while (!coll.done.exists(0));
      end
    join
    cycles = coll_time(coll);
    ar.target("ar_latency_256B", cycles, "cycles", 3000.0, 1);
    for (int phase = 0; phase < 6; phase++)
      ar.result($sformatf("ar_latency_phase_%0d_share", phase),
                cycles > 0 ? 100.0 * phase_cycles[phase] / cycles : 0.0, "percent");
    end_ar(0);
  endtask
endclass
