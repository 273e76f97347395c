// Engines with their memory, host and firmware agents around one network model

class kz_ar_tb_env;
  int engines;
  virtual kz_ar_tb_node_if pins[MaxEngines];
  kz_ar_tb_network    network;
  kz_ar_tb_memory     memory   [MaxEngines];
  kz_ar_tb_host       host     [MaxEngines];
  kz_ar_tb_apb        apb      [MaxEngines];
  kz_ar_tb_firmware   fw       [MaxEngines];
  kz_ar_tb_scoreboard scoreboard;

  // Completion polling: every poll_period cycles and at each rise of irq
  bit          polling  [MaxEngines];
  int unsigned poll_period = 64;
  int unsigned irq_rise [MaxEngines];

  // Times and limits written at every forming of a communicator
  int unsigned retx_time = DefaultRetxTime;
  int unsigned retry_limit = DefaultRetryLimit;
  int unsigned recv_timeout = DefaultRecvTimeout;
  int unsigned ack_coalesce = DefaultAckCoalesce;

  // Counters that a test must see rise somewhere, so that it exercised the rule it is about
  int          required[$];

  // Address slots of collectives
  int unsigned slot = 0;
  int unsigned coll_count = 0;

  // Addresses a test chooses for the next collective, by engine, in place of the slot's. The next
  // make_coll takes them and clears both lists.
  bit [47:0] place_src[int];
  bit [47:0] place_dst[int];

  function new(int engines);
    this.engines = engines;
    scoreboard = new();
    network = new(engines);
    network.scoreboard = scoreboard;
    for (int e = 0; e < engines; e++) begin
      pins[e] = node_vif[e];
      memory[e] = new(node_vif[e], e);
      scoreboard.memory[e] = memory[e];
      host[e] = new(node_vif[e], e, scoreboard, network);
      apb[e] = new(node_vif[e], e);
      fw[e] = new(apb[e], e);
      polling[e] = 1;
      irq_rise[e] = 0;
    end
  endfunction

  // Every agent steps in one process, so each check sees one consistent cycle
  task run();
    for (int e = 0; e < engines; e++)
      fork
        automatic int engine = e;
        poll(engine);
      join_none
    forever begin
      @(posedge pins[0].clk_i);
      network.step();
      for (int e = 0; e < engines; e++) begin
        memory[e].step();
        host[e].step();
      end
    end
  endtask

  // Completion records. A record takes the cycle of the irq rise that announced it, if any.
  task poll(int e);
    int unsigned last_poll = 0;
    bit irq_q = 0;
    forever begin
      @(posedge pins[e].clk_i);
      if (pins[e].irq === 1'b1 && !irq_q) irq_rise[e] = now();
      irq_q = pins[e].irq === 1'b1;
      if (!polling[e] || pins[e].rst_n !== 1'b1 || !fw[e].enabled) continue;
      if (irq_q || now() - last_poll >= poll_period) begin
        drain(e);
        last_poll = now();
      end
    end
  endtask

  task drain(int e);
    bit valid;
    kz_ar_compl_t record;
    bit [31:0] irq_status;
    int unsigned stamp = irq_rise[e] != 0 ? irq_rise[e] : now();
    irq_rise[e] = 0;
    fw[e].read(RegIrqStatus, irq_status);
    if (irq_status[IrqCompletion]) fw[e].write(RegIrqStatus, 32'h1 << IrqCompletion);
    do begin
      fw[e].pop_completion(valid, record);
      if (valid) scoreboard.on_record(e, record, stamp);
    end while (valid);
  endtask

  task wait_cycles(int unsigned count);
    repeat (count) @(posedge pins[0].clk_i);
  endtask

  // Reset
  task reset_all(int unsigned cycles = 8);
    for (int e = 0; e < engines; e++) pins[e].rst_n <= 1'b0;
    wait_cycles(cycles);
    for (int e = 0; e < engines; e++) begin
      pins[e].rst_n <= 1'b1;
      fw[e].enabled = 0;
    end
    wait_cycles(2);
  endtask

  // Communicators: every member gets its node, rings and times, then is enabled
  function kz_ar_tb_comm make_comm(int unsigned kx, int unsigned ky, int unsigned kz, int members[$] = {},
                                   int unsigned first_coll = 0);
    kz_ar_tb_comm comm;
    if (members.size() == 0)
      for (int r = 0; r < kx * ky * kz; r++) members.push_back(r);
    comm = new(kx, ky, kz, members, first_coll);
    return comm;
  endfunction

  task program_member(kz_ar_tb_comm comm, int rank);
    int e = comm.member[rank];
    fw[e].set_node(network.node_of[e]);
    fw[e].set_comm(comm.size[0], comm.size[1], comm.size[2], comm.coord(rank, 0), comm.coord(rank, 1),
                   comm.coord(rank, 2));
    for (int d = 0; d < 3; d++)
      fw[e].set_neighbours(d, network.node_of[comm.neighbour(rank, d, 1)],
                           network.node_of[comm.neighbour(rank, d, -1)]);
    fw[e].set_coll_start(comm.next_coll);
    fw[e].set_times(retx_time, retry_limit, recv_timeout, ack_coalesce);
    fw[e].write(RegIrqEnable, 32'h1 << IrqCompletion);
  endtask

  // Every member is enabled before any posts, as the specification asks of firmware
  task form(kz_ar_tb_comm comm);
    fork
      begin
        foreach (comm.member[r])
          fork
            automatic int rank = r;
            program_member(comm, rank);
          join_none
        wait fork;
      end
    join
    fork
      begin
        foreach (comm.member[r])
          fork
            automatic int e = comm.member[r];
            fw[e].set_enable(1);
          join_none
        wait fork;
      end
    join
  endtask

  // Input data
  function bit [31:0] special_fp32();
    bit [31:0] values[] = '{32'h00000000, 32'h80000000, 32'h00000001, 32'h80000001, 32'h007FFFFF,
                            32'h00800000, 32'h7F7FFFFF, 32'hFF7FFFFF, 32'h7F800000, 32'hFF800000,
                            32'h7FC00000, 32'h7F800001, 32'hFFC12345, 32'h3F800000, 32'h33800000,
                            32'h3F800001, 32'hBF800000, 32'h807FFFFF, 32'h34000000, 32'hB3800000};
    return values[$urandom_range(values.size() - 1, 0)];
  endfunction

  function bit [15:0] special_bf16();
    bit [15:0] values[] = '{16'h0000, 16'h8000, 16'h0001, 16'h8001, 16'h007F, 16'h0080, 16'h7F7F,
                            16'hFF7F, 16'h7F80, 16'hFF80, 16'h7FC0, 16'h7F81, 16'hFFC1, 16'h3F80,
                            16'h3B80, 16'h3F81, 16'hBF80, 16'h807F, 16'h3C00, 16'hBB80};
    return values[$urandom_range(values.size() - 1, 0)];
  endfunction

  function bit [31:0] special_int32();
    bit [31:0] values[] = '{32'h00000000, 32'h00000001, 32'hFFFFFFFF, 32'h7FFFFFFF, 32'h80000000,
                            32'h80000001, 32'h7FFFFFFE, 32'h40000000};
    return values[$urandom_range(values.size() - 1, 0)];
  endfunction

  // Normal values of moderate size, so that sums keep their meaning and often round
  function bit [31:0] random_fp32();
    return {1'($urandom_range(1, 0)), 8'($urandom_range(134, 120)), 23'($urandom())};
  endfunction

  function bit [15:0] random_bf16();
    return {1'($urandom_range(1, 0)), 8'($urandom_range(134, 120)), 7'($urandom())};
  endfunction

  function void fill(dtype_e dtype, int unsigned count, int unsigned special_percent, ref byte unsigned data[]);
    int unsigned size = type_bytes(dtype);
    data = new[count * size];
    for (int i = 0; i < count; i++) begin
      bit [31:0] value;
      bit special = special_percent != 0 && chance(special_percent);
      case (dtype)
        TypeInt32: value = special ? special_int32() : $urandom();
        TypeFp32: value = special ? special_fp32() : random_fp32();
        default: value = special ? {16'h0, special_bf16()} : {16'h0, random_bf16()};
      endcase
      for (int b = 0; b < size; b++) data[i*size+b] = value[8*b+:8];
    end
  endfunction

  // A collective of a communicator: addresses, inputs in memory, the model's results and the
  // records every member owes
  function kz_ar_tb_coll make_coll(kz_ar_tb_comm comm, int unsigned count, dtype_e dtype, op_e op,
                                   string name = "", bit in_place = 0, int unsigned special_percent = 0,
                                   bit expect_records = 1);
    kz_ar_tb_coll coll = new();
    kz_ar_model model;
    coll.comm = comm;
    coll.number = comm.next_coll;
    comm.next_coll = (comm.next_coll + 1) % 65536;
    coll.count = count;
    coll.dtype = dtype;
    coll.op = op;
    coll.tag = $urandom();
    coll.name = name;
    coll_count++;

    model = new(comm.size[0], comm.size[1], comm.size[2]);
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      bit [47:0] base = 48'h12_0000_0000 + 48'(slot) * 48'h400_0000;
      coll.src[e] = base + 128 * $urandom_range(511, 0);
      coll.dst[e] = in_place ? coll.src[e] : base + 48'h200_0000 + 128 * $urandom_range(511, 0);
      if (place_src.exists(e)) coll.src[e] = place_src[e];
      if (in_place) coll.dst[e] = coll.src[e];
      else if (place_dst.exists(e)) coll.dst[e] = place_dst[e];
      coll.inputs[e] = new();
      fill(dtype, count, special_percent, coll.inputs[e].data);
      memory[e].write_bytes(coll.src[e], coll.inputs[e].data);
      memory[e].allow(coll.dst[e], 49'(coll.dst[e]) + coll.bytes());
      model.set_input(r, coll.inputs[e].data);
      coll.allowed[e] = cause_bit(CauseNone);
    end
    slot = (slot + 1) % 64;
    place_src.delete();
    place_dst.delete();

    model.run(dtype, op, count, in_place);
    if (model.model_errors != 0) tb_error($sformatf("reference model reports %0d errors", model.model_errors));
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      coll.expected[e] = new();
      coll.expected[e].data = model.result(r);
      if (expect_records) scoreboard.expect_record(e, coll);
    end
    return coll;
  endfunction

  // Doorbell at one member; a refused doorbell is an error unless the test expects it
  task post(kz_ar_tb_coll coll, int e, bit refusal_expected = 0);
    bit refused;
    int unsigned rung_at;
    fw[e].post(coll.src[e], coll.dst[e], coll.count, coll.dtype, coll.op, coll.tag, refused, rung_at);
    coll.rung_at[e] = rung_at;
    if (refused != refusal_expected)
      tb_error($sformatf("engine %0d: doorbell of %s %s", e, coll.describe(),
                         refused ? "refused" : "taken, but a refusal was expected"));
  endtask

  // Doorbells at every member, each after a random delay up to stagger cycles
  task post_all(kz_ar_tb_coll coll, int unsigned stagger = 0);
    // The outer fork keeps wait fork from waiting on the environment's own processes
    fork
      begin
        foreach (coll.comm.member[r])
          fork
            automatic int e = coll.comm.member[r];
            begin
              if (stagger != 0) wait_cycles($urandom_range(stagger, 0));
              post(coll, e);
            end
          join_none
        wait fork;
      end
    join
  endtask

  // Until every member has its record, with a limit
  task wait_coll(kz_ar_tb_coll coll, int unsigned limit, string what = "");
    int unsigned start = now();
    while (!coll.complete()) begin
      if (now() - start > limit) begin
        string missing = "";
        foreach (coll.comm.member[r])
          if (!coll.done.exists(coll.comm.member[r])) missing = {missing, $sformatf(" %0d", coll.comm.member[r])};
        tb_error($sformatf("%s %s: no completion record within %0d cycles at engines%s", coll.describe(), what, limit,
                           missing));
        foreach (network.recent[i]) $display("recent packet %s", network.recent[i]);
        foreach (coll.comm.member[r]) begin
          int e = coll.comm.member[r];
          kz_ar_tb_firmware::status_t status;
          if (coll.done.exists(e) || pins[e].rst_n !== 1'b1) continue;
          fw[e].read_status(status);
          $display("engine %0d: STATUS enabled %0d halted %0d running %0d phase %0d step %0d queued %0d records %0d coll %0d",
                   e, status.enabled, status.halted, status.running, status.phase, status.step, status.queued,
                   status.records, status.coll);
        end
        return;
      end
      wait_cycles(16);
    end
  endtask

  function bit quiet();
    if (!network.idle()) return 0;
    for (int e = 0; e < engines; e++) if (!memory[e].idle() || !host[e].idle()) return 0;
    return 1;
  endfunction

  task wait_quiet(int unsigned limit);
    int unsigned start = now();
    while (!quiet()) begin
      if (now() - start > limit) begin
        tb_error($sformatf("traffic still moving %0d cycles after the end", limit));
        return;
      end
      wait_cycles(8);
    end
  endtask

  // Host traffic from every engine of a set to every engine of it
  function void host_traffic(int members[$], int unsigned rate_permille, int unsigned coll_bit_percent = 0);
    foreach (members[i]) begin
      host[members[i]].targets = members;
      host[members[i]].rate_permille = rate_permille;
      host[members[i]].coll_bit_percent = coll_bit_percent;
    end
  endfunction

  function void host_stop();
    for (int e = 0; e < engines; e++) host[e].rate_permille = 0;
  endfunction

  // Measurements
  function void result(string name, real value, string unit, real target = 0.0, bit at_most = 0,
                       bit check = 0);
    bit met = at_most ? value <= target : value >= target;
    if (check) begin
      $display("RESULT %s = %0.3f %s (target %s %0.3f, %s)", name, value, unit, at_most ? "at most" : "at least",
               target, met ? "met" : "missed");
      if (!met) tb_error($sformatf("%s missed its target", name));
    end else begin
      $display("RESULT %s = %0.3f %s", name, value, unit);
    end
  endfunction

  // Counter checks at the end: ejected engine packets and cleared collective bits, which the
  // testbench counts itself
  task check_counters();
    for (int e = 0; e < engines; e++) begin
      int unsigned value;
      if (pins[e].rst_n !== 1'b1 || !fw[e].enabled) continue;
      fw[e].read_counter(CntEjected, value);
      if (value != network.ejected_engine[e])
        tb_error($sformatf("engine %0d: CNT_EJECTED %0d, the network ejected %0d engine packets to it", e, value,
                           network.ejected_engine[e]));
      fw[e].read_counter(CntHostCollBit, value);
      if (value != host[e].coll_bits_set)
        tb_error($sformatf("engine %0d: CNT_HOST_COLL_BIT %0d, the host set the bit on %0d packets", e, value,
                           host[e].coll_bits_set));
    end
  endtask

  task print_counters(int e, ref int unsigned totals[NumCounters]);
    string line = "";
    for (int n = 0; n < NumCounters; n++) begin
      int unsigned value;
      fw[e].read_counter(n, value);
      totals[n] += value;
      if (value != 0) line = {line, $sformatf(" %s=%0d", counter_name(n), value)};
    end
    $display("engine %0d counters:%s", e, line);
  endtask

  // State at a hang, for the log
  function void hang_report();
    for (int e = 0; e < engines; e++)
      $display("engine %0d: %0d records owed, %0d packets pending at egress, %0d reads and %0d writes outstanding, host sent %0d received %0d",
               e, scoreboard.owed[e].size(), network.pending[e].size(), memory[e].reads_out, memory[e].writes_out,
               host[e].sent, host[e].received);
    $display("network: %0d data flits, %0d dropped, %0d host packets delivered, %0d host packets on their way",
             network.data_flits, network.dropped, scoreboard.host_delivered, scoreboard.host_pending.size());
    foreach (network.recent[i]) $display("recent packet %s", network.recent[i]);
  endfunction

  task finish(string test, bit counters = 1);
    int unsigned max_reads = 0;
    int unsigned max_writes = 0;
    int unsigned host_sent = 0;
    int unsigned ordered_reads = 0;
    int unsigned write_over_read = 0;
    int unsigned empty_beats = 0;
    host_stop();
    wait_quiet(200000);
    wait_cycles(4 * poll_period);
    if (counters) begin
      int unsigned totals[NumCounters];
      foreach (totals[n]) totals[n] = 0;
      check_counters();
      for (int e = 0; e < engines; e++)
        if (pins[e].rst_n === 1'b1 && fw[e].enabled) print_counters(e, totals);
      foreach (required[i])
        if (totals[required[i]] == 0)
          tb_error($sformatf("%s stayed 0 at every engine, so the test missed its purpose",
                             counter_name(required[i])));
    end
    scoreboard.final_check();
    for (int e = 0; e < engines; e++) begin
      if (memory[e].max_reads > max_reads) max_reads = memory[e].max_reads;
      if (memory[e].max_writes > max_writes) max_writes = memory[e].max_writes;
      host_sent += host[e].sent;
      ordered_reads += memory[e].ordered_reads;
      write_over_read += memory[e].write_over_read;
      empty_beats += memory[e].empty_beats;
    end
    result("collectives_passed", scoreboard.collectives_passed, "collectives");
    result("collectives_failed", scoreboard.collectives_failed, "collectives");
    result("completion_records", scoreboard.records, "records");
    result("bytes_checked", scoreboard.bytes_checked, "bytes");
    result("data_packets", scoreboard.data_packets, "packets");
    result("acks", scoreboard.control_packets[KindAck], "packets");
    result("waits", scoreboard.control_packets[KindWait], "packets");
    result("probes", scoreboard.control_packets[KindProbe], "packets");
    result("answers", scoreboard.control_packets[KindAnswer], "packets");
    result("aborts", scoreboard.control_packets[KindAbort], "packets");
    result("window_checks", network.window_checks, "packets");
    result("ack_checks", network.ack_checks, "packets");
    result("network_dropped", network.dropped, "packets");
    result("network_late", network.late, "packets");
    result("network_ejected_host", network.ejected_host, "packets");
    result("egress_longest_stall", network.longest_stall, "cycles");
    result("max_reads_outstanding", max_reads, "reads");
    result("max_writes_outstanding", max_writes, "writes");
    result("reads_checked_against_writes", ordered_reads, "reads");
    result("writes_over_pending_reads", write_over_read, "writes");
    result("write_beats_without_strobes", empty_beats, "beats");
    result("host_packets_sent", host_sent, "packets");
    result("host_packets_delivered", scoreboard.host_delivered, "packets");
    if (scoreboard.collectives_passed == 0) tb_error("no collective completed without error at every member");
    $display("test %s done at cycle %0d", test, now());
  endtask
endclass
