// Directed and random tests of the all-reduce engine, selected by +test=NAME

class kz_ar_tb_tests;
  kz_ar_tb_env env;

  // An empty member list makes a communicator of the first engines
  int first_engines[$];

  // Bounds of the testbench for waits that the specification does not time
  localparam int unsigned CollLimit = 400000;
  localparam int unsigned FormGap = 20;

  // Address carries: the boundaries a source (0) and a destination (1) of the current shape have
  // still to cross, and the buffers that crossed each boundary, by "k shape"
  localparam int unsigned CarryLow = 12;
  localparam int unsigned CarryHigh = 47;
  int unsigned carry_todo[2][$];
  int unsigned carry_hits[2][string];
  string       carry_shapes[$];
  int unsigned carry_runs;
  int unsigned carry_dst_reads_above;

  function new(kz_ar_tb_env env);
    this.env = env;
  endfunction

  static function bit known(string name);
    case (name)
      "ar_smoke", "ar_int32_sum", "ar_int32_max", "ar_int32_min", "ar_fp32_sum", "ar_fp32_max",
      "ar_fp32_min", "ar_bf16_sum", "ar_bf16_max", "ar_bf16_min", "ar_ring_1", "ar_ring_2", "ar_ring_3",
      "ar_ring_16", "ar_shape_4x4x1", "ar_shape_1x4x4", "ar_shape_4x1x4", "ar_copy", "ar_copy_in_place",
      "ar_in_place", "ar_apart", "ar_uneven", "ar_empty_chunks", "ar_back_to_back", "ar_grid_scattered",
      "ar_drop", "ar_reorder", "ar_late", "ar_transport_mix", "ar_late_doorbell", "ar_partner_behind",
      "ar_stale", "ar_ejected", "ar_err_retry", "ar_err_probe", "ar_err_memory_read",
      "ar_err_memory_write", "ar_err_descriptor", "ar_err_firmware", "ar_err_firmware_first", "ar_err_firmware_idle",
      "ar_err_flood_halt", "ar_reset_one", "ar_apb_first_cycle", "ar_regs", "ar_irq", "ar_host_coll_bit",
      "ar_random_1", "ar_random_2", "ar_random_3", "ar_random_4", "ar_random_5", "ar_random_6",
      "ar_drop_heavy", "ar_late_wait", "ar_host_load", "ar_backpressure", "ar_perf_bandwidth", "ar_perf_latency",
      "ar_comm_queue", "ar_retry_reply", "ar_fail_no_send", "ar_relay_halt_clear", "ar_ack_repeat",
      "ar_host_ninth_beat", "ar_reset_ready", "ar_retx_wrap", "ar_addr_carry",
      "ar_abort_held_packet", "ar_late_small_chunks", "ar_counters", "ar_flood_ring_one":
        return 1;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    int unsigned latency;
    if ($value$plusargs("mem_latency=%d", latency))
      for (int e = 0; e < env.engines; e++) env.memory[e].latency_mean = latency;
    $display("test %s, %0d engines, memory latency %0d", name, env.engines, env.memory[0].latency_mean);
    if (name != "ar_apb_first_cycle") env.reset_all();

    case (name)
      "ar_smoke": smoke();
      "ar_int32_sum": type_op(TypeInt32, OpSum);
      "ar_int32_max": type_op(TypeInt32, OpMax);
      "ar_int32_min": type_op(TypeInt32, OpMin);
      "ar_fp32_sum": type_op(TypeFp32, OpSum);
      "ar_fp32_max": type_op(TypeFp32, OpMax);
      "ar_fp32_min": type_op(TypeFp32, OpMin);
      "ar_bf16_sum": type_op(TypeBf16, OpSum);
      "ar_bf16_max": type_op(TypeBf16, OpMax);
      "ar_bf16_min": type_op(TypeBf16, OpMin);
      "ar_ring_1": shape(1, 4, 1, 3000, TypeFp32, OpSum);
      "ar_ring_2": shape(2, 1, 1, 3000, TypeFp32, OpSum);
      "ar_ring_3": shape(3, 1, 1, 3001, TypeInt32, OpSum);
      "ar_ring_16": shape(16, 1, 1, 8192, TypeFp32, OpSum);
      "ar_shape_4x4x1": shape(4, 4, 1, 8192, TypeFp32, OpSum);
      "ar_shape_1x4x4": shape(1, 4, 4, 8192, TypeBf16, OpSum);
      "ar_shape_4x1x4": shape(4, 1, 4, 8192, TypeInt32, OpMax);
      "ar_copy": copy(0);
      "ar_copy_in_place": copy(1);
      "ar_in_place": shape(2, 2, 2, 4000, TypeFp32, OpSum, 1);
      "ar_apart": shape(2, 2, 2, 4000, TypeFp32, OpSum, 0);
      "ar_uneven": uneven();
      "ar_empty_chunks": empty_chunks();
      "ar_back_to_back": back_to_back();
      "ar_grid_scattered": grid_scattered();
      "ar_addr_carry": addr_carry();
      "ar_drop": transport(20, 0, 0, 0);
      "ar_reorder": transport(0, 1, 0, 0);
      "ar_late": transport(0, 0, 10, 0);
      "ar_transport_mix": transport(10, 1, 5, 10);
      "ar_late_doorbell": late_doorbell();
      "ar_partner_behind": partner_behind();
      "ar_stale": stale();
      "ar_ejected": transport(0, 0, 0, 30);
      "ar_err_retry": dead_node(0);
      "ar_err_probe": dead_node(1);
      "ar_err_memory_read": memory_error(0, 5);
      "ar_err_memory_write": memory_error(1, 0);
      "ar_err_descriptor": bad_descriptor();
      "ar_err_firmware": firmware_abort(2);
      "ar_err_firmware_first": firmware_abort(0);
      "ar_err_firmware_idle": firmware_abort_idle();
      "ar_err_flood_halt": flood_halt();
      "ar_reset_one": reset_one();
      "ar_apb_first_cycle": apb_first_cycle();
      "ar_regs": regs();
      "ar_irq": irq();
      "ar_host_coll_bit": host_coll_bit();
      "ar_random_1": random_mix(6);
      "ar_random_2": random_mix(8);
      "ar_random_3": random_mix(10);
      "ar_random_4": random_mix(12);
      "ar_random_5": random_mix(12);
      "ar_random_6": random_mix(12);
      "ar_drop_heavy": transport(50, 0, 0, 0);
      "ar_late_wait": late_wait();
      "ar_host_load": host_load();
      "ar_backpressure": backpressure();
      "ar_perf_bandwidth": perf_bandwidth();
      "ar_perf_latency": perf_latency();
      "ar_comm_queue": comm_queue();
      "ar_retry_reply": retry_reply();
      "ar_fail_no_send": fail_no_send();
      "ar_relay_halt_clear": relay_halt_clear();
      "ar_ack_repeat": ack_repeat();
      "ar_host_ninth_beat": host_ninth_beat();
      "ar_reset_ready": reset_ready();
      "ar_retx_wrap": retx_wrap();
      "ar_counters": counters();
      "ar_flood_ring_one": flood_ring_one();
      "ar_abort_held_packet": abort_held_packet();
      "ar_late_small_chunks": late_small_chunks();
      default: begin
        tb_error($sformatf("unknown test %s", name));
        return;
      end
    endcase
    env.finish(name);
  endtask

  // Common steps
  function bit need(int unsigned engines, string what);
    if (env.engines >= engines) return 1;
    tb_error($sformatf("%s needs %0d engines, the build has %0d", what, engines, env.engines));
    return 0;
  endfunction

  // One collective on a fresh communicator of the first kx*ky*kz engines
  task shape(int unsigned kx, int unsigned ky, int unsigned kz, int unsigned count, dtype_e dtype, op_e op,
             bit in_place = 0, int unsigned special_percent = 0);
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    if (!need(kx * ky * kz, "shape")) return;
    comm = env.make_comm(kx, ky, kz, first_engines, $urandom_range(65535, 0));
    env.form(comm);
    coll = env.make_coll(comm, count, dtype, op, in_place ? "in place" : "apart", in_place,
                         special_percent);
    env.post_all(coll, 200);
    env.wait_coll(coll, CollLimit);
  endtask

  task smoke();
    shape(2, 1, 1, 256, TypeInt32, OpSum);
  endtask

  // Special values, then a vector of nothing else
  task type_op(dtype_e dtype, op_e op);
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    if (!need(4, "type test")) return;
    comm = env.make_comm(2, 2, 1);
    env.form(comm);
    coll = env.make_coll(comm, 1001, dtype, op, "special values", 0, 20);
    env.post_all(coll, 100);
    env.wait_coll(coll, CollLimit);
    coll = env.make_coll(comm, 640, dtype, op, "only special values", 1, 100);
    env.post_all(coll, 100);
    env.wait_coll(coll, CollLimit);
  endtask

  // Every ring of one: a copy, or nothing in place
  task copy(bit in_place);
    kz_ar_tb_comm comm = env.make_comm(1, 1, 1);
    int unsigned counts[] = '{1, 32, 33, 1000, 4096};
    env.form(comm);
    foreach (counts[i]) begin
      kz_ar_tb_coll coll = env.make_coll(comm, counts[i], i % 2 ? TypeBf16 : TypeFp32, OpSum,
                                         in_place ? "in place" : "copy", in_place);
      int unsigned writes = env.memory[0].write_count;
      env.post_all(coll);
      env.wait_coll(coll, CollLimit);
      if (in_place && env.memory[0].write_count != writes)
        tb_error($sformatf("in-place copy wrote %0d bursts", env.memory[0].write_count - writes));
    end
  endtask

  // Counts whose pieces and chunks do not divide evenly
  task uneven();
    kz_ar_tb_comm comm;
    int unsigned counts[] = '{1, 31, 33, 97, 1000, 1025, 3001};
    if (!need(3, "uneven")) return;
    comm = env.make_comm(3, 1, 1);
    env.form(comm);
    foreach (counts[i]) begin
      kz_ar_tb_coll coll = env.make_coll(comm, counts[i], dtype_e'(i % 3), OpSum, "uneven", i % 2);
      env.post_all(coll, 50);
      env.wait_coll(coll, CollLimit);
    end
  endtask

  // Fewer pieces than ranks leave chunks empty
  task empty_chunks();
    kz_ar_tb_comm comm;
    int unsigned counts[] = '{1, 32, 64, 96, 200};
    if (!need(16, "empty chunks")) return;
    comm = env.make_comm(16, 1, 1);
    env.form(comm);
    foreach (counts[i]) begin
      kz_ar_tb_coll coll = env.make_coll(comm, counts[i], TypeFp32, OpSum, "ring of 16");
      env.post_all(coll, 50);
      env.wait_coll(coll, CollLimit);
    end
    comm = env.make_comm(4, 2, 2, first_engines, comm.next_coll);
    env.form(comm);
    foreach (counts[i]) begin
      kz_ar_tb_coll coll = env.make_coll(comm, counts[i], TypeInt32, OpMin, "4x2x2");
      env.post_all(coll, 50);
      env.wait_coll(coll, CollLimit);
    end
  endtask

  // Four queued at once, then four more as the first ones finish
  task back_to_back();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll colls[$];
    if (!need(4, "back to back")) return;
    comm = env.make_comm(2, 2, 1, first_engines, 16'hFFFE);
    env.form(comm);
    for (int i = 0; i < 8; i++) begin
      colls.push_back(env.make_coll(comm, $urandom_range(3000, 1), dtype_e'($urandom_range(2, 0)),
                                    op_e'($urandom_range(2, 0)), "queued", $urandom_range(1, 0)));
      if (i >= 4) env.wait_coll(colls[i-4], CollLimit);
      env.post_all(colls[i], 20);
    end
    foreach (colls[i]) if (error_count == 0) env.wait_coll(colls[i], CollLimit);
  endtask

  // A grid on node numbers scattered over the 12-bit space, ranks in shuffled engine order
  task grid_scattered();
    int unsigned nodes[$];
    int members[$];
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    int kx = 7;
    int ky = env.engines / 7;
    if (!need(14, "grid")) return;
    while (nodes.size() < env.engines) begin
      int unsigned node = $urandom_range(4095, 0);
      if (!(node inside {nodes})) nodes.push_back(node);
    end
    env.network.set_nodes(nodes);
    for (int e = 0; e < kx * ky; e++) members.push_back(e);
    members.shuffle();
    $display("grid %0dx%0dx1 on nodes %p, ranks on engines %p", kx, ky, nodes, members);
    comm = env.make_comm(kx, ky, 1, members);
    env.form(comm);
    coll = env.make_coll(comm, 5000, TypeFp32, OpSum, "scattered grid");
    env.post_all(coll, 300);
    env.wait_coll(coll, CollLimit);
    coll = env.make_coll(comm, 333, TypeBf16, OpMax, "scattered grid", 1, 20);
    env.post_all(coll, 300);
    env.wait_coll(coll, CollLimit);
  endtask

  // Sources and destinations that straddle a multiple of 2^k, with every k from 12 to 47 crossed
  // by a source and by a destination on a copy, on rings of two to four and on a 2x2x1 grid. A
  // source starts at address 0 and buffers end at the top of the space. Collectives run one at a
  // time, so every read must fall in the running one's source or destination.
  task addr_carry();
    kz_ar_tb_comm comm;
    int unsigned in_place_counts[] = '{333, 250, 900};
    if (!need(4, "address carry")) return;
    for (int e = 0; e < 4; e++) env.memory[e].keep_log = 1;
    carry_runs = 0;
    carry_dst_reads_above = 0;

    // Copies, the first from address 0 to a buffer that ends at 2^48
    comm = env.make_comm(1, 1, 1, first_engines, $urandom_range(65535, 0));
    env.form(comm);
    carry_fill(comm);
    env.place_src[0] = 0;
    env.place_dst[0] = top_buffer(96 * 4);
    carry_run(comm, 96, TypeFp32, 0);
    carry_sweep(comm);

    // Rings of two to four, each with one sum in place
    for (int k = 2; k <= 4; k++) begin
      comm = env.make_comm(k, 1, 1, first_engines, comm.next_coll);
      env.form(comm);
      carry_fill(comm);
      if (k == 2) begin
        env.place_src[1] = top_buffer(128 * 4);
        env.place_dst[0] = 48'h80;
        carry_run(comm, 128, TypeInt32, 0);
      end
      carry_sweep(comm);
      carry_run(comm, in_place_counts[k-2], k == 3 ? TypeInt32 : TypeFp32, 1);
    end

    // Grid, where the Y phases read and write the chunks that X left in the destination
    comm = env.make_comm(2, 2, 1, first_engines, comm.next_coll);
    env.form(comm);
    carry_fill(comm);
    env.place_src[0] = 0;
    env.place_dst[3] = top_buffer(480 * 4);
    carry_run(comm, 480, TypeInt32, 0);
    carry_sweep(comm);
    carry_run(comm, 700, TypeFp32, 1);
    env.place_src[2] = top_buffer(96 * 4);
    carry_run(comm, 96, TypeInt32, 1);

    // Buffers across each boundary, by shape
    begin
      string shapes = "";
      foreach (carry_shapes[i]) shapes = {shapes, " ", carry_shapes[i]};
      $display("buffers across 2^k as sources and as destinations, on%s", shapes);
    end
    for (int k = CarryLow; k <= CarryHigh; k++) begin
      string line = $sformatf("2^%0d:", k);
      for (int role = 0; role < 2; role++) begin
        line = {line, role ? " destinations" : " sources"};
        foreach (carry_shapes[i]) begin
          string key = $sformatf("%0d %s", k, carry_shapes[i]);
          int unsigned hits = carry_hits[role].exists(key) ? carry_hits[role][key] : 0;
          line = {line, $sformatf(" %0d", hits)};
          if (hits == 0)
            tb_error($sformatf("no %s on %s straddled a multiple of 2^%0d", role ? "destination" : "source",
                               carry_shapes[i], k));
        end
      end
      $display("%s", line);
    end
    $display("%0d collectives, %0d reads of apart destinations above their boundary", carry_runs,
             carry_dst_reads_above);
    if (carry_dst_reads_above == 0) tb_error("no destination was read back above its boundary");
    for (int e = 0; e < 4; e++) env.memory[e].keep_log = 0;
  endtask

  function void carry_fill(kz_ar_tb_comm comm);
    carry_shapes.push_back(comm.describe());
    for (int role = 0; role < 2; role++) begin
      carry_todo[role].delete();
      for (int k = CarryLow; k <= CarryHigh; k++) carry_todo[role].push_back(k);
      carry_todo[role].shuffle();
    end
  endfunction

  // Apart sums of uneven counts until sources and destinations have crossed every boundary. Every
  // third one with more than one member runs with the router taking beats on 30% of cycles, so that
  // the forward queue fills and pieces are read back from the destination.
  task carry_sweep(kz_ar_tb_comm comm);
    int unsigned counts[] = '{301, 555, 77, 1001, 640, 479, 150, 777, 1023, 613, 999};
    while (carry_todo[0].size() != 0 || carry_todo[1].size() != 0) begin
      int unsigned count = counts[carry_runs % counts.size()];
      dtype_e dtype = carry_runs % 5 == 4 ? TypeBf16 : dtype_e'(carry_runs % 2);
      carry_run(comm, count, dtype, 0, comm.count() > 1 && carry_runs % 3 == 2 ? 30 : 100);
    end
  endtask

  // One sum, every buffer that the caller did not place straddling a boundary. A source takes the
  // next boundary from its own list, and so does a destination, unless it would overlap the source.
  task carry_run(kz_ar_tb_comm comm, int unsigned count, dtype_e dtype, bit in_place,
                 int unsigned ingress_percent = 100);
    int unsigned bytes = count * type_bytes(dtype);
    int unsigned pieces = (bytes + PieceBytes - 1) / PieceBytes;
    kz_ar_tb_coll coll;
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      int unsigned k;
      bit [47:0] dst;
      if (!env.place_src.exists(e))
        env.place_src[e] = straddle(in_place ? $urandom_range(CarryHigh, CarryLow) : next_boundary(0), pieces);
      if (in_place || env.place_dst.exists(e)) continue;
      k = next_boundary(1);
      dst = straddle(k, pieces);
      while (overlap(env.place_src[e], dst, bytes)) begin
        carry_todo[1].push_back(k);
        k = next_boundary(1);
        dst = straddle(k, pieces);
      end
      env.place_dst[e] = dst;
    end
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      if (!in_place && overlap(env.place_src[e], env.place_dst[e], bytes))
        tb_error($sformatf("engine %0d: source %012h and destination %012h placed over each other", e,
                           env.place_src[e], env.place_dst[e]));
    end

    foreach (comm.member[r]) begin
      env.memory[comm.member[r]].read_log.delete();
      env.memory[comm.member[r]].write_log.delete();
    end
    env.network.ingress_ready_percent = ingress_percent;
    carry_runs++;
    coll = env.make_coll(comm, count, dtype, OpSum, in_place ? "in place" : "apart", in_place);
    env.post_all(coll, 50);
    env.wait_coll(coll, CollLimit);
    env.network.ingress_ready_percent = 100;
    foreach (comm.member[r]) carry_check(coll, comm.member[r], in_place);
  endtask

  // A random boundary once the list is empty
  function int unsigned next_boundary(int role);
    if (carry_todo[role].size() == 0) return $urandom_range(CarryHigh, CarryLow);
    return carry_todo[role].pop_front();
  endfunction

  // Starts one to pieces - 1 pieces below a multiple of 2^k. The bits above k are random or zero.
  function bit [47:0] straddle(int unsigned k, int unsigned pieces);
    bit [47:0] boundary = 48'(1) << k;
    if (k < CarryHigh && $urandom_range(1, 0)) boundary |= 48'({$urandom(), $urandom()} << (k + 1));
    return boundary - PieceBytes * $urandom_range(pieces - 1, 1);
  endfunction

  function bit [47:0] top_buffer(int unsigned bytes);
    return 48'hFFFF_FFFF_FFFF - bytes + 1;
  endfunction

  function bit overlap(bit [47:0] a, bit [47:0] b, int unsigned bytes);
    return a < 49'(b) + bytes && b < 49'(a) + bytes;
  endfunction

  function bit in_buffer(bit [47:0] addr, bit [47:0] low, int unsigned bytes);
    return addr >= low && addr < 49'(low) + bytes;
  endfunction

  // Highest bit that the addresses of a buffer carry into, or -1 below CarryLow
  function int carry_bit(bit [47:0] low, int unsigned bytes);
    bit [47:0] flips = low ^ (low + bytes - 1);
    for (int k = CarryHigh; k >= int'(CarryLow); k--) if (flips[k]) return k;
    return -1;
  endfunction

  // Bursts of one member below and above the boundary of each buffer. A read outside both buffers
  // fails here, and a write outside the destination fails in the memory model.
  function void carry_check(kz_ar_tb_coll coll, int e, bit in_place);
    kz_ar_tb_memory memory = env.memory[e];
    int unsigned bytes = coll.bytes();
    string line = $sformatf("collective %0d engine %0d, %0d bytes:", coll.number, e, bytes);
    foreach (memory.read_log[i]) begin
      bit [47:0] addr = memory.read_log[i];
      if (!in_buffer(addr, coll.src[e], bytes) && !in_buffer(addr, coll.dst[e], bytes))
        tb_error($sformatf("engine %0d: read at %012h outside source %012h and destination %012h of %s", e, addr,
                           coll.src[e], coll.dst[e], coll.describe()));
    end
    for (int role = 0; role < (in_place ? 1 : 2); role++) begin
      bit [47:0] low = role ? coll.dst[e] : coll.src[e];
      int k = carry_bit(low, bytes);
      bit [48:0] boundary;
      int unsigned reads[2] = '{0, 0};
      int unsigned writes[2] = '{0, 0};
      bit destination = role == 1 || in_place;
      string name = in_place ? "buffer" : role ? "destination" : "source";
      if (k < 0) begin
        line = {line, $sformatf(" %s %012h crosses no boundary from 2^%0d,", name, low, CarryLow)};
        continue;
      end
      boundary = (49'(low) | ((49'(1) << k) - 1)) + 1;
      foreach (memory.read_log[i])
        if (in_buffer(memory.read_log[i], low, bytes)) reads[memory.read_log[i] >= boundary]++;
      foreach (memory.write_log[i])
        if (in_buffer(memory.write_log[i], low, bytes)) writes[memory.write_log[i] >= boundary]++;
      line = {line, $sformatf(" %s %012h across 2^%0d after %0d pieces, reads %0d+%0d, writes %0d+%0d,", name, low,
                              k, (boundary - low) / PieceBytes, reads[0], reads[1], writes[0], writes[1])};
      if (role == 0 && (reads[0] == 0 || reads[1] == 0))
        tb_error($sformatf("engine %0d: %s read %0d times below and %0d times above 2^%0d", e, name, reads[0],
                           reads[1], k));
      if (destination && (writes[0] == 0 || writes[1] == 0))
        tb_error($sformatf("engine %0d: %s written %0d times below and %0d times above 2^%0d", e, name, writes[0],
                           writes[1], k));
      if (role == 1) carry_dst_reads_above += reads[1];
      for (int seen = 0; seen < 2; seen++)
        if (seen == role || in_place) begin
          string key = $sformatf("%0d %s", k, coll.comm.describe());
          carry_hits[seen][key] = carry_hits[seen].exists(key) ? carry_hits[seen][key] + 1 : 1;
        end
    end
    $display("%s", line.substr(0, line.len() - 2));
  endfunction

  // Drops, reordering, late copies and ejection in the network, short timers so that
  // retransmission and probes happen often
  task transport(int unsigned drop_permille, bit reorder, int unsigned late_permille, int unsigned eject_permille);
    kz_ar_tb_comm comm;
    if (!need(8, "transport")) return;
    // The retransmit time stays above the longest round trip of the network model
    env.retx_time = reorder ? 1024 : 256;
    env.recv_timeout = 2 * env.retx_time;
    env.retry_limit = 8;
    env.network.drop_permille = drop_permille;
    env.network.reorder = reorder;
    if (reorder) env.network.delay_max = 300;
    env.network.late_permille = late_permille;
    env.network.late_min = 600;
    env.network.late_max = 3000;
    env.network.eject_permille = eject_permille;
    if (drop_permille != 0) env.required.push_back(CntRetransmit);
    if (late_permille != 0) env.required.push_back(CntDuplicate);
    if (eject_permille != 0) env.required.push_back(CntEjected);
    comm = env.make_comm(2, 2, 2);
    env.form(comm);
    env.host_traffic(comm.member, 5);
    for (int i = 0; i < 3; i++) begin
      kz_ar_tb_coll coll = env.make_coll(comm, 2000 + 1111 * i, dtype_e'(i), OpSum, "transport", i == 1);
      env.post_all(coll, 200);
      env.wait_coll(coll, CollLimit);
    end
  endtask

  // One member rings ten retry periods after the others
  task late_doorbell();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    int unsigned period;
    if (!need(4, "late doorbell")) return;
    env.retx_time = 256;
    env.retry_limit = 4;
    period = env.retx_time * env.retry_limit;
    comm = env.make_comm(4, 1, 1);
    env.form(comm);
    coll = env.make_coll(comm, 3000, TypeFp32, OpSum, "late doorbell");
    env.required.push_back(CntWaitSent);
    for (int r = 0; r < 3; r++) env.post(coll, comm.member[r]);
    env.wait_cycles(10 * period);
    env.post(coll, comm.member[3]);
    env.wait_coll(coll, CollLimit);
  endtask

  // A member with slow memory that rings late runs several phases behind its ring partners
  task partner_behind();
    kz_ar_tb_comm comm;
    if (!need(8, "partner behind")) return;
    comm = env.make_comm(2, 2, 2);
    env.form(comm);
    env.memory[comm.member[7]].latency_mean = 1200;
    env.required.push_back(CntWaitSent);
    for (int i = 0; i < 2; i++) begin
      kz_ar_tb_coll coll = env.make_coll(comm, 6000, TypeFp32, OpSum, "partner behind");
      for (int r = 0; r < 7; r++) env.post(coll, comm.member[r]);
      env.wait_cycles(3000);
      env.post(coll, comm.member[7]);
      env.wait_coll(coll, CollLimit);
    end
  endtask

  // Data packets of an old collective delivered while a later one runs: counted stale, dropped
  task stale();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll colls[3];
    int unsigned counted[MaxEngines];
    int unsigned injected[MaxEngines];
    if (!need(4, "stale")) return;
    comm = env.make_comm(2, 2, 1);
    env.form(comm);
    env.required.push_back(CntStale);
    env.network.record_coll = comm.next_coll;
    for (int i = 0; i < 3; i++) colls[i] = env.make_coll(comm, 2000, TypeFp32, OpSum, "stale");
    env.post_all(colls[0], 50);
    env.wait_coll(colls[0], CollLimit);
    env.network.record_coll = -1;
    env.post_all(colls[1], 50);
    env.wait_coll(colls[1], CollLimit);
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      env.fw[e].read_counter(CntStale, counted[e]);
      injected[e] = 0;
    end
    env.post_all(colls[2], 50);
    foreach (env.network.recorded[i]) begin
      kz_ar_tb_packet packet = env.network.recorded[i];
      int to = env.network.index_of[packet.dest()];
      env.network.inject(to, packet, $urandom_range(1500, 10));
      injected[to]++;
    end
    $display("%0d data packets of collective %0d delivered again during collective %0d",
             env.network.recorded.size(), colls[0].number, colls[2].number);
    env.wait_coll(colls[2], CollLimit);
    env.wait_quiet(20000);
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      int unsigned after;
      env.fw[e].read_counter(CntStale, after);
      if (after - counted[e] != injected[e])
        tb_error($sformatf("engine %0d: CNT_STALE rose by %0d for %0d stale packets", e, after - counted[e],
                           injected[e]));
    end
  endtask

  // Causes that a member of a failing collective may end with
  function void expect_failure(kz_ar_tb_coll coll, int engine, int unsigned mask);
    coll.allowed[engine] = mask;
  endfunction

  // The reference model's outcome of a fault narrows the causes the test allows. A culprit that
  // the model gives no record keeps the test's own mask.
  function void model_outcome(kz_ar_tb_coll coll, kz_ar_fault_e fault, int culprit);
    kz_ar_model model = new(coll.comm.size[0], coll.comm.size[1], coll.comm.size[2]);
    int unsigned culprits[$];
    culprits.push_back(culprit);
    foreach (coll.comm.member[r])
      model.comm.set_node(coll.comm.coord(r, 0), coll.comm.coord(r, 1), coll.comm.coord(r, 2),
                          env.network.node_of[coll.comm.member[r]]);
    foreach (coll.comm.member[r]) begin
      kz_ar_expect_t outcome = model.expected_status(r, fault, culprits, 1'b1);
      int e = coll.comm.member[r];
      if (!outcome.record) continue;
      if ((coll.allowed[e] & outcome.causes) == 0)
        tb_error($sformatf("engine %0d: the test allows causes %03h, the reference model %03h", e, coll.allowed[e],
                           outcome.causes));
      else coll.allowed[e] &= outcome.causes;
    end
  endfunction

  // Every member halted with the failed collective number
  task check_halted(kz_ar_tb_comm comm, int unsigned coll, int skip = -1);
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      kz_ar_tb_firmware::status_t status;
      kz_ar_tb_firmware::error_info_t info;
      if (e == skip) continue;
      env.fw[e].read_status(status);
      env.fw[e].read_error(info);
      if (!status.halted) tb_error($sformatf("engine %0d not halted after collective %0d failed", e, coll));
      if (!info.valid || info.coll != coll[15:0])
        tb_error($sformatf("engine %0d: ERR_INFO valid %b coll %0d, expected collective %0d", e, info.valid,
                           info.coll, coll));

      // Every halt follows an error, and a halt by abort packet also shows the abort
      begin
        bit [31:0] irq_status;
        env.fw[e].read(RegIrqStatus, irq_status);
        if (!irq_status[IrqHalted])
          tb_error($sformatf("engine %0d: IRQ_STATUS %03b without the halted bit", e, irq_status[2:0]));
        if (info.cause == CauseAbortPkt && !irq_status[IrqAbort])
          tb_error($sformatf("engine %0d: halted by an abort packet, IRQ_STATUS %03b", e, irq_status[2:0]));
      end
    end
  endtask

  task error_info(int e, output kz_ar_tb_firmware::error_info_t info);
    env.fw[e].read_error(info);
    $display("engine %0d: ERR_INFO coll %0d phase %0d step %0d cause %s remote %s peer %03h origin %03h", e,
             info.coll, info.phase, info.step, info.cause.name(), info.remote.name(), info.peer, info.origin);
  endtask

  // Halt clear everywhere, a new collective number, and a collective that must complete
  task recover(kz_ar_tb_comm comm, int unsigned first_coll, int reprogram = -1);
    kz_ar_tb_coll coll;
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      kz_ar_tb_firmware::error_info_t info;
      env.network.dead[e] = 0;
      if (e == reprogram) begin
        env.program_member(comm, r);
        env.fw[e].set_enable(1);
      end
      env.fw[e].halt_clear();
      env.fw[e].read_error(info);
      if (info.valid) tb_error($sformatf("engine %0d: ERR_INFO still valid after halt_clear", e));
    end
    comm.next_coll = first_coll;
    foreach (comm.member[r]) env.fw[comm.member[r]].set_coll_start(first_coll);
    coll = env.make_coll(comm, 2500, TypeFp32, OpSum, "after recovery");
    env.post_all(coll, 50);
    env.wait_coll(coll, CollLimit);
  endtask

  // A member cut off in mid-collective. Its predecessor finds it by the retry limit; with a
  // short receive timeout at its successor, that one finds it by the probe limit first.
  task dead_node(bit probe);
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    int dead;
    int pred;
    int succ;
    int unsigned died_at;
    int unsigned bound;
    int finder;
    kz_ar_tb_firmware::error_info_t info;
    if (!need(4, "dead node")) return;
    env.retx_time = probe ? 4096 : 256;
    env.retry_limit = 4;
    env.recv_timeout = probe ? 4096 : 1024;
    comm = env.make_comm(4, 1, 1);
    env.form(comm);
    dead = comm.member[2];
    pred = comm.member[1];
    succ = comm.member[3];
    if (probe) begin
      env.fw[succ].write(RegRecvTimeout, 128);
      env.fw[succ].write(RegRetryLimit, 2);
    end
    coll = env.make_coll(comm, 16000, TypeInt32, OpSum, probe ? "dead predecessor" : "dead successor");
    foreach (comm.member[r]) expect_failure(coll, comm.member[r], cause_bit(CauseAbortPkt));
    expect_failure(coll, dead, AnyFailure);
    finder = probe ? succ : pred;
    expect_failure(coll, finder, cause_bit(probe ? CauseProbeLimit : CauseRetryLimit));
    model_outcome(coll, FaultSilent, 2);
    env.post_all(coll, 20);
    env.wait_cycles(600);
    env.network.dead[dead] = 1;
    died_at = now();
    $display("cycle %0d: node %03h (engine %0d) cut off", died_at, env.network.node_of[dead], dead);
    env.wait_coll(coll, CollLimit);

    // Survivors halt within the specification's bound after the death
    bound = env.recv_timeout + 2 * env.retry_limit * env.retx_time + 2000;
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      if (e == dead || !coll.done.exists(e)) continue;
      if (coll.done_at[e] - died_at > bound + env.poll_period)
        tb_error($sformatf("engine %0d ended collective %0d %0d cycles after the death, bound %0d", e, coll.number,
                           coll.done_at[e] - died_at, bound));
    end
    check_halted(comm, coll.number);
    error_info(finder, info);
    if (info.peer != env.network.node_of[dead])
      tb_error($sformatf("engine %0d: ERR_PEER peer %03h, expected the dead node %03h", finder, info.peer,
                         env.network.node_of[dead]));
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      if (e == dead || e == finder) continue;
      error_info(e, info);
      if (info.cause == CauseAbortPkt && info.origin != env.network.node_of[finder])
        tb_error($sformatf("engine %0d: abort origin %03h, expected %03h", e, info.origin,
                           env.network.node_of[finder]));
    end
    recover(comm, coll.number + 100);
  endtask

  // A memory error response at one member
  task memory_error(bit on_write, int rank);
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    int origin;
    kz_ar_tb_firmware::error_info_t info;
    if (!need(8, "memory error")) return;
    comm = env.make_comm(2, 2, 2);
    env.form(comm);
    origin = comm.member[rank];
    coll = env.make_coll(comm, 8000, TypeFp32, OpSum, on_write ? "write error" : "read error");
    foreach (comm.member[r]) expect_failure(coll, comm.member[r], cause_bit(CauseAbortPkt) | cause_bit(CauseNone));
    expect_failure(coll, origin, cause_bit(CauseMemory));
    model_outcome(coll, FaultMemory, rank);
    if (on_write) env.memory[origin].write_error_at = env.memory[origin].write_count + 30;
    else env.memory[origin].read_error_at = env.memory[origin].read_count + 40;
    env.post_all(coll, 20);
    env.wait_coll(coll, CollLimit);
    env.memory[origin].write_error_at = 0;
    env.memory[origin].read_error_at = 0;
    check_halted(comm, coll.number);
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      error_info(e, info);
      if (e == origin && info.cause != CauseMemory)
        tb_error($sformatf("engine %0d: ERR_INFO cause %s, expected CauseMemory", e, info.cause.name()));
      if (e != origin && info.cause == CauseAbortPkt &&
          (info.origin != env.network.node_of[origin] || info.remote != CauseMemory))
        tb_error($sformatf("engine %0d: abort from %03h with remote cause %s, expected %03h and CauseMemory", e,
                           info.origin, info.remote.name(), env.network.node_of[origin]));
    end
    recover(comm, coll.number + 1);
  endtask

  // Descriptors that break a rule, posted at one member of a pair; the other ends by abort
  task bad_descriptor();
    kz_ar_tb_comm comm;
    string names[] = '{"misaligned source", "misaligned destination", "zero count", "type 3", "op 3",
                       "overlapping ranges", "ring of 17", "rank past size"};
    if (!need(2, "bad descriptor")) return;
    comm = env.make_comm(2, 1, 1, first_engines, 100);
    env.form(comm);
    foreach (names[v]) begin
      kz_ar_tb_coll coll = env.make_coll(comm, 500, TypeFp32, OpSum, names[v]);
      int bad = comm.member[1];
      bit [47:0] src = coll.src[bad];
      bit [47:0] dst = coll.dst[bad];
      int unsigned count = coll.count;
      dtype_e dtype = coll.dtype;
      op_e op = coll.op;
      bit refused;
      int unsigned rung_at;
      expect_failure(coll, bad, cause_bit(CauseDescriptor));
      expect_failure(coll, comm.member[0], cause_bit(CauseAbortPkt));
      case (v)
        0: src += 64;
        1: dst += 32;
        2: count = 0;
        3: dtype = dtype_e'(3);
        4: op = op_e'(3);
        5: dst = src + 128;
        6: env.fw[bad].set_comm(17, 1, 1, 1, 0, 0);
        default: env.fw[bad].set_comm(2, 1, 1, 2, 0, 0);
      endcase
      env.post(coll, comm.member[0]);
      env.fw[bad].post(src, dst, count, dtype, op, coll.tag, refused, rung_at);
      if (refused) tb_error($sformatf("doorbell of the %s descriptor refused", names[v]));
      env.wait_coll(coll, CollLimit, names[v]);
      check_halted(comm, coll.number);

      // Doorbells are refused while halted
      env.fw[bad].post(coll.src[bad], coll.dst[bad], 32, TypeFp32, OpSum, 8'h55, refused, rung_at);
      if (!refused) tb_error("doorbell taken while halted");
      if (v >= 6) env.fw[bad].set_comm(2, 1, 1, 1, 0, 0);
      recover(comm, comm.next_coll + 7);
    end
  endtask

  // CTRL.abort at one member in mid-collective
  task firmware_abort(int rank);
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    kz_ar_tb_firmware::error_info_t info;
    int origin;
    if (!need(4, "firmware abort")) return;
    comm = env.make_comm(4, 1, 1);
    env.form(comm);
    origin = comm.member[rank];
    coll = env.make_coll(comm, 20000, TypeFp32, OpSum, "firmware abort");
    foreach (comm.member[r]) expect_failure(coll, comm.member[r], cause_bit(CauseAbortPkt));
    expect_failure(coll, origin, cause_bit(CauseFirmware));
    model_outcome(coll, FaultFirmware, rank);
    env.post_all(coll, 20);
    env.wait_cycles(1500);
    env.fw[origin].abort();
    env.wait_coll(coll, CollLimit);
    check_halted(comm, coll.number);
    foreach (comm.member[r]) begin
      error_info(comm.member[r], info);
      if (comm.member[r] != origin && info.origin != env.network.node_of[origin])
        tb_error($sformatf("engine %0d: abort origin %03h, expected %03h", comm.member[r], info.origin,
                           env.network.node_of[origin]));
    end
    recover(comm, coll.number + 1);
  endtask

  // CTRL.abort with nothing running halts the engine until halt_clear
  task firmware_abort_idle();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    kz_ar_tb_firmware::status_t status;
    bit refused;
    int unsigned rung_at;
    if (!need(2, "firmware abort when idle")) return;
    comm = env.make_comm(2, 1, 1);
    env.form(comm);
    env.fw[0].abort();
    env.fw[0].read_status(status);
    if (!status.halted) tb_error("engine 0 not halted by CTRL.abort with nothing running");
    env.fw[0].post(48'h1000, 48'h2000, 32, TypeFp32, OpSum, 8'h11, refused, rung_at);
    if (!refused) tb_error("doorbell taken while halted");
    env.fw[0].halt_clear();
    env.fw[0].read_status(status);
    if (status.halted) tb_error("engine 0 still halted after halt_clear");
    coll = env.make_coll(comm, 1000, TypeInt32, OpMax, "after idle abort");
    env.post_all(coll, 20);
    env.wait_coll(coll, CollLimit);
  endtask

  // Abort flood with two more descriptors queued at every member, halt everywhere, then halt
  // clear and a new collective
  task flood_halt();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll colls[3];
    int origin;
    if (!need(8, "flood")) return;
    comm = env.make_comm(2, 2, 2, first_engines, 16'hFFF0);
    env.form(comm);
    origin = comm.member[3];
    for (int i = 0; i < 3; i++) colls[i] = env.make_coll(comm, 6000, TypeFp32, OpSum, "flood");
    foreach (comm.member[r]) begin
      expect_failure(colls[0], comm.member[r], cause_bit(CauseAbortPkt) | cause_bit(CauseNone));
      expect_failure(colls[1], comm.member[r], cause_bit(CauseAbortPkt) | cause_bit(CauseFlushed));
      expect_failure(colls[2], comm.member[r], cause_bit(CauseAbortPkt) | cause_bit(CauseFlushed));
    end
    expect_failure(colls[0], origin, cause_bit(CauseMemory));
    expect_failure(colls[1], origin, cause_bit(CauseFlushed));
    expect_failure(colls[2], origin, cause_bit(CauseFlushed));
    env.memory[origin].read_error_at = env.memory[origin].read_count + 60;
    for (int i = 0; i < 3; i++) env.post_all(colls[i]);
    for (int i = 0; i < 3; i++) env.wait_coll(colls[i], CollLimit);
    env.memory[origin].read_error_at = 0;
    check_halted(comm, colls[0].number);
    recover(comm, colls[2].number + 1);
  endtask

  // Reset of one member in mid-collective: it comes back disabled and answers with aborts
  task reset_one();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    int victim;
    if (!need(4, "reset one")) return;
    env.retx_time = 512;
    comm = env.make_comm(2, 2, 1);
    env.form(comm);
    victim = comm.member[3];
    coll = env.make_coll(comm, 16000, TypeFp32, OpSum, "reset of one member");
    foreach (comm.member[r])
      expect_failure(coll, comm.member[r], cause_bit(CauseAbortPkt) | cause_bit(CauseRetryLimit) |
                     cause_bit(CauseProbeLimit));
    env.post_all(coll, 20);
    env.wait_cycles(1200);
    env.scoreboard.owed[victim].delete();
    env.pins[victim].rst_n <= 1'b0;
    env.wait_cycles(20);
    env.pins[victim].rst_n <= 1'b1;
    env.fw[victim].enabled = 0;
    coll.done[victim] = 1;
    coll.seen[victim] = CauseDisabled;
    env.wait_coll(coll, CollLimit);
    check_halted(comm, coll.number, victim);
    recover(comm, coll.number + 1, victim);
  endtask

  // APB transfer whose setup phase is the first cycle out of reset
  task apb_first_cycle();
    bit [31:0] data;
    bit slverr;
    for (int e = 0; e < env.engines; e++) env.pins[e].rst_n <= 1'b0;
    env.wait_cycles(8);
    for (int e = 1; e < env.engines; e++) env.pins[e].rst_n <= 1'b1;
    env.apb[0].transfer_at_release(1'b0, RegId, '0, data, slverr);
    if (slverr || data != IdValue)
      tb_error($sformatf("ID read in the first cycle after reset: %08h, PSLVERR %b", data, slverr));
    env.pins[0].rst_n <= 1'b0;
    env.wait_cycles(4);
    env.apb[0].transfer_at_release(1'b1, RegNode, 32'h5A5, data, slverr);
    if (slverr) tb_error("NODE write in the first cycle after reset refused");
    env.fw[0].read(RegNode, data);
    if (data[11:0] != 12'h5A5) tb_error($sformatf("NODE reads %03h after a write in the first cycle", data[11:0]));
    smoke();
  endtask

  // Register defaults, read-back and refusals
  task regs();
    bit [31:0] data;
    bit slverr;
    kz_ar_tb_comm comm;
    kz_ar_tb_coll colls[$];
    kz_ar_tb_firmware::status_t status;
    int accepted = 0;
    bit [11:0] unmapped[] = '{12'h034, 12'h038, 12'h05C, 12'h064, 12'h078, 12'h088, 12'h0FC, 12'h148, 12'hFFC};
    bit [11:0] read_only[] = '{RegId, RegStatus, RegCompl, RegErrInfo, RegErrPeer};
    bit [11:0] default_addrs[] = '{RegId, RegCtrl, RegRetxTime, RegRetryLimit, RegRecvTimeout, RegAckCoalesce,
                                   RegIrqEnable, RegErrInfo, RegCompl};
    bit [31:0] default_values[] = '{IdValue, 0, DefaultRetxTime, DefaultRetryLimit, DefaultRecvTimeout,
                                    DefaultAckCoalesce, 0, 0, 0};

    foreach (default_addrs[i]) begin
      env.fw[0].read(default_addrs[i], data);
      if (data != default_values[i])
        tb_error($sformatf("register %03h reads %08h after reset, expected %08h", default_addrs[i], data,
                           default_values[i]));
    end
    env.fw[0].read_status(status);
    if (status.enabled || status.halted || status.running || status.queued != 0 || status.records != 0)
      tb_error("STATUS not idle after reset");

    // Read-back of the writable registers
    begin
      bit [11:0] addrs[] = '{RegNode, RegComm, RegNbrX, RegNbrY, RegNbrZ, RegCollStart, RegRetxTime, RegRetryLimit,
                             RegRecvTimeout, RegAckCoalesce, RegDescSrcLo, RegDescSrcHi, RegDescDstLo,
                             RegDescDstHi, RegDescCount, RegDescCtrl};
      bit [31:0] masks[] = '{32'h00000FFF, 32'h0FFF7FFF, 32'h0FFF0FFF, 32'h0FFF0FFF, 32'h0FFF0FFF, 32'h0000FFFF,
                             32'h000FFFFF, 32'h000000FF, 32'h000FFFFF, 32'h000000FF, 32'hFFFFFFFF, 32'h0000FFFF,
                             32'hFFFFFFFF, 32'h0000FFFF, 32'h0FFFFFFF, 32'h0000FF0F};
      foreach (addrs[i]) begin
        bit [31:0] value = $urandom() & masks[i];
        if (addrs[i] == RegRetxTime || addrs[i] == RegRecvTimeout) value |= 32'h400;
        if (addrs[i] == RegRetryLimit) value |= 32'h1;
        if (addrs[i] == RegComm) value = 32'h0_321_0C42;
        env.fw[0].write(addrs[i], value);
        env.fw[0].read(addrs[i], data);
        if ((data & masks[i]) != value)
          tb_error($sformatf("register %03h reads %08h after a write of %08h", addrs[i], data, value));
      end
    end

    // Refusals
    foreach (unmapped[i]) begin
      env.fw[0].try_write(unmapped[i], 32'h1, slverr);
      if (!slverr) tb_error($sformatf("write to unmapped %03h taken", unmapped[i]));
      env.apb[0].transfer(1'b0, unmapped[i], '0, data, slverr);
      if (!slverr) tb_error($sformatf("read of unmapped %03h taken", unmapped[i]));
    end
    foreach (read_only[i]) begin
      env.fw[0].try_write(read_only[i], 32'hFFFF_FFFF, slverr);
      if (!slverr) tb_error($sformatf("write to read-only %03h taken", read_only[i]));
    end

    // Queue full and COLL_START while running, on a pair whose second member never posts
    env.reset_all();
    comm = env.make_comm(2, 1, 1);
    env.form(comm);
    for (int i = 0; i < KzArDefaultCfg.DescDepth + 2; i++) begin
      kz_ar_tb_coll coll = env.make_coll(comm, 300, TypeInt32, OpSum, "queue", 0, 0, 0);
      bit refused;
      int unsigned rung_at;
      env.fw[0].post(coll.src[0], coll.dst[0], coll.count, coll.dtype, coll.op, coll.tag, refused, rung_at);
      if (refused) begin
        comm.next_coll--;
        break;
      end
      accepted++;
      coll.rung_at[0] = rung_at;
      colls.push_back(coll);
    end
    $display("engine 0 took %0d descriptors before refusing the doorbell", accepted);
    if (accepted < KzArDefaultCfg.DescDepth || accepted > KzArDefaultCfg.DescDepth + 1)
      tb_error($sformatf("engine 0 took %0d descriptors with a queue of %0d", accepted, KzArDefaultCfg.DescDepth));
    env.fw[0].try_write(RegCollStart, 32'h1234, slverr);
    if (!slverr) tb_error("COLL_START write taken while a collective runs");
    foreach (colls[i]) begin
      env.scoreboard.expect_record(0, colls[i]);
      env.scoreboard.expect_record(1, colls[i]);
      env.post(colls[i], 1);
    end
    foreach (colls[i]) env.wait_coll(colls[i], CollLimit);
  endtask

  // Interrupt of completion records, without the poller
  task irq();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    bit [31:0] data;
    bit valid;
    kz_ar_compl_t record;
    if (!need(2, "irq")) return;
    comm = env.make_comm(2, 1, 1);
    env.form(comm);
    env.polling[0] = 0;
    env.fw[0].write(RegIrqEnable, 32'h0);
    coll = env.make_coll(comm, 700, TypeBf16, OpMin, "irq");
    env.post_all(coll);
    env.wait_cycles(20000);
    if (env.pins[0].irq !== 1'b0) tb_error("irq high with IRQ_ENABLE clear");
    env.fw[0].read(RegIrqStatus, data);
    if (!data[IrqCompletion]) tb_error("IRQ_STATUS completion bit clear after a completion");
    env.fw[0].write(RegIrqEnable, 32'h1);
    env.wait_cycles(2);
    if (env.pins[0].irq !== 1'b1) tb_error("irq low with a completion pending and enabled");
    env.fw[0].write(RegIrqStatus, 32'h1);
    env.wait_cycles(2);
    if (env.pins[0].irq !== 1'b0) tb_error("irq still high after the completion bit was cleared");
    env.fw[0].pop_completion(valid, record);
    if (!valid) tb_error("no completion record at engine 0");
    else env.scoreboard.on_record(0, record, now());
    env.fw[0].pop_completion(valid, record);
    if (valid) tb_error("a second completion record at engine 0");
    env.polling[0] = 1;
  endtask

  // Host packets with the collective bit set during a collective
  task host_coll_bit();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    if (!need(4, "host traffic")) return;
    comm = env.make_comm(4, 1, 1);
    env.form(comm);
    env.host_traffic(comm.member, 25, 20);
    env.required.push_back(CntHostCollBit);
    env.network.eject_host_permille = 20;
    coll = env.make_coll(comm, 12000, TypeFp32, OpSum, "host traffic");
    env.post_all(coll, 100);
    env.wait_coll(coll, CollLimit);
  endtask

  // Every wait held back long enough to reach its sender in a later phase or collective, with
  // doorbells far apart so that members wait for each other
  task late_wait();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll colls[$];
    if (!need(4, "late waits")) return;
    env.retx_time = 512;
    env.recv_timeout = 1024;
    env.retry_limit = 8;
    env.network.late_permille = 1000;
    env.network.late_kinds = 1 << KindWait;
    env.network.late_min = 800;
    env.network.late_max = 2500;
    env.required.push_back(CntWaitSent);
    comm = env.make_comm(1, 4, 1);
    env.form(comm);
    for (int i = 0; i < 8; i++) begin
      colls.push_back(env.make_coll(comm, $urandom_range(3000, 200), TypeBf16, OpMin, "late waits"));
      if (i >= KzArDefaultCfg.DescDepth) env.wait_coll(colls[i-KzArDefaultCfg.DescDepth], CollLimit);
      env.post_all(colls[i], 2500);
    end
    foreach (colls[i]) env.wait_coll(colls[i], CollLimit);
  endtask

  // Host traffic of 0.2 flits per node and cycle on 4x4 engines during a collective
  task host_load();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    if (!need(16, "host load")) return;
    comm = env.make_comm(4, 4, 1);
    env.form(comm);
    env.host_traffic(comm.member, 40);
    env.wait_cycles(500);
    coll = env.make_coll(comm, 32768, TypeFp32, OpSum, "host load");
    env.post_all(coll, 100);
    env.wait_coll(coll, CollLimit);
  endtask

  // Slow, stalling memory and a slow host egress on every engine
  task backpressure();
    kz_ar_tb_comm comm;
    if (!need(8, "backpressure")) return;
    for (int e = 0; e < env.engines; e++) begin
      env.memory[e].latency_mean = 300;
      env.memory[e].aw_ready_percent = 30;
      env.memory[e].w_ready_percent = 30;
      env.memory[e].ar_ready_percent = 30;
      env.memory[e].r_valid_percent = 30;
      env.memory[e].b_valid_percent = 30;
      env.host[e].ready_percent = 20;
    end
    env.network.ingress_ready_percent = 50;
    comm = env.make_comm(2, 2, 2);
    env.form(comm);
    env.host_traffic(comm.member, 10);
    for (int i = 0; i < 3; i++) begin
      kz_ar_tb_coll coll = env.make_coll(comm, 3000 + 2000 * i, dtype_e'(i), op_e'(i), "backpressure", i == 2);
      env.post_all(coll, 500);
      env.wait_coll(coll, CollLimit);
    end
  endtask

  // Random shapes, types, counts and network faults on a fixed seed
  task random_mix(int collectives);
    kz_ar_tb_comm comm;
    kz_ar_tb_coll colls[$];
    int members[$];
    int unsigned kx;
    int unsigned ky;
    int unsigned kz;
    do begin
      kx = $urandom_range(4, 1);
      ky = $urandom_range(4, 1);
      kz = $urandom_range(2, 1);
    end while (kx * ky * kz > env.engines || kx * ky * kz < 2);
    for (int e = 0; e < env.engines; e++) members.push_back(e);
    members.shuffle();
    members = members[0:kx*ky*kz-1];
    env.retx_time = 512;
    env.recv_timeout = 1024;
    env.retry_limit = 8;
    env.ack_coalesce = $urandom_range(1, 0) ? $urandom_range(64, 0) : DefaultAckCoalesce;
    env.network.delay_min = $urandom_range(20, 1);
    env.network.delay_max = env.network.delay_min + $urandom_range(60, 0);
    env.network.reorder = $urandom_range(1, 0);
    env.network.drop_permille = $urandom_range(1, 0) ? $urandom_range(20, 1) : 0;
    env.network.eject_permille = $urandom_range(1, 0) ? $urandom_range(20, 1) : 0;
    env.network.late_permille = $urandom_range(1, 0) ? $urandom_range(10, 1) : 0;
    env.network.late_min = 500;
    env.network.late_max = 2000;
    for (int e = 0; e < env.engines; e++) env.memory[e].latency_mean = $urandom_range(200, 20);
    $display("random mix: %0dx%0dx%0d on engines %p, delay %0d..%0d, reorder %0d, drop %0d, eject %0d, late %0d per mille, ack coalescing %0d",
             kx, ky, kz, members, env.network.delay_min, env.network.delay_max, env.network.reorder,
             env.network.drop_permille, env.network.eject_permille, env.network.late_permille, env.ack_coalesce);
    comm = env.make_comm(kx, ky, kz, members, $urandom_range(65535, 0));
    env.form(comm);
    env.host_traffic(members, $urandom_range(20, 0), 5);
    // At most the queue's depth of descriptors is posted ahead of the oldest unfinished one. Once
    // a check has failed, the rest would only pile up refusals and time-outs.
    for (int i = 0; i < collectives && error_count == 0; i++) begin
      colls.push_back(env.make_coll(comm, $urandom_range(6000, 1), dtype_e'($urandom_range(2, 0)),
                                    op_e'($urandom_range(2, 0)), "random", $urandom_range(1, 0), 10));
      if (i >= KzArDefaultCfg.DescDepth) env.wait_coll(colls[i-KzArDefaultCfg.DescDepth], CollLimit);
      env.post_all(colls[i], $urandom_range(2000, 0));
      if ($urandom_range(1, 0)) env.wait_coll(colls[i], CollLimit);
    end
    foreach (colls[i]) env.wait_coll(colls[i], CollLimit);
  endtask

  // Bus bandwidth of a 1 MiB fp32 sum on 4x4 engines, from the last doorbell to the last record
  task perf_bandwidth();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    int unsigned first;
    int unsigned last;
    int unsigned count = 262144;
    real moved;
    if (!need(16, "bandwidth")) return;
    void'($value$plusargs("count=%d", count));
    env.poll_period = 4096;
    comm = env.make_comm(4, 4, 1);
    env.form(comm);
    coll = env.make_coll(comm, count, TypeFp32, OpSum, "bandwidth");
    env.post_all(coll);
    env.wait_coll(coll, 4000000);
    if (!coll.complete()) return;
    first = 0;
    last = 0;
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      if (coll.rung_at[e] > first) first = coll.rung_at[e];
      if (coll.done_at[e] > last) last = coll.done_at[e];
    end
    moved = 2.0 * (comm.count() - 1) / comm.count() * coll.bytes();
    env.result("bandwidth_cycles", last - first, "cycles");
    env.result("bus_bandwidth", moved / (last - first), "bytes/cycle/node");
  endtask

  // Time of a 256-byte all-reduce on 4x4 engines
  task perf_latency();
    kz_ar_tb_comm comm;
    if (!need(16, "latency")) return;
    comm = env.make_comm(4, 4, 1);
    env.form(comm);
    for (int i = 0; i < 3; i++) begin
      kz_ar_tb_coll coll = env.make_coll(comm, 64, TypeFp32, OpSum, "256 bytes");
      int unsigned first = 0;
      int unsigned last = 0;
      env.post_all(coll);
      env.wait_coll(coll, CollLimit);
      if (!coll.complete()) return;
      foreach (comm.member[r]) begin
        int e = comm.member[r];
        if (coll.rung_at[e] > first) first = coll.rung_at[e];
        if (coll.done_at[e] > last) last = coll.done_at[e];
      end
      env.result($sformatf("allreduce_256_bytes_%0d", i), last - first, "cycles");
    end
  endtask

  // Logged engine packets of one kind from an engine, for one collective number
  function void logged(int e, kind_e kind, int unsigned coll, ref kz_ar_tb_packet found[$]);
    found.delete();
    foreach (env.network.log[i]) begin
      kz_ar_tb_packet packet = env.network.log[i];
      if (packet.from == e && packet.kind() == kind && packet.coll() == coll) found.push_back(packet);
    end
  endfunction

  // Cycle of the first data packet of a collective from an engine, 0 if none came in time
  task wait_first_data(int e, int unsigned coll, int unsigned limit, output int unsigned taken_at);
    kz_ar_tb_packet found[$];
    int unsigned start = now();
    taken_at = 0;
    while (now() - start < limit) begin
      logged(e, KindData, coll, found);
      if (found.size() != 0) begin
        taken_at = found[0].taken_at;
        return;
      end
      env.wait_cycles(1);
    end
    tb_error($sformatf("engine %0d sent no data packet of collective %0d within %0d cycles", e, coll, limit));
  endtask

  // Logged data packets of a collective from an engine that repeat an earlier send, in the order
  // the router took them
  function void resent(int e, int unsigned coll, ref kz_ar_tb_packet again[$]);
    kz_ar_tb_packet found[$];
    bit sent[int unsigned];
    again.delete();
    logged(e, KindData, coll, found);
    foreach (found[i]) begin
      int unsigned key = (found[i].phase() << 24) | found[i].data_fields().seq;
      if (sent.exists(key)) again.push_back(found[i]);
      sent[key] = 1;
    end
  endfunction

  // Data packets sent again, grouped into bursts that start more than half a period apart
  function void retransmissions(int e, int unsigned coll, int unsigned period, ref int unsigned bursts[$]);
    kz_ar_tb_packet again[$];
    int unsigned last = 0;
    bursts.delete();
    resent(e, coll, again);
    foreach (again[i]) begin
      if (bursts.size() == 0 || again[i].taken_at > last + period / 2) bursts.push_back(again[i].taken_at);
      last = again[i].taken_at;
    end
  endfunction

  // A communicator change at engine 0 while it runs a collective, with the next descriptor
  // queued behind it. Engines 0 and 1 form a ring along X, engines 2 and 0 one along Y.
  task comm_queue();
    kz_ar_tb_comm first;
    kz_ar_tb_comm second;
    kz_ar_tb_coll colls[2];
    kz_ar_tb_firmware::status_t status;
    kz_ar_tb_packet found[$];
    int unsigned misdirected = 0;
    if (!need(3, "communicator change")) return;
    env.network.keep_log = 1;
    first = env.make_comm(2, 1, 1, '{0, 1}, $urandom_range(65535, 0));
    second = env.make_comm(1, 2, 1, '{2, 0}, (first.next_coll + 1) % 65536);
    env.form(first);
    env.program_member(second, 0);
    env.fw[2].set_enable(1);
    colls[0] = env.make_coll(first, 8000, TypeFp32, OpSum, "first ring");
    colls[1] = env.make_coll(second, 3000, TypeInt32, OpMax, "second ring");
    env.post_all(colls[0], 20);
    env.wait_cycles(300);

    // Settings of the second ring at engine 0, then its descriptor, all while the first runs
    env.fw[0].set_comm(1, 2, 1, 0, 1, 0);
    for (int d = 0; d < 3; d++)
      env.fw[0].set_neighbours(d, env.network.node_of[second.neighbour(1, d, 1)],
                               env.network.node_of[second.neighbour(1, d, -1)]);
    env.post(colls[1], 0);
    env.fw[0].read_status(status);
    if (!status.running || status.coll != colls[0].number[15:0])
      tb_error($sformatf("engine 0 no longer runs collective %0d when the second one is queued (coll %0d)",
                         colls[0].number, status.coll));
    env.post(colls[1], 2);
    env.wait_coll(colls[0], CollLimit);
    env.wait_coll(colls[1], 100000);

    // Every data packet of the second collective from engine 0 goes to engine 2
    logged(0, KindData, colls[1].number, found);
    foreach (found[i])
      if (found[i].dest() != env.network.node_of[2]) begin
        if (misdirected == 0)
          tb_error($sformatf("engine 0: %s, expected destination %03h of the second ring", found[i].describe(),
                             env.network.node_of[2]));
        misdirected++;
      end
    $display("engine 0 sent %0d data packets of the second collective, %0d outside its ring", found.size(),
             misdirected);
    if (found.size() == 0) tb_error("engine 0 sent no data packet of the second collective");
  endtask

  // Retransmission counting with replies between expiries. The successor of engine 0 takes
  // nothing, and the testbench sends the replies in its name.
  task retry_reply();
    int unsigned offsets[] = '{3, 50, 90};
    if (!need(2, "retry counting")) return;
    foreach (offsets[i]) retry_silent(1, 100, 0, offsets[i], KindAck, 1);
    retry_silent(1, 100, 0, 50, KindWait, 1);
    retry_silent(2, 400, 1, 100, KindAck, 3);
    retry_silent(2, 400, 1, 100, KindWait, 3);
    env.reset_all();
    retry_busy();
  endtask

  // One reply of the stream, either the given cycles after the first data packet or after the
  // first retransmission, then silence. Each reply keeps the next expiry from counting, so the
  // collective ends RETRY_LIMIT counted expiries after the first one not preceded by a reply.
  task retry_silent(int unsigned limit, int unsigned period, bit after_expiry, int unsigned offset, kind_e kind,
                    int unsigned expected_bursts);
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    kz_ar_tb_packet aborts[$];
    kz_ar_tb_packet reply;
    int unsigned bursts[$];
    string times = "";
    int unsigned first_data;
    int unsigned anchor;
    string name = $sformatf("%s %0d cycles after the %s, RETRY_LIMIT %0d", kind.name(), offset,
                            after_expiry ? "first retransmission" : "first data packet", limit);
    env.reset_all();
    env.network.log.delete();
    env.network.keep_log = 1;
    env.network.dead[1] = 1;
    env.memory[0].latency_mean = 2;
    env.retx_time = period;
    env.retry_limit = limit;
    env.recv_timeout = 20'hFFFFF;
    comm = env.make_comm(2, 1, 1, first_engines, $urandom_range(65535, 0));
    env.program_member(comm, 0);
    env.fw[0].set_enable(1);
    coll = env.make_coll(comm, 256, TypeInt32, OpSum, name, 0, 0, 0);
    coll.allowed[0] = cause_bit(CauseRetryLimit);
    env.scoreboard.expect_record(0, coll);
    coll.done[1] = 1;
    coll.seen[1] = CauseRetryLimit;
    env.post(coll, 0);
    wait_first_data(0, coll.number, 5000, first_data);
    anchor = first_data;
    if (after_expiry) begin
      int unsigned start = now();
      do begin
        env.wait_cycles(1);
        retransmissions(0, coll.number, period, bursts);
      end while (bursts.size() == 0 && now() - start < 4 * period);
      if (bursts.size() == 0) tb_error($sformatf("%s: no retransmission", name));
      else anchor = bursts[0];
    end
    if (anchor + offset > now()) env.wait_cycles(anchor + offset - now());

    // An ack with count 0 and an empty bitmap has every field zero, like a wait
    reply = kz_ar_tb_packet::control(kind, env.network.node_of[1], env.network.node_of[0], coll.number, 0);
    env.network.schedule(0, reply, 0);
    env.wait_coll(coll, 20 * period + 5000, name);

    retransmissions(0, coll.number, period, bursts);
    logged(0, KindAbort, coll.number, aborts);
    foreach (bursts[i]) times = {times, $sformatf(" %0d", bursts[i])};
    $display("%s: first data packet in cycle %0d, reply in %0d, retransmissions from cycles%s, abort in %0d", name,
             first_data, reply.arrived_at, times, aborts.size() != 0 ? aborts[0].taken_at : 0);
    if (bursts.size() != expected_bursts)
      tb_error($sformatf("%s: %0d expiries sent packets again before the end, expected %0d", name, bursts.size(),
                         expected_bursts));
    if (aborts.size() == 0) tb_error($sformatf("%s: no abort sent", name));
    else if (bursts.size() != 0 && (aborts[0].taken_at < bursts[$] + period / 2 ||
                                    aborts[0].taken_at > bursts[$] + period + period / 2))
      tb_error($sformatf("%s: abort in cycle %0d, not one period of %0d after the last retransmission in %0d", name,
                         aborts[0].taken_at, period, bursts[$]));
    env.network.dead[1] = 0;
    env.network.keep_log = 0;
    env.memory[0].latency_mean = 100;
  endtask

  // A live successor that answers every burst with a wait and acknowledges it much later: every
  // expiry follows a wait, so the collective completes even with a RETRY_LIMIT of 1
  task retry_busy();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    env.retx_time = 200;
    env.retry_limit = 1;
    env.recv_timeout = 4096;
    env.network.ack_to_wait = 1;
    env.network.ack_hold = 250;
    // Fast memory, so that the resend of each expiry leaves before the held ack arrives
    for (int e = 0; e < 2; e++) env.memory[e].latency_mean = 4;
    env.required.push_back(CntRetransmit);
    env.required.push_back(CntWaitRecv);
    comm = env.make_comm(2, 1, 1, first_engines, $urandom_range(65535, 0));
    env.form(comm);
    // Engine 1 runs ahead into phases whose early packets get no reply while engine 0 waits, so
    // only engine 0 keeps the limit of 1
    env.fw[1].write(RegRetryLimit, 8);
    coll = env.make_coll(comm, 3000, TypeFp32, OpSum, "busy successor");
    env.post_all(coll, 20);
    env.wait_coll(coll, CollLimit);
    env.network.ack_to_wait = -1;
    for (int e = 0; e < 2; e++) env.memory[e].latency_mean = 100;
  endtask

  // The successor of engine 0 in a ring of three stops answering while engine 0 has a window in
  // flight and the router takes beats at half rate, so that retransmission bursts overlap when
  // RETRY_LIMIT ends the collective. The scoreboard checks that at most the data packet whose head
  // is already in the output stage reaches the router after that expiry, and none after the
  // aborts. Memory that answers slowly leaves reads of the stream outstanding at the failure.
  task fail_no_send();
    int unsigned mute_after[] = '{120, 200, 280};
    int unsigned busy = 0;
    if (!need(3, "sends after a failure")) return;
    foreach (mute_after[i]) begin
      fail_silent(10, 120, mute_after[i], busy);
      fail_silent(150, 300, mute_after[i], busy);
    end
    if (busy == 0) tb_error("no failing expiry found engine 0 sending, so the test missed its purpose");
  endtask

  task fail_silent(int unsigned latency_min, int unsigned latency_max, int unsigned mute_after,
                   inout int unsigned busy);
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    kz_ar_tb_packet found[$];
    int unsigned first_data;
    int unsigned expiry;
    int unsigned near = 0;
    env.reset_all();
    env.retx_time = 200;
    env.recv_timeout = 200;
    env.retry_limit = 3;
    for (int e = 0; e < 3; e++) begin
      env.memory[e].latency_min = latency_min;
      env.memory[e].latency_max = latency_max;
    end
    env.network.log.delete();
    env.network.keep_log = 1;
    env.network.ingress_ready_percent = 50;
    comm = env.make_comm(3, 1, 1, first_engines, $urandom_range(65535, 0));
    env.form(comm);
    // Engine 2 must not find its silent predecessor by the probe limit before engine 0 fails
    env.fw[2].write(RegRecvTimeout, 20'hFFFFF);
    coll = env.make_coll(comm, 4000, TypeInt32, OpSum, "silent successor");
    expect_failure(coll, 0, cause_bit(CauseRetryLimit));
    expect_failure(coll, 1, AnyFailure);
    expect_failure(coll, 2, cause_bit(CauseAbortPkt) | cause_bit(CauseProbeLimit));
    env.post_all(coll);
    wait_first_data(0, coll.number, 5000, first_data);
    if (first_data + mute_after > now()) env.wait_cycles(first_data + mute_after - now());
    env.network.mute[1] = 1;
    $display("cycle %0d: engine 1 answers nothing from now on", now());
    env.wait_coll(coll, CollLimit);

    // The failure should find a burst still running
    if (!env.scoreboard.failed_at[0].exists(coll.number)) begin
      tb_error("engine 0 sent no abort for RETRY_LIMIT that the scoreboard could place");
    end else begin
      expiry = env.scoreboard.failed_at[0][coll.number];
      logged(0, KindData, coll.number, found);
      foreach (found[i]) if (found[i].shown_at + 60 >= expiry && found[i].shown_at <= expiry) near++;
      foreach (env.network.log[i])
        if (env.network.log[i].from == 0 && env.network.log[i].kind() inside {KindData, KindAbort} &&
            env.network.log[i].shown_at + env.retx_time >= expiry)
          $display("cycle %0d: engine 0 presented %s, taken in cycle %0d", env.network.log[i].shown_at,
                   env.network.log[i].describe(), env.network.log[i].taken_at);
      $display("engine 0 failed at the expiry near cycle %0d with %0d data packets in the 60 cycles before it", expiry,
               near);
      if (near != 0) busy++;
    end
    check_halted(comm, coll.number);
    env.network.mute[1] = 0;
    env.network.keep_log = 0;
    env.network.ingress_ready_percent = 100;
    for (int e = 0; e < 3; e++) env.memory[e].latency_max = 0;
    recover(comm, coll.number + 1);
  endtask

  // Halt clear at engine 0 and an abort packet for a new number around it. Engine 1 is its
  // neighbour and takes the relays without answering.
  task relay_halt_clear();
    if (!need(2, "relay at a halt clear")) return;
    for (int full = 0; full < 2; full++) relay_sweep(full);
    env.reset_all();
    shape(2, 1, 1, 256, TypeInt32, OpSum);
  endtask

  // Outcome of each arrival: before the clear, in its cycle, or after it. Before the clear the
  // abort is relayed unless four numbers are remembered, and the clear then empties the memory.
  // In the clear's cycle it is relayed and remembered and does not halt. After it, it is relayed,
  // remembered and halts. A second copy after the clear shows whether n + 1 is remembered, and
  // with it three new numbers fill the memory.
  task relay_sweep(bit full);
    typedef enum int {Before, Same, After, Other} outcome_e;
    int offsets[$];
    outcome_e outcomes[$];
    int unsigned same_count = 0;
    int last = Before;
    for (int delay = 0; delay <= 12; delay++) begin
      int offset;
      int unsigned relays;
      bit halted;
      int unsigned copy_relays;
      int unsigned later_relays;
      outcome_e outcome;
      relay_case(full, delay, offset, relays, halted, copy_relays, later_relays);
      if (later_relays != 3) outcome = Other;
      else if (relays == (full ? 0 : 1) && !halted && copy_relays == 1) outcome = Before;
      else if (relays == 1 && !halted && copy_relays == 0) outcome = Same;
      else if (relays == 1 && halted && copy_relays == 0) outcome = After;
      else outcome = Other;
      $display("%s memory, abort taken %0d cycles from the clear: relayed %0d times, halted %0d, second copy relayed %0d times, %0d of 6 new numbers relayed: %s",
               full ? "full" : "free", offset, relays, halted, copy_relays, later_relays, outcome.name());
      if (outcome == Other)
        tb_error($sformatf("%s memory, abort taken %0d cycles from the clear: relayed %0d times, halted %0d, second copy relayed %0d times, %0d of 6 new numbers relayed",
                           full ? "full" : "free", offset, relays, halted, copy_relays, later_relays));
      offsets.push_back(offset);
      outcomes.push_back(outcome);
    end

    // Sorted by arrival, the outcomes run from before to after with exactly one in the clear's cycle
    for (int i = 0; i < offsets.size(); i++)
      for (int j = i + 1; j < offsets.size(); j++)
        if (offsets[j] < offsets[i]) begin
          int o = offsets[i];
          outcome_e c = outcomes[i];
          offsets[i] = offsets[j];
          outcomes[i] = outcomes[j];
          offsets[j] = o;
          outcomes[j] = c;
        end
    foreach (outcomes[i]) begin
      if (outcomes[i] == Other) continue;
      if (int'(outcomes[i]) < last)
        tb_error($sformatf("%s memory: abort taken %0d cycles from the clear counts as %s after a later class",
                           full ? "full" : "free", offsets[i], outcomes[i].name()));
      if (outcomes[i] == Same && (i == 0 || offsets[i-1] != offsets[i])) same_count++;
      last = outcomes[i];
    end
    if (outcomes[0] != Before || outcomes[$] != After)
      tb_error($sformatf("%s memory: the sweep from %0d to %0d cycles does not span the clear", full ? "full" : "free",
                         offsets[0], offsets[$]));
    if (same_count != 1)
      tb_error($sformatf("%s memory: %0d arrivals behaved as in the clear's cycle, expected exactly one",
                         full ? "full" : "free", same_count));
  endtask

  // Abort from engine 1 to engine 0, as engine 1 would send it for its own RETRY_LIMIT
  function kz_ar_tb_packet abort_packet(int unsigned coll);
    kz_ar_abort_fields_t fields = '0;
    fields.cause = CauseRetryLimit;
    fields.origin = env.network.node_of[1];
    return kz_ar_tb_packet::control(KindAbort, env.network.node_of[1], env.network.node_of[0], coll, 0, fields);
  endfunction

  task send_abort(int unsigned coll);
    env.network.schedule(0, abort_packet(coll), 0);
  endtask

  function int unsigned relays_of(int unsigned coll);
    kz_ar_tb_packet found[$];
    logged(0, KindAbort, coll, found);
    return found.size();
  endfunction

  task relay_case(bit full, int unsigned delay, output int offset, output int unsigned relays, output bit halted,
                  output int unsigned copy_relays, output int unsigned later_relays);
    kz_ar_tb_comm comm;
    kz_ar_tb_packet abort;
    kz_ar_tb_firmware::status_t status;
    int unsigned n;
    int unsigned spacing = 60;
    env.reset_all();
    env.network.log.delete();
    env.network.keep_log = 1;
    env.network.dead[1] = 1;
    // No completion is due, and a poll would hold the APB port when the clear should go
    env.polling[0] = 0;
    comm = env.make_comm(2, 1, 1, first_engines, $urandom_range(60000, 0));
    env.program_member(comm, 0);
    env.fw[0].set_enable(1);
    n = comm.next_coll;

    // Halted by an abort for the next collective, with three more numbers remembered when full
    send_abort(n);
    env.wait_cycles(spacing);
    env.fw[0].read_status(status);
    if (!status.halted) tb_error($sformatf("engine 0 not halted by an abort for its next collective %0d", n));
    if (full)
      for (int i = 0; i < 3; i++) begin
        send_abort(n + 5 + i);
        env.wait_cycles(spacing);
      end
    for (int i = 0; i < (full ? 4 : 1); i++)
      if (relays_of(i == 0 ? n : n + 4 + i) != 1)
        tb_error($sformatf("engine 0 relayed the abort for %0d %0d times before the clear", i == 0 ? n : n + 4 + i,
                           relays_of(i == 0 ? n : n + 4 + i)));

    // The clear's access comes about eight cycles after the start, the abort delay cycles after it
    abort = abort_packet(n + 1);
    fork
      begin
        env.wait_cycles(6);
        env.fw[0].halt_clear();
      end
      env.network.schedule(0, abort, delay);
    join
    env.wait_cycles(spacing);
    offset = int'(abort.arrived_at) - int'(env.apb[0].last_access);
    relays = relays_of(n + 1);
    env.fw[0].read_status(status);
    halted = status.halted;

    // A new number, a second copy for n + 1, then new numbers until four are remembered
    later_relays = 0;
    for (int i = 0; i < 7; i++) begin
      send_abort(i == 1 ? n + 1 : n + 20 + i);
      env.wait_cycles(spacing);
      if (i != 1) later_relays += relays_of(n + 20 + i);
    end
    copy_relays = relays_of(n + 1) - relays;
    env.polling[0] = 1;
    env.network.dead[1] = 0;
    env.network.keep_log = 0;
  endtask

  // Acks one cycle apart while the in-order count catches up, on rings of two to four; the
  // scoreboard flags an ack that repeats the one before it
  task ack_repeat();
    if (!need(4, "ack repeat")) return;
    env.ack_coalesce = 0;
    for (int k = 2; k <= 4; k++) begin
      kz_ar_tb_comm comm = env.make_comm(k, 1, 1, first_engines, $urandom_range(65535, 0));
      env.form(comm);
      for (int i = 0; i < 3; i++) begin
        kz_ar_tb_coll coll = env.make_coll(comm, $urandom_range(4000, 1500), dtype_e'($urandom_range(2, 0)),
                                           OpSum, "no ack coalescing");
        env.post_all(coll, 100);
        env.wait_coll(coll, CollLimit);
      end
    end
    $display("%0d acks compared with the previous ack of their stream", env.scoreboard.ack_repeat_checks);
  endtask

  // Host packet of twelve beats with TLAST on the last one: the engine passes beat 9 without
  // TLAST, so the router cuts the packet there, and the packet after it arrives whole
  task host_ninth_beat();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    kz_ar_tb_packet long_packet;
    if (!need(2, "ninth beat")) return;
    comm = env.make_comm(2, 1, 1);
    env.form(comm);
    coll = env.make_coll(comm, 2000, TypeFp32, OpSum, "host traffic");
    env.post_all(coll, 20);
    env.wait_cycles(200);
    long_packet = env.host[0].make_packet(1, 12);
    void'(env.host[0].make_packet(1, 2));
    env.wait_coll(coll, CollLimit);
    env.wait_quiet(20000);
    if (env.network.cut_host[0] != 1) begin
      tb_error($sformatf("%0d host packets of engine 0 reached the router with nine beats and no TLAST, expected 1",
                         env.network.cut_host[0]));
    end else begin
      kz_ar_tb_packet cut = env.network.cut_packets[0];
      foreach (cut.flits[f])
        if (cut.flits[f] !== long_packet.flits[f])
          tb_error($sformatf("beat %0d of the cut host packet is %032h, the host sent %032h", f + 1, cut.flits[f],
                             long_packet.flits[f]));
    end
  endtask

  // Reset of one engine of a pair with memory reads outstanding; the interface monitors check
  // every ready and valid in each cycle of the reset
  task reset_ready();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    int victim;
    int unsigned start;
    if (!need(2, "ready in reset")) return;
    env.retx_time = 512;
    comm = env.make_comm(2, 1, 1);
    env.form(comm);
    victim = comm.member[1];
    env.memory[victim].latency_mean = 300;
    coll = env.make_coll(comm, 16000, TypeFp32, OpSum, "reset with reads outstanding");
    foreach (comm.member[r])
      expect_failure(coll, comm.member[r], cause_bit(CauseAbortPkt) | cause_bit(CauseRetryLimit) |
                     cause_bit(CauseProbeLimit));
    env.post_all(coll, 20);
    env.wait_cycles(800);
    start = now();
    while ((env.memory[victim].reads_out < 4 || env.memory[victim].writes_out == 0) && now() - start < 20000)
      env.wait_cycles(1);
    $display("cycle %0d: engine %0d reset with %0d reads and %0d writes outstanding", now(), victim,
             env.memory[victim].reads_out, env.memory[victim].writes_out);
    if (env.memory[victim].reads_out == 0) tb_error("no read outstanding at the reset");
    env.scoreboard.owed[victim].delete();
    env.pins[victim].rst_n <= 1'b0;
    env.wait_cycles(20);
    env.pins[victim].rst_n <= 1'b1;
    env.fw[victim].enabled = 0;
    env.memory[victim].latency_mean = 100;
    coll.done[victim] = 1;
    coll.seen[victim] = CauseDisabled;
    env.wait_coll(coll, CollLimit);
    check_halted(comm, coll.number, victim);
    recover(comm, coll.number + 1, victim);
  endtask

  // Packets of engine 0's phase-0 stream lost on their first send in a ring of two, with the
  // successor storing the rest and acking each at once. The walk of the first expiry must send
  // every lost packet again, oldest first, whether or not the losses straddle a multiple of 16
  // above the acknowledged count.
  task retx_wrap();
    if (!need(2, "retransmission past the slot wrap")) return;
    env.retx_time = 1500;
    env.retry_limit = 30;
    env.ack_coalesce = 0;
    env.network.delay_min = 20;
    env.network.delay_max = 20;
    env.required.push_back(CntRetransmit);
    retx_wrap_case("lose 14 to 17", '{14, 15, 16, 17});
    retx_wrap_case("lose 1 and 16", '{1, 16});
    retx_wrap_case("lose 30 to 33", '{30, 31, 32, 33});
    retx_wrap_case("lose 32 to 35, no wrap", '{32, 33, 34, 35});
  endtask

  task retx_wrap_case(string name, int unsigned lost[$]);
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    kz_ar_tb_packet again[$];
    int unsigned bursts[$];
    int unsigned resend_seq[$];
    int unsigned resend_at[$];
    int unsigned resent_at[int unsigned];
    int unsigned walk[$];
    int unsigned walk_bound;
    int unsigned key;
    string late = "";
    string times = "";

    env.reset_all();
    env.network.log.delete();
    env.network.keep_log = 1;
    comm = env.make_comm(2, 1, 1, first_engines, $urandom_range(65535, 0));
    env.form(comm);
    coll = env.make_coll(comm, 4096, TypeFp32, OpSum, name);
    key = env.network.stream_key(0, coll.number, 0);
    foreach (lost[i]) env.network.lose_first_send(0, coll.number, 0, lost[i]);
    env.post_all(coll);
    env.wait_coll(coll, CollLimit, name);
    env.network.keep_log = 0;

    if (env.network.lose_first.exists(key) && env.network.lose_first[key].size() != 0)
      tb_error($sformatf("%s: %0d planned losses never met their packet, so the case missed its purpose", name,
                         env.network.lose_first[key].size()));
    env.network.lose_first.delete(key);

    // Sends again of the stream, in the order the router took them
    resent(0, coll.number, again);
    foreach (again[i]) begin
      int unsigned seq = again[i].data_fields().seq;
      if (again[i].phase() != 0) continue;
      resend_seq.push_back(seq);
      resend_at.push_back(again[i].taken_at);
      if (!resent_at.exists(seq)) resent_at[seq] = again[i].taken_at;
    end
    retransmissions(0, coll.number, env.retx_time, bursts);
    foreach (resend_seq[i]) times = {times, $sformatf(" %0d in %0d", resend_seq[i], resend_at[i])};
    $display("%s: engine 0 sent packets of its phase-0 stream again:%s. Bursts of resends: %0d", name, times,
             bursts.size());
    if (resend_seq.size() == 0) begin
      tb_error($sformatf("%s: engine 0 sent no packet of its phase-0 stream again", name));
      return;
    end

    // Each resend of the walk reads memory, and they leave up to a memory latency apart. Half a
    // period holds a walk of four and ends long before the next expiry could come.
    walk_bound = resend_at[0] + env.retx_time / 2;
    foreach (resend_seq[i]) if (resend_at[i] <= walk_bound) walk.push_back(resend_seq[i]);
    foreach (lost[i]) begin
      if (!resent_at.exists(lost[i])) late = {late, $sformatf(" %0d (never)", lost[i])};
      else if (resent_at[lost[i]] > walk_bound)
        late = {late, $sformatf(" %0d (sent again %0d cycles after the first resend)", lost[i],
                                resent_at[lost[i]] - resend_at[0])};
    end
    if (late != "")
      tb_error($sformatf("%s: the walk of the first expiry, from cycle %0d, left out lost packets%s", name,
                         resend_at[0], late));
    foreach (walk[i]) begin
      if (!(walk[i] inside {lost}))
        tb_error($sformatf("%s: packet %0d sent again in the walk, though the successor had it", name, walk[i]));
      if (i > 0 && walk[i] <= walk[i-1])
        tb_error($sformatf("%s: packet %0d sent again after packet %0d in the walk, not oldest first", name,
                           walk[i], walk[i-1]));
    end
    if (bursts.size() != 1)
      tb_error($sformatf("%s: engine 0 sent packets again in %0d bursts, expected only the walk of the first expiry",
                         name, bursts.size()));
  endtask

  // Engine counters against the network's logs, stage by stage. A stage starts from the counter
  // values read while everything is quiet.
  int unsigned count_base    [MaxEngines][NumCounters];
  int unsigned count_ejected [MaxEngines];
  int unsigned count_host    [MaxEngines];
  int unsigned count_errors  [MaxEngines];
  int unsigned count_injected[MaxEngines];
  int unsigned count_log_from;
  int unsigned count_arrival_from;
  bit          count_sent    [string];
  bit          count_got     [string];
  int unsigned count_kinds   [8];
  int unsigned count_resent;
  int unsigned count_relays;

  // Every packet kind the engine sends and every event it counts, on a 2x2x1 grid: drops, late
  // copies and ejections, a late member, a member with slow memory, stale and malformed packets,
  // and a write error with its abort flood
  task counters();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    int late;
    int origin;
    if (!need(4, "counters")) return;
    env.network.keep_log = 1;
    env.retx_time = 256;
    env.recv_timeout = 512;
    env.retry_limit = 8;
    foreach (count_kinds[k]) count_kinds[k] = 0;
    count_resent = 0;
    count_relays = 0;
    env.required = '{CntRetransmit, CntWaitSent, CntWaitRecv, CntProbeSent, CntProbeRecv, CntAbortSent,
                     CntAbortRelayed, CntDuplicate, CntEarlyKept, CntEarlyDropped, CntStale, CntEjected,
                     CntHostCollBit, CntMemError};
    comm = env.make_comm(2, 2, 1, first_engines, $urandom_range(65535, 0));
    env.form(comm);
    count_mark(comm);

    // Drops, late copies and ejections of every kind, and host packets with the collective bit
    env.network.drop_permille = 30;
    env.network.late_permille = 10;
    env.network.late_min = 600;
    env.network.late_max = 3000;
    env.network.eject_permille = 20;
    env.host_traffic(comm.member, 5, 20);
    for (int i = 0; i < 2; i++) begin
      coll = env.make_coll(comm, 3000 + 1500 * i, dtype_e'(i), OpSum, "drops and ejections", i == 1);
      env.post_all(coll, 200);
      env.wait_coll(coll, CollLimit);
    end
    env.network.drop_permille = 0;
    env.network.late_permille = 0;
    env.network.eject_permille = 0;
    count_check(comm, "drops, late copies and ejections", 1);

    // A member with slow memory rings 4,000 cycles late. Its successors probe it and it answers,
    // and its predecessors get waits.
    late = comm.member[3];
    env.memory[late].latency_mean = 1200;
    coll = env.make_coll(comm, 6000, TypeFp32, OpSum, "late member");
    for (int r = 0; r < 3; r++) env.post(coll, comm.member[r]);
    env.wait_cycles(4000);
    env.post(coll, late);
    env.wait_coll(coll, CollLimit);
    env.memory[late].latency_mean = 100;
    count_check(comm, "a member 4,000 cycles late", 1);

    // A member with slow memory keeps its open stream at the ack cap while the next phase's
    // packets arrive, so some of them are dropped with a wait
    env.memory[comm.member[2]].latency_mean = 1500;
    coll = env.make_coll(comm, 6000, TypeBf16, OpSum, "slow member");
    env.post_all(coll, 20);
    env.wait_coll(coll, CollLimit);
    env.memory[comm.member[2]].latency_mean = 100;
    count_check(comm, "a member with slow memory", 1);

    // Stale and malformed packets delivered during a collective
    coll = env.make_coll(comm, 4000, TypeInt32, OpMax, "stale and malformed packets");
    env.post_all(coll, 50);
    env.wait_cycles(300);
    foreach (comm.member[r]) count_inject(comm, coll, r);
    env.wait_coll(coll, CollLimit);
    count_check(comm, "stale and malformed packets", 1);

    // A write error floods aborts, then halt clear and a collective that completes
    origin = comm.member[2];
    coll = env.make_coll(comm, 8000, TypeFp32, OpSum, "write error");
    foreach (comm.member[r]) expect_failure(coll, comm.member[r], cause_bit(CauseAbortPkt) | cause_bit(CauseNone));
    expect_failure(coll, origin, cause_bit(CauseMemory));
    model_outcome(coll, FaultMemory, 2);
    env.memory[origin].write_error_at = env.memory[origin].write_count + 30;
    env.post_all(coll, 20);
    env.wait_coll(coll, CollLimit);
    env.memory[origin].write_error_at = 0;
    check_halted(comm, coll.number);
    recover(comm, coll.number + 1);
    count_check(comm, "a write error, its abort flood and the recovery", 0);

    // Kinds without a counter of their own must have been sent too
    $display("sent in all: %0d data, %0d acks, %0d waits, %0d probes, %0d answers, %0d aborts, %0d sent again, %0d relays",
             count_kinds[KindData], count_kinds[KindAck], count_kinds[KindWait], count_kinds[KindProbe],
             count_kinds[KindAnswer], count_kinds[KindAbort], count_resent, count_relays);
    for (int k = 0; k <= int'(KindAbort); k++)
      if (count_kinds[k] == 0) tb_error($sformatf("no engine sent a packet of kind %0d", k));
    env.network.keep_log = 0;
  endtask

  // Two data packets of a collective number far from the running one, a data packet of the
  // running collective with three body flits for a piece of 128 bytes, and one-flit packets of
  // kinds 6 and 7, all counted stale
  task count_inject(kz_ar_tb_comm comm, kz_ar_tb_coll coll, int rank);
    int e = comm.member[rank];
    int unsigned from = env.network.node_of[comm.neighbour(rank, 0, -1)];
    int unsigned to = env.network.node_of[e];
    for (int i = 0; i < 5; i++) begin
      kz_ar_data_fields_t data = '0;
      bit [KindFieldsWidth-1:0] fields = '0;
      kz_ar_tb_packet packet;
      data.seq = 4000 + i;
      fields[$bits(kz_ar_data_fields_t)-1:0] = data;
      case (i)
        0, 1: begin
          packet = kz_ar_tb_packet::control(KindData, from, to, (coll.number + 20000 + i) % 65536, 0, fields);
          repeat (PieceBytes / FlitBytes) packet.flits.push_back(random_flit());
        end
        2: begin
          packet = kz_ar_tb_packet::control(KindData, from, to, coll.number, 0, fields);
          repeat (3) packet.flits.push_back(random_flit());
        end
        default: packet = kz_ar_tb_packet::control(kind_e'(3 + i), from, to, coll.number, 0);
      endcase
      env.network.inject(e, packet, 100 * i + $urandom_range(50, 0));
      count_injected[e]++;
    end
  endtask

  task count_mark(kz_ar_tb_comm comm);
    env.wait_quiet(200000);
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      for (int n = 0; n < NumCounters; n++) env.fw[e].read_counter(n, count_base[e][n]);
      count_ejected[e] = env.network.ejected_engine[e];
      count_host[e] = env.host[e].coll_bits_set;
      count_errors[e] = env.memory[e].errors_given;
      count_injected[e] = 0;
    end
    count_log_from = env.network.log.size();
    count_arrival_from = env.network.arrivals.size();
  endtask

  function void count_exact(string stage, int e, int n, int unsigned value, int unsigned want, string what);
    if (value != want)
      tb_error($sformatf("%s: engine %0d: %s rose by %0d, the testbench saw %0d %s", stage, e, counter_name(n),
                         value, want, what));
  endfunction

  function void count_at_most(string stage, int e, string name, int unsigned value, int unsigned bound,
                              string what);
    if (value > bound)
      tb_error($sformatf("%s: engine %0d: %s rose by %0d, more than the %0d %s", stage, e, name, value, bound, what));
  endfunction

  // The counters of every member since the last mark against what the network took from it at
  // router ingress and delivered to it at router egress. Whether an ejected packet, or a one-flit
  // packet of kind 6 or 7, also counts as received is not specified, so the receive counts may
  // include them or not. Duplicates and early packets depend on the receiver's state and are only
  // bounded. Stale packets are counted exactly in a stage without a halt clear or a COLL_START
  // write in it, because every data packet is then of a collective that each member holds as
  // running, next or finished, and only the injected ones are stale.
  task count_check(kz_ar_tb_comm comm, string stage, bit stale_exact);
    env.host_stop();
    env.wait_quiet(200000);
    env.wait_cycles(300);
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      int unsigned sent[8];
      int unsigned got[8];
      int unsigned back[8];
      int unsigned resent = 0;
      int unsigned repeats = 0;
      int unsigned control_sent = 0;
      int unsigned control_got = 0;
      int unsigned control_back = 0;
      int unsigned odd;
      bit relayed[int unsigned];
      int unsigned value[NumCounters];
      string line = "";
      foreach (sent[k]) begin
        sent[k] = 0;
        got[k] = 0;
        back[k] = 0;
      end

      // Router ingress
      for (int i = count_log_from; i < env.network.log.size(); i++) begin
        kz_ar_tb_packet packet = env.network.log[i];
        if (packet.from != e) continue;
        sent[packet.kind()]++;
        if (packet.kind() == KindData) begin
          string key = $sformatf("%0d %0d %0d %0d", e, packet.coll(), packet.phase(), packet.data_fields().seq);
          if (count_sent.exists(key)) resent++;
          count_sent[key] = 1;
        end
        if (packet.kind() == KindAbort && packet.abort_fields().origin != env.network.node_of[e])
          relayed[packet.coll()] = 1;
      end

      // Router egress
      for (int i = count_arrival_from; i < env.network.arrivals.size(); i++) begin
        kz_ar_tb_packet packet = env.network.arrivals[i];
        if (env.network.arrival_engine[i] != e) continue;
        if (packet.reinject) begin
          back[packet.kind()]++;
          continue;
        end
        got[packet.kind()]++;
        if (packet.kind() == KindData) begin
          string key = $sformatf("%0d %0d %0d %0d", e, packet.coll(), packet.phase(), packet.data_fields().seq);
          if (count_got.exists(key)) repeats++;
          count_got[key] = 1;
        end
      end
      for (int k = 1; k < 8; k++) begin
        control_sent += sent[k];
        control_back += back[k];
        if (k <= int'(KindAbort)) control_got += got[k];
      end
      odd = got[6] + got[7];
      foreach (sent[k]) count_kinds[k] += sent[k];
      count_resent += resent;
      count_relays += relayed.size();

      for (int n = 0; n < NumCounters; n++) begin
        int unsigned now_value;
        env.fw[e].read_counter(n, now_value);
        value[n] = now_value - count_base[e][n];
      end

      // Exact counts
      count_exact(stage, e, CntDataSent, value[CntDataSent], sent[KindData], "data packets taken at ingress");
      count_exact(stage, e, CntCtrlSent, value[CntCtrlSent], control_sent, "one-flit packets taken at ingress");
      count_exact(stage, e, CntRetransmit, value[CntRetransmit], resent, "data packets taken again");
      count_exact(stage, e, CntWaitSent, value[CntWaitSent], sent[KindWait], "waits taken at ingress");
      count_exact(stage, e, CntProbeSent, value[CntProbeSent], sent[KindProbe], "probes taken at ingress");
      count_exact(stage, e, CntAbortSent, value[CntAbortSent], sent[KindAbort], "aborts taken at ingress");
      count_exact(stage, e, CntAbortRelayed, value[CntAbortRelayed], relayed.size(),
                  "collective numbers of aborts sent with another origin");
      count_exact(stage, e, CntEjected, value[CntEjected], env.network.ejected_engine[e] - count_ejected[e],
                  "engine packets ejected to it");
      count_exact(stage, e, CntEjected, value[CntEjected], control_back + back[KindData],
                  "ejected engine packets delivered to it");
      count_exact(stage, e, CntHostCollBit, value[CntHostCollBit], env.host[e].coll_bits_set - count_host[e],
                  "host packets with the collective bit");
      count_exact(stage, e, CntMemError, value[CntMemError], env.memory[e].errors_given - count_errors[e],
                  "error responses of its memory, writes only");
      if (stale_exact)
        count_exact(stage, e, CntStale, value[CntStale], count_injected[e],
                    "stale and malformed packets injected, and no other data packet of another collective");

      // Arrivals, with and without ejected packets and kinds 6 and 7
      if (value[CntDataRecv] != got[KindData] && value[CntDataRecv] != got[KindData] + back[KindData])
        tb_error($sformatf("%s: engine %0d: CntDataRecv rose by %0d, the testbench delivered %0d data packets and ejected %0d back to it",
                           stage, e, value[CntDataRecv], got[KindData], back[KindData]));
      if (value[CntCtrlRecv] != control_got && value[CntCtrlRecv] != control_got + odd &&
          value[CntCtrlRecv] != control_got + control_back && value[CntCtrlRecv] != control_got + odd + control_back)
        tb_error($sformatf("%s: engine %0d: CntCtrlRecv rose by %0d, the testbench delivered %0d one-flit packets, %0d of kinds 6 and 7 and ejected %0d back to it",
                           stage, e, value[CntCtrlRecv], control_got, odd, control_back));
      if (value[CntWaitRecv] != got[KindWait] && value[CntWaitRecv] != got[KindWait] + back[KindWait])
        tb_error($sformatf("%s: engine %0d: CntWaitRecv rose by %0d, the testbench delivered %0d waits and ejected %0d back to it",
                           stage, e, value[CntWaitRecv], got[KindWait], back[KindWait]));
      if (value[CntProbeRecv] != got[KindProbe] && value[CntProbeRecv] != got[KindProbe] + back[KindProbe])
        tb_error($sformatf("%s: engine %0d: CntProbeRecv rose by %0d, the testbench delivered %0d probes and ejected %0d back to it",
                           stage, e, value[CntProbeRecv], got[KindProbe], back[KindProbe]));

      // Bounds
      count_at_most(stage, e, "CntDuplicate", value[CntDuplicate], repeats, "data packets delivered again");
      count_at_most(stage, e, "CntEarlyKept + CntEarlyDropped + CntDuplicate + CntStale",
                    value[CntEarlyKept] + value[CntEarlyDropped] + value[CntDuplicate] + value[CntStale],
                    got[KindData] + odd, "data packets and kinds 6 and 7 delivered");
      count_at_most(stage, e, "CntWaitSent", value[CntWaitSent], got[KindData], "data packets delivered");
      if (!stale_exact) count_at_most(stage, e, "CntStale", value[CntStale], got[KindData] + odd, "data packets delivered");

      for (int n = 0; n < NumCounters; n++) line = {line, $sformatf(" %0d", value[n])};
      $display("%s: engine %0d counters%s. Sent %0d data (%0d again), %0d acks, %0d waits, %0d probes, %0d answers, %0d aborts (%0d numbers relayed). Delivered %0d data (%0d again), %0d one-flit, %0d odd kinds, %0d ejected back",
               stage, e, line, sent[KindData], resent, sent[KindAck], sent[KindWait], sent[KindProbe],
               sent[KindAnswer], sent[KindAbort], relayed.size(), got[KindData], repeats, control_got, odd,
               control_back + back[KindData]);
    end
    count_mark(comm);
  endtask

  // Abort floods on communicators with rings of one. The neighbour registers of a ring of one
  // hold the member itself, as the ring rule gives them, or else nodes that are not ring
  // neighbours. A dimension of size 1 is skipped either way, so aborts go only to the neighbours
  // of the larger rings.
  task flood_ring_one();
    if (!need(4, "flood on rings of one")) return;
    flood_alone(0);
    flood_alone(1);
    flood_case(4, 1, 1, 1, 0);
    flood_case(4, 1, 1, 2, 1);
    flood_case(1, 4, 1, 3, 1);
    flood_case(2, 1, 2, 0, 0);
    flood_case(2, 1, 2, 3, 1);
    flood_case(1, 1, 4, 1, 0);
    flood_case(1, 1, 4, 2, 1);
  endtask

  // Node numbers of the distinct ring neighbours of a rank, rings of one left out
  function void ring_nodes(kz_ar_tb_comm comm, int rank, ref int unsigned nodes[$]);
    nodes.delete();
    for (int d = 0; d < 3; d++)
      if (comm.size[d] > 1)
        for (int delta = -1; delta <= 1; delta += 2) begin
          int unsigned node = env.network.node_of[comm.neighbour(rank, d, delta)];
          if (!(node inside {nodes})) nodes.push_back(node);
        end
  endfunction

  // In the first ring of one of each member the successor register names another engine that is
  // not its ring neighbour, in the others a node that no engine has. Every predecessor register
  // of a ring of one names a node that no engine has.
  task flood_foreign(kz_ar_tb_comm comm);
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      int unsigned near[$];
      int unsigned stranger = 12'hF00 + e;
      int unsigned other = stranger;
      bit first = 1;
      ring_nodes(comm, r, near);
      for (int o = 0; o < env.engines; o++)
        if (o != e && !(env.network.node_of[o] inside {near})) begin
          other = env.network.node_of[o];
          break;
        end
      for (int d = 0; d < 3; d++)
        if (comm.size[d] == 1) begin
          env.fw[e].set_neighbours(d, first ? other : stranger, stranger + 12'h10);
          first = 0;
        end
    end
  endtask

  task flood_start(kz_ar_tb_comm comm, string name, bit foreign);
    env.form(comm);
    if (foreign) flood_foreign(comm);
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      int unsigned near[$];
      string line = "";
      ring_nodes(comm, r, near);
      for (int d = 0; d < 3; d++) begin
        bit [31:0] value;
        env.fw[e].read(RegNbrX + 4 * d, value);
        line = {line, $sformatf(" %s %03h/%03h", d == 0 ? "X" : d == 1 ? "Y" : "Z", value[11:0], value[27:16])};
      end
      $display("%s: engine %0d node %03h, successor/predecessor%s, ring neighbours %p", name, e,
               env.network.node_of[e], line, near);
    end
  endtask

  function void flood_clear_log();
    env.network.log.delete();
    env.network.arrivals.delete();
    env.network.arrival_engine.delete();
    env.network.keep_log = 1;
  endfunction

  // A firmware abort at one member in mid-collective, then halt clear and a collective that must
  // complete on the same registers
  task flood_case(int unsigned kx, int unsigned ky, int unsigned kz, int origin_rank, bit foreign);
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    int origin;
    int unsigned abort_at;
    string name = $sformatf("%0dx%0dx%0d, abort at rank %0d, rings of one naming %s", kx, ky, kz, origin_rank,
                            foreign ? "other nodes" : "the member");
    env.reset_all();
    flood_clear_log();
    comm = env.make_comm(kx, ky, kz, first_engines, $urandom_range(65535, 0));
    flood_start(comm, name, foreign);
    origin = comm.member[origin_rank];
    coll = env.make_coll(comm, 20000, TypeFp32, OpSum, name);
    foreach (comm.member[r]) expect_failure(coll, comm.member[r], cause_bit(CauseAbortPkt));
    expect_failure(coll, origin, cause_bit(CauseFirmware));
    model_outcome(coll, FaultFirmware, origin_rank);
    env.post_all(coll, 20);
    env.wait_cycles(1500);
    env.fw[origin].abort();
    abort_at = env.apb[origin].last_access;
    env.wait_coll(coll, CollLimit, name);
    check_halted(comm, coll.number);
    recover(comm, coll.number + 1);
    flood_check(comm, name, coll.number, origin, abort_at);
  endtask

  // A member alone in every dimension has no ring neighbour, so neither a descriptor error nor a
  // firmware abort in the middle of its copy sends an abort
  task flood_alone(bit foreign);
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    kz_ar_tb_firmware::status_t status;
    bit refused;
    int unsigned rung_at;
    int unsigned abort_at;
    string name = $sformatf("1x1x1, rings of one naming %s", foreign ? "other nodes" : "the member");
    env.reset_all();
    flood_clear_log();
    comm = env.make_comm(1, 1, 1, first_engines, $urandom_range(65535, 0));
    flood_start(comm, name, foreign);

    coll = env.make_coll(comm, 500, TypeFp32, OpSum, {name, ", zero count"});
    expect_failure(coll, 0, cause_bit(CauseDescriptor));
    env.fw[0].post(coll.src[0], coll.dst[0], 0, coll.dtype, coll.op, coll.tag, refused, rung_at);
    if (refused) tb_error($sformatf("%s: doorbell of the zero-count descriptor refused", name));
    env.wait_coll(coll, CollLimit, name);
    check_halted(comm, coll.number);
    recover(comm, coll.number + 1);

    coll = env.make_coll(comm, 65536, TypeFp32, OpSum, {name, ", firmware abort"});
    expect_failure(coll, 0, cause_bit(CauseFirmware));
    env.post(coll, 0);
    env.wait_cycles(800);
    env.fw[0].read_status(status);
    if (!status.running) tb_error($sformatf("%s: the copy no longer runs at the abort", name));
    env.fw[0].abort();
    abort_at = env.apb[0].last_access;
    env.wait_coll(coll, CollLimit, name);
    check_halted(comm, coll.number);
    recover(comm, coll.number + 1);
    flood_check(comm, name, coll.number, 0, abort_at);
  endtask

  // Data packets and probes of a collective from node n that reached engine e from cycle since on,
  // each of which a halted engine may answer with an abort
  function int unsigned flood_answerable(int e, int unsigned n, int unsigned coll, int unsigned since);
    int unsigned count = 0;
    foreach (env.network.arrivals[i]) begin
      kz_ar_tb_packet packet = env.network.arrivals[i];
      if (env.network.arrival_engine[i] != e || packet.reinject || packet.src() != n || packet.coll() != coll ||
          packet.arrived_at < since)
        continue;
      if (packet.kind() == KindData || packet.kind() == KindProbe) count++;
    end
    return count;
  endfunction

  // Every abort goes to a distinct ring neighbour of a ring larger than one and names the failed
  // collective. Each member relays the origin's abort once to each of its neighbours, and the
  // origin sends its own once to each, besides the aborts that answer data packets and probes
  // reaching a halted engine. CNT_ABORT_SENT counts every abort taken from the engine, and
  // CNT_ABORT_RELAYED the one number relayed.
  task flood_check(kz_ar_tb_comm comm, string name, int unsigned coll, int origin, int unsigned abort_at);
    env.wait_quiet(200000);
    env.wait_cycles(300);
    foreach (comm.member[r]) begin
      int e = comm.member[r];
      int unsigned node = env.network.node_of[e];
      int unsigned near[$];
      int unsigned relays[int unsigned];
      int unsigned own[int unsigned];
      bit relayed[int unsigned];
      int unsigned total = 0;
      int unsigned halted_at = e == origin ? abort_at : 32'hFFFF_FFFF;
      int unsigned value;
      string line = "";
      ring_nodes(comm, r, near);
      foreach (env.network.arrivals[i])
        if (env.network.arrival_engine[i] == e && env.network.arrivals[i].kind() == KindAbort &&
            env.network.arrivals[i].coll() == coll && env.network.arrivals[i].arrived_at < halted_at)
          halted_at = env.network.arrivals[i].arrived_at;

      foreach (env.network.log[i]) begin
        kz_ar_tb_packet packet = env.network.log[i];
        kz_ar_abort_fields_t fields;
        if (packet.from != e || packet.kind() != KindAbort) continue;
        fields = packet.abort_fields();
        total++;
        if (!(packet.dest() inside {near})) begin
          tb_error($sformatf("%s: engine %0d (node %03h): %s, to a node that is not a ring neighbour %p", name, e,
                             node, packet.describe(), near));
          continue;
        end
        if (packet.coll() != coll) begin
          tb_error($sformatf("%s: engine %0d: %s, expected only aborts for collective %0d", name, e,
                             packet.describe(), coll));
          continue;
        end
        if (fields.origin == node) begin
          own[packet.dest()] = own.exists(packet.dest()) ? own[packet.dest()] + 1 : 1;
        end else begin
          relays[packet.dest()] = relays.exists(packet.dest()) ? relays[packet.dest()] + 1 : 1;
          relayed[packet.coll()] = 1;
          if (fields.origin != env.network.node_of[origin] || fields.cause != CauseFirmware)
            tb_error($sformatf("%s: engine %0d: relay %s, expected origin %03h and cause %0d", name, e,
                               packet.describe(), env.network.node_of[origin], CauseFirmware));
        end
      end

      foreach (near[i]) begin
        int unsigned n = near[i];
        int unsigned relay_count = relays.exists(n) ? relays[n] : 0;
        int unsigned own_count = own.exists(n) ? own[n] : 0;
        int unsigned answerable = flood_answerable(e, n, coll, halted_at);
        line = {line, $sformatf(" %03h: %0d relayed, %0d own of %0d answerable", n, relay_count, own_count,
                                answerable)};
        if (e == origin) begin
          if (relay_count != 0)
            tb_error($sformatf("%s: engine %0d relayed %0d aborts with another origin to %03h", name, e,
                               relay_count, n));
          if (own_count == 0 || own_count > 1 + answerable)
            tb_error($sformatf("%s: engine %0d sent %0d aborts of its own to %03h, expected one and at most %0d answers",
                               name, e, own_count, n, answerable));
        end else begin
          if (relay_count != 1)
            tb_error($sformatf("%s: engine %0d relayed the abort %0d times to %03h, expected once", name, e,
                               relay_count, n));
          if (own_count > answerable)
            tb_error($sformatf("%s: engine %0d sent %0d aborts of its own to %03h, more than the %0d data packets and probes it may answer",
                               name, e, own_count, n, answerable));
        end
      end

      env.fw[e].read_counter(CntAbortSent, value);
      if (value != total)
        tb_error($sformatf("%s: engine %0d: CNT_ABORT_SENT %0d, %0d aborts taken at ingress", name, e, value,
                           total));
      env.fw[e].read_counter(CntAbortRelayed, value);
      if (value != relayed.size())
        tb_error($sformatf("%s: engine %0d: CNT_ABORT_RELAYED %0d, %0d collective numbers relayed", name, e, value,
                           relayed.size()));
      $display("%s: engine %0d sent %0d aborts, to%s", name, e, total, near.size() != 0 ? line : " no neighbour");
    end
    env.network.keep_log = 0;
  endtask

  // CTRL.abort while a packet of a later step stands half sent at a router ingress that takes
  // nothing. The ingress opens again only after the engine has written its record and left the
  // stop, so the rest of the packet leaves while the engine is idle.
  task abort_held_packet();
    kz_ar_tb_comm comm;
    kz_ar_tb_coll coll;
    int origin;
    int unsigned start;
    bit seen = 0;
    if (!need(4, "abort with a held packet")) return;
    env.retx_time = 4096;
    env.recv_timeout = 8192;
    env.retry_limit = 8;
    comm = env.make_comm(4, 1, 1);
    env.form(comm);
    origin = comm.member[1];
    coll = env.make_coll(comm, 20000, TypeFp32, OpSum, "abort with a held packet");
    foreach (comm.member[r]) expect_failure(coll, comm.member[r], cause_bit(CauseAbortPkt));
    expect_failure(coll, origin, cause_bit(CauseFirmware));
    model_outcome(coll, FaultFirmware, 1);
    env.post_all(coll, 20);

    // Ingress held from the head of the first data packet of step 1 or later
    start = now();
    while (!seen && now() - start < CollLimit) begin
      kz_axis_in_req_t request;
      kz_ar_head_t head;
      kz_ar_data_fields_t data;
      env.wait_cycles(1);
      request = env.pins[origin].rtr_in_req;
      head = head_of(request.tdata);
      data = kz_ar_data_fields_t'(head.fields[$bits(kz_ar_data_fields_t)-1:0]);
      seen = request.tvalid === 1'b1 && request.tuser.first && request.tdata[HeaderWidth] &&
          head.kind == KindData && data.step != 0;
    end
    if (!seen) begin
      tb_error($sformatf("engine %0d sent no data packet of a later step", origin));
      return;
    end
    env.network.ingress_held[origin] = 1;
    $display("cycle %0d: router ingress of engine %0d held", now(), origin);
    env.wait_cycles(40);
    env.fw[origin].abort();

    start = now();
    while (!coll.done.exists(origin) && now() - start < CollLimit) env.wait_cycles(8);
    if (!coll.done.exists(origin)) tb_error($sformatf("engine %0d wrote no record with its ingress held", origin));
    env.wait_cycles(200);
    if (env.pins[origin].rtr_in_req.tvalid !== 1'b1)
      tb_error($sformatf("engine %0d had nothing waiting at its held ingress, so the test missed its purpose",
                         origin));
    env.network.ingress_held[origin] = 0;
    $display("cycle %0d: router ingress of engine %0d open again", now(), origin);

    env.wait_coll(coll, CollLimit);
    check_halted(comm, coll.number);
    recover(comm, coll.number + 1);
  endtask

  // One member rings ten retry periods after the others, on chunks of a few pieces. Its
  // predecessor then issues pieces of later steps while every packet it sends meets a wait, and
  // only the resends of its oldest packet, each answered by a wait, keep it from the retry limit.
  // The cases vary the chunk and the memory latency, and each starts from reset.
  task late_small_chunks();
    int unsigned pieces[] = '{9, 10, 11, 12, 10, 13};
    int unsigned latency[] = '{40, 40, 40, 40, 100, 100};
    int unsigned period;
    if (!need(4, "late doorbell on small chunks")) return;
    env.retx_time = 256;
    env.retry_limit = 4;
    period = env.retx_time * env.retry_limit;
    env.required.push_back(CntWaitSent);
    env.required.push_back(CntRetransmit);
    // Once a case has failed, the cases after it would only pile up refusals and time-outs
    for (int i = 0; i < pieces.size() && error_count == 0; i++) begin
      kz_ar_tb_comm comm;
      kz_ar_tb_coll coll;
      string name = $sformatf("late doorbell, chunks of %0d pieces, memory latency %0d", pieces[i], latency[i]);
      env.reset_all();
      for (int e = 0; e < env.engines; e++) env.memory[e].latency_mean = latency[i];
      comm = env.make_comm(4, 1, 1, first_engines, $urandom_range(65535, 0));
      env.form(comm);
      coll = env.make_coll(comm, pieces[i] * PieceBytes, TypeFp32, OpSum, name);
      for (int r = 0; r < 3; r++) env.post(coll, comm.member[r]);
      env.wait_cycles(10 * period);
      env.post(coll, comm.member[3]);
      env.wait_coll(coll, CollLimit, name);
    end
  endtask
endclass
