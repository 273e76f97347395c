// Engines of the network: memory models, engine firmware, collectives and their checks

class kz_tb_ar_env;
  typedef kz_ar_tb_pkg::kz_ar_tb_memory   memory_t;
  typedef kz_ar_tb_pkg::kz_ar_tb_apb      apb_t;
  typedef kz_ar_tb_pkg::kz_ar_tb_firmware firmware_t;
  typedef kz_ar_tb_pkg::kz_ar_tb_comm     comm_t;
  typedef kz_ar_tb_pkg::kz_ar_tb_coll     coll_t;

  kz_tb_env  env;
  int        count;
  memory_t   memory[];
  apb_t      apb[];
  firmware_t fw[];

  // Engine times and limits, written when a communicator is formed
  int unsigned retx_time = kz_ar_tb_pkg::DefaultRetxTime;
  int unsigned retry_limit = kz_ar_tb_pkg::DefaultRetryLimit;
  int unsigned recv_timeout = kz_ar_tb_pkg::DefaultRecvTimeout;
  int unsigned ack_coalesce = kz_ar_tb_pkg::DefaultAckCoalesce;

  // Collectives by number, and the completion polling
  coll_t       colls[int unsigned];
  int unsigned next_coll;
  int unsigned poll_period = 64;
  int unsigned irq_rise[];
  bit          polling[];
  int unsigned slot;
  int unsigned special_percent = 20;

  // Figures
  int unsigned records;
  int unsigned passed;
  int unsigned failed;
  longint unsigned bytes_checked;
  int unsigned mismatches;

  function new(kz_tb_env env);
    this.env = env;
    count = env.count;
    memory = new[count];
    apb = new[count];
    fw = new[count];
    irq_rise = new[count];
    polling = new[count];
    foreach (memory[i]) begin
      memory[i] = new(ar_vif[i], i);
      apb[i] = new(ar_vif[i], i);
      fw[i] = new(apb[i], i);
      ar_vif[i].axi_rsp = '0;
      ar_vif[i].apb_req = '0;
    end
  endfunction

  function int node(int index);
    return env.topo.nodes[index];
  endfunction

  function bit live(int index);
    return env.topo.alive(node(index)) && ar_vif[index].rst_n === 1'b1;
  endfunction

  // Memory models and completion polling, every clock
  task run();
    foreach (memory[i])
      fork
        automatic int index = i;
        poll(index);
      join_none
    forever begin
      @(posedge env.net.clk_i);
      foreach (memory[i]) memory[i].step();
    end
  endtask

  task poll(int index);
    int unsigned last_poll = 0;
    bit irq_q = 0;
    forever begin
      @(posedge env.net.clk_i);
      if (ar_vif[index].irq === 1'b1 && !irq_q) irq_rise[index] = env.net.cycle;
      irq_q = ar_vif[index].irq === 1'b1;
      if (!polling[index] || !live(index) || !fw[index].enabled) continue;
      if (irq_q || env.net.cycle - last_poll >= poll_period) begin
        drain_records(index);
        last_poll = env.net.cycle;
      end
    end
  endtask

  task drain_records(int index);
    bit valid;
    kz_ar_pkg::kz_ar_compl_t record;
    bit [31:0] irq_status;
    int unsigned stamp = irq_rise[index] != 0 ? irq_rise[index] : env.net.cycle;
    irq_rise[index] = 0;
    fw[index].read(kz_ar_tb_pkg::RegIrqStatus, irq_status);
    if (irq_status[kz_ar_tb_pkg::IrqCompletion])
      fw[index].write(kz_ar_tb_pkg::RegIrqStatus, 32'h1 << kz_ar_tb_pkg::IrqCompletion);
    do begin
      fw[index].pop_completion(valid, record);
      if (valid) on_record(index, record, stamp);
    end while (valid);
  endtask

  // Communicators: a complete grid of node indices, rank = x + kx * (y + ky * z)
  function comm_t make_comm(int unsigned kx, int unsigned ky, int unsigned kz, int members[$]);
    comm_t comm = new(kx, ky, kz, members, next_coll);
    return comm;
  endfunction

  // The torus itself, each ring a ring of physical neighbours
  function comm_t torus_comm();
    int members[$];
    foreach (env.topo.nodes[i]) members.push_back(i);
    return make_comm(env.kx, env.ky, env.kz, members);
  endfunction

  task program_member(comm_t comm, int rank);
    int index = comm.member[rank];
    fw[index].set_node(node(index));
    fw[index].set_comm(comm.size[0], comm.size[1], comm.size[2], comm.coord(rank, 0),
                       comm.coord(rank, 1), comm.coord(rank, 2));
    for (int dim = 0; dim < 3; dim++)
      fw[index].set_neighbours(dim, node(comm.neighbour(rank, dim, 1)),
                               node(comm.neighbour(rank, dim, -1)));
    fw[index].set_coll_start(comm.next_coll);
    fw[index].set_times(retx_time, retry_limit, recv_timeout, ack_coalesce);
    fw[index].write(kz_ar_tb_pkg::RegIrqEnable, 32'h1 << kz_ar_tb_pkg::IrqCompletion);
  endtask

  // Every member is set up and enabled before any member posts
  task form(comm_t comm);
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
            automatic int index = comm.member[r];
            begin
              fw[index].set_enable(1);
              polling[index] = 1;
            end
          join_none
        wait fork;
      end
    join
    $display("cycle %0d: communicator %s formed, next collective %0d", env.net.cycle,
             comm.describe(), comm.next_coll);
  endtask

  // Input data
  function bit [31:0] special_value(kz_ar_pkg::dtype_e dtype);
    bit [31:0] fp32[] = '{32'h00000000, 32'h80000000, 32'h00000001, 32'h80000001, 32'h007FFFFF,
                          32'h00800000, 32'h7F7FFFFF, 32'hFF7FFFFF, 32'h7F800000, 32'hFF800000,
                          32'h7FC00000, 32'h7F800001, 32'hFFC12345, 32'h3F800000, 32'h33800000,
                          32'h3F800001, 32'hBF800000, 32'h807FFFFF};
    bit [31:0] bf16[] = '{32'h0000, 32'h8000, 32'h0001, 32'h8001, 32'h007F, 32'h0080, 32'h7F7F,
                          32'hFF7F, 32'h7F80, 32'hFF80, 32'h7FC0, 32'h7F81, 32'hFFC1, 32'h3F80,
                          32'h3B80, 32'h3F81, 32'hBF80, 32'h807F};
    bit [31:0] int32[] = '{32'h00000000, 32'h00000001, 32'hFFFFFFFF, 32'h7FFFFFFF, 32'h80000000,
                           32'h80000001, 32'h7FFFFFFE, 32'h40000000};
    case (dtype)
      kz_ar_pkg::TypeInt32: return int32[$urandom_range(int32.size() - 1)];
      kz_ar_pkg::TypeFp32: return fp32[$urandom_range(fp32.size() - 1)];
      default: return bf16[$urandom_range(bf16.size() - 1)];
    endcase
  endfunction

  // Normal floats of moderate size, so that sums round often and rarely overflow
  function void fill(kz_ar_pkg::dtype_e dtype, int unsigned elements, ref byte unsigned data[]);
    int unsigned size = kz_ar_tb_pkg::type_bytes(dtype);
    data = new[elements * size];
    for (int unsigned i = 0; i < elements; i++) begin
      bit [31:0] value;
      if (special_percent != 0 && $urandom_range(99) < special_percent)
        value = special_value(dtype);
      else if (dtype == kz_ar_pkg::TypeInt32)
        value = $urandom();
      else if (dtype == kz_ar_pkg::TypeFp32)
        value = {1'($urandom_range(1)), 8'($urandom_range(134, 120)), 23'($urandom())};
      else
        value = {16'h0, 1'($urandom_range(1)), 8'($urandom_range(134, 120)), 7'($urandom())};
      for (int unsigned b = 0; b < size; b++) data[i*size+b] = value[8*b+:8];
    end
  endfunction

  // A collective on a communicator: addresses, inputs in memory and the reference model's
  // result at every member. Each collective gets its own 64 MiB slot of every memory.
  function coll_t make_coll(comm_t comm, int unsigned elements, kz_ar_pkg::dtype_e dtype,
                            kz_ar_pkg::op_e op, bit in_place = 0, string name = "");
    coll_t coll = new();
    kz_ar_ref_pkg::kz_ar_model model;
    coll.comm = comm;
    coll.number = comm.next_coll;
    comm.next_coll = (comm.next_coll + 1) % 65536;
    next_coll = comm.next_coll;
    coll.count = elements;
    coll.dtype = dtype;
    coll.op = op;
    coll.tag = $urandom();
    coll.name = name == "" ? (in_place ? "in place" : "apart") : name;
    coll_bytes[coll.number] = coll.bytes();

    model = new(comm.size[0], comm.size[1], comm.size[2]);
    foreach (comm.member[r]) begin
      int index = comm.member[r];
      bit [47:0] base = 48'h10_0000_0000 + 48'(slot) * 48'h400_0000;
      coll.src[index] = base + 128 * $urandom_range(255);
      coll.dst[index] = in_place ? coll.src[index] : base + 48'h200_0000 + 128 * $urandom_range(255);
      coll.inputs[index] = new();
      fill(dtype, elements, coll.inputs[index].data);
      memory[index].write_bytes(coll.src[index], coll.inputs[index].data);
      memory[index].allow(coll.dst[index], coll.dst[index] + coll.bytes());
      model.set_input(r, coll.inputs[index].data);
      coll.allowed[index] = kz_ar_tb_pkg::cause_bit(kz_ar_pkg::CauseNone);
    end
    slot = (slot + 1) % 256;
    model.run(dtype, op, elements, in_place);
    if (model.model_errors != 0)
      tb_error($sformatf("reference model: %0d errors", model.model_errors));
    foreach (comm.member[r]) begin
      int index = comm.member[r];
      coll.expected[index] = new();
      coll.expected[index].data = model.result(r);
    end
    colls[coll.number] = coll;
    return coll;
  endfunction

  task post(coll_t coll, int index);
    bit refused;
    int unsigned rung_at;
    fw[index].post(coll.src[index], coll.dst[index], coll.count, coll.dtype, coll.op, coll.tag,
                   refused, rung_at);
    coll.rung_at[index] = env.net.cycle;
    if (refused) tb_error($sformatf("node %03h: doorbell of %s refused", node(index), coll.describe()));
  endtask

  // Doorbells at every member, each after a random delay of up to stagger cycles
  task post_all(coll_t coll, int unsigned stagger = 0);
    fork
      begin
        foreach (coll.comm.member[r])
          fork
            automatic int index = coll.comm.member[r];
            begin
              if (stagger != 0) env.wait_cycles($urandom_range(stagger));
              post(coll, index);
            end
          join_none
        wait fork;
      end
    join
  endtask

  // Every live member has its record; a dead member owes none
  function bit coll_done(coll_t coll);
    foreach (coll.comm.member[r])
      if (live(coll.comm.member[r]) && !coll.done.exists(coll.comm.member[r])) return 0;
    return 1;
  endfunction

  task wait_coll(coll_t coll, int unsigned limit);
    int unsigned start = env.net.cycle;
    while (!coll_done(coll)) begin
      if (env.net.cycle - start > limit) begin
        tb_error($sformatf("%s: not complete at every member %0d cycles after the wait began",
                           coll.describe(), limit));
        report_hang(coll);
        return;
      end
      env.wait_cycles(16);
    end
  endtask

  task report_hang(coll_t coll);
    foreach (coll.comm.member[r]) begin
      int index = coll.comm.member[r];
      kz_ar_tb_firmware::status_t status;
      if (coll.done.exists(index) || !live(index)) continue;
      fw[index].read_status(status);
      $display("node %03h: enabled %0b halted %0b running %0b phase %0d step %0d queued %0d records %0d coll %0d, %0d reads and %0d writes outstanding",
               node(index), status.enabled, status.halted, status.running, status.phase,
               status.step, status.queued, status.records, status.coll, memory[index].reads_out,
               memory[index].writes_out);
      print_counters(index);
    end
  endtask

  // A completion record: the collective, tag and cause, and at a success the destination bytes
  function void on_record(int index, kz_ar_pkg::kz_ar_compl_t record, int unsigned cycle);
    coll_t coll;
    records++;
    if (!colls.exists(record.coll)) begin
      tb_error($sformatf("node %03h: completion record of collective %0d, which was never posted",
                         node(index), record.coll));
      return;
    end
    coll = colls[record.coll];
    if (coll.done.exists(index)) begin
      tb_error($sformatf("node %03h: second completion record of %s", node(index), coll.describe()));
      return;
    end
    if (!coll.allowed.exists(index)) begin
      tb_error($sformatf("node %03h: completion record of %s, which it is no member of", node(index),
                         coll.describe()));
      return;
    end
    coll.done[index] = 1;
    coll.seen[index] = record.cause;
    coll.done_at[index] = cycle;
    if (record.tag != coll.tag) begin
      tb_error($sformatf("node %03h: %s completed with tag %02h", node(index), coll.describe(),
                         record.tag));
      coll.failures++;
    end
    if (!(coll.allowed[index] & kz_ar_tb_pkg::cause_bit(record.cause))) begin
      tb_error($sformatf("node %03h: %s ended with %s, allowed causes %03h", node(index),
                         coll.describe(), record.cause.name(), coll.allowed[index]));
      coll.failures++;
    end
    if (record.cause == kz_ar_pkg::CauseNone && coll.check_data) check_result(index, coll);
    if (coll.complete()) begin
      if (coll.failures == 0) passed++;
      else failed++;
      $display("cycle %0d: %s done at every member, %0d failures", cycle, coll.describe(),
               coll.failures);
    end
  endfunction

  function void check_result(int index, coll_t coll);
    byte unsigned seen[];
    int wrong = 0;
    memory[index].read_bytes(coll.dst[index], coll.bytes(), seen);
    foreach (seen[i])
      if (seen[i] != coll.expected[index].data[i]) begin
        if (wrong == 0)
          tb_error($sformatf("node %03h: %s byte %0d of the destination is %02h, the reference gives %02h",
                             node(index), coll.describe(), i, seen[i],
                             coll.expected[index].data[i]));
        wrong++;
      end
    bytes_checked += seen.size();
    if (wrong != 0) begin
      mismatches += wrong;
      coll.failures++;
      tb_error($sformatf("node %03h: %s has %0d wrong bytes of %0d", node(index), coll.describe(),
                         wrong, seen.size()));
    end
  endfunction

  // Counters
  task read_counter(int index, int counter, output int unsigned value);
    fw[index].read_counter(counter, value);
  endtask

  task counter_total(int counter, output longint unsigned total);
    total = 0;
    foreach (fw[i]) begin
      int unsigned value;
      if (!live(i) || !fw[i].enabled) continue;
      read_counter(i, counter, value);
      total += value;
    end
  endtask

  task print_counters(int index);
    string line = "";
    for (int n = 0; n < kz_ar_pkg::NumCounters; n++) begin
      int unsigned value;
      read_counter(index, n, value);
      if (value != 0) line = {line, $sformatf(" %s=%0d", kz_ar_tb_pkg::counter_name(n), value)};
    end
    $display("node %03h engine counters:%s", node(index), line);
  endtask

  // Ejected engine packets against the router egress, and the collective bit of host packets,
  // which the host never sets
  task check_counters();
    foreach (fw[i]) begin
      int unsigned value;
      if (!live(i) || !fw[i].enabled) continue;
      read_counter(i, kz_ar_pkg::CntEjected, value);
      if (value != count_of(engine_ejected, i))
        tb_error($sformatf("node %03h: CNT_EJECTED %0d, the router ejected %0d engine packets there",
                           node(i), value, count_of(engine_ejected, i)));
      read_counter(i, kz_ar_pkg::CntHostCollBit, value);
      if (value != 0)
        tb_error($sformatf("node %03h: CNT_HOST_COLL_BIT %0d, no host packet had the bit set",
                           node(i), value));
      read_counter(i, kz_ar_pkg::CntMemError, value);
      if (value != 0) tb_error($sformatf("node %03h: CNT_MEM_ERROR %0d", node(i), value));
    end
  endtask

  // Memory rules broken at any node
  function int unsigned memory_errors();
    int unsigned total = 0;
    foreach (memory[i]) total += memory[i].rule_errors;
    return total;
  endfunction

  function void result(string name, real value, string unit);
    $display("RESULT %s = %0.3f %s", name, value, unit);
  endfunction

  function void target(string name, real value, string unit, real goal, bit at_most);
    bit met = at_most ? value <= goal : value >= goal;
    $display("RESULT %s = %0.3f %s (target %s %0.3f, %s)", name, value, unit,
             at_most ? "at most" : "at least", goal, met ? "met" : "missed");
    if (!met) tb_error($sformatf("%s missed its target", name));
  endfunction

  // Every posted collective complete, and the figures of the run
  task finish();
    longint unsigned retransmits;
    foreach (colls[number]) begin
      coll_t coll = colls[number];
      foreach (coll.comm.member[r]) begin
        int index = coll.comm.member[r];
        if (!coll.done.exists(index) && live(index))
          tb_error($sformatf("node %03h: no completion record of %s", node(index), coll.describe()));
      end
    end
    check_counters();
    for (int n = 0; n < kz_ar_pkg::NumCounters; n++) begin
      longint unsigned total;
      counter_total(n, total);
      result($sformatf("ar_%s", kz_ar_tb_pkg::counter_name(n)), total, "summed over the nodes");
    end
    counter_total(kz_ar_pkg::CntRetransmit, retransmits);
    result("ar_collectives_passed", passed, "collectives");
    result("ar_collectives_failed", failed, "collectives");
    result("ar_records", records, "records");
    result("ar_bytes_checked", bytes_checked, "bytes");
    result("ar_retransmits", retransmits, "packets");
    result("ar_engine_packets", engine_total(engine_sent), "packets");
    result("ar_engine_packets_ejected", engine_total(engine_ejected), "packets");
    if (passed == 0) tb_error("no collective completed at every member");
  endtask

  function longint unsigned engine_total(int unsigned counts[int]);
    longint unsigned total = 0;
    foreach (counts[i]) total += counts[i];
    return total;
  endfunction
endclass
