// AXI4 slave with a sparse memory behind it, one per engine

class kz_ar_tb_burst;
  bit [47:0]   addr;
  int unsigned beats;
  int unsigned ready_at;
  int unsigned accepted_at;
  bit          error;
  bit [255:0]  data[$];
  bit [31:0]   strb[$];
  int unsigned beat;

  // Ends are taken at 49 bits, so a burst that ends at the top of the space still overlaps
  function bit overlaps(bit [47:0] other_addr, int unsigned other_beats);
    return addr < 49'(other_addr) + 32 * other_beats && other_addr < 49'(addr) + 32 * beats;
  endfunction
endclass

class kz_ar_tb_memory;
  // The end of a range is exclusive and can be 2^48
  typedef struct {
    bit [47:0] low;
    bit [48:0] high;
  } range_t;

  virtual kz_ar_tb_node_if vif;
  int index;

  // Beats of 32 bytes, by address bits 47:5
  bit [255:0] store[bit [42:0]];

  // Knobs
  int unsigned latency_mean = 100;
  int unsigned latency_min = 0;
  int unsigned latency_max = 0;
  int unsigned aw_ready_percent = 80;
  int unsigned w_ready_percent = 80;
  int unsigned ar_ready_percent = 80;
  int unsigned r_valid_percent = 80;
  int unsigned b_valid_percent = 80;
  range_t      error_ranges[$];
  int unsigned read_error_at = 0;
  int unsigned write_error_at = 0;

  // Bytes the engine may write: the destination ranges of the collectives posted here
  range_t      allowed[$];

  // Addresses of the bursts accepted while a test keeps them
  bit            keep_log;
  bit [47:0]     read_log[$];
  bit [47:0]     write_log[$];

  // Transactions
  kz_ar_tb_burst reads[$];
  kz_ar_tb_burst write_addr[$];
  kz_ar_tb_burst writes[$];
  bit [255:0]    w_data[$];
  bit [31:0]     w_strb[$];
  bit            w_last[$];

  // Driven state
  bit aw_ready;
  bit w_ready;
  bit ar_ready;
  bit r_valid;
  bit b_valid;

  // Figures
  int unsigned reads_out;
  int unsigned writes_out;
  int unsigned max_reads;
  int unsigned max_writes;
  int unsigned read_count;
  int unsigned write_count;
  int unsigned errors_given;
  int unsigned ordered_reads;
  int unsigned write_over_read;
  int unsigned empty_beats;
  int unsigned rule_errors;

  function new(virtual kz_ar_tb_node_if vif, int index);
    this.vif = vif;
    this.index = index;
  endfunction

  function void fail(string text);
    rule_errors++;
    tb_error($sformatf("memory %0d: %s", index, text));
  endfunction

  // Backdoor
  function void write_bytes(bit [47:0] addr, byte unsigned data[]);
    for (int i = 0; i < data.size(); i++) begin
      bit [47:0] a = addr + i;
      bit [255:0] word = store.exists(a[47:5]) ? store[a[47:5]] : '0;
      word[8*a[4:0]+:8] = data[i];
      store[a[47:5]] = word;
    end
  endfunction

  function void read_bytes(bit [47:0] addr, int unsigned count, ref byte unsigned data[]);
    data = new[count];
    for (int i = 0; i < count; i++) begin
      bit [47:0] a = addr + i;
      bit [255:0] word = store.exists(a[47:5]) ? store[a[47:5]] : '0;
      data[i] = word[8*a[4:0]+:8];
    end
  endfunction

  function void allow(bit [47:0] low, bit [48:0] high);
    range_t range;
    range.low = low;
    range.high = high;
    allowed.push_back(range);
  endfunction

  function void disallow(bit [47:0] low, bit [48:0] high);
    foreach (allowed[i])
      if (allowed[i].low == low && allowed[i].high == high) begin
        allowed.delete(i);
        return;
      end
  endfunction

  function void error_range(bit [47:0] low, bit [48:0] high);
    range_t range;
    range.low = low;
    range.high = high;
    error_ranges.push_back(range);
  endfunction

  function bit idle();
    return reads.size() == 0 && write_addr.size() == 0 && writes.size() == 0 && w_data.size() == 0;
  endfunction

  // A range, when given, replaces the mean
  function int unsigned latency();
    if (latency_max != 0) return $urandom_range(latency_max, latency_min);
    if (latency_mean < 2) return 1;
    return $urandom_range(latency_mean + latency_mean / 2, latency_mean - latency_mean / 2);
  endfunction

  function bit in_error_range(bit [47:0] addr, int unsigned beats);
    foreach (error_ranges[i])
      if (addr < error_ranges[i].high && error_ranges[i].low < 49'(addr) + 32 * beats) return 1;
    return 0;
  endfunction

  // Master rules of every burst
  function void check_ax(string channel, kz_ar_axi_ax_t ax);
    if (ax.burst !== 2'b01) fail($sformatf("%s burst type %0d, not INCR", channel, ax.burst));
    if (ax.size !== 3'd5) fail($sformatf("%s size %0d, not 5", channel, ax.size));
    if (ax.id !== '0) fail($sformatf("%s id %0d, not 0", channel, ax.id));
    if (ax.len > BeatsPerPiece - 1) fail($sformatf("%s len %0d, more than one piece", channel, ax.len));
    if (ax.addr[4:0] != 0) fail($sformatf("%s address %012h not beat aligned", channel, ax.addr));
    if ({1'b0, ax.addr[11:0]} + 32 * (ax.len + 1) > 13'h1000)
      fail($sformatf("%s burst at %012h of %0d beats crosses 4 KiB", channel, ax.addr, ax.len + 1));
  endfunction

  function void reset_state();
    reads.delete();
    write_addr.delete();
    writes.delete();
    w_data.delete();
    w_strb.delete();
    w_last.delete();
    reads_out = 0;
    writes_out = 0;
    aw_ready = 0;
    w_ready = 0;
    ar_ready = 0;
    r_valid = 0;
    b_valid = 0;
  endfunction

  function void step();
    kz_ar_axi_req_t req = vif.axi_req;
    kz_ar_axi_rsp_t rsp = '0;
    if (vif.rst_n !== 1'b1) begin
      reset_state();
      vif.axi_rsp <= '0;
      return;
    end

    // Handshakes of this edge. Responses first, so that a read issued with the write response
    // counts as after it.
    if (b_valid && req.b_ready === 1'b1) finish_write();
    if (r_valid && req.r_ready === 1'b1) finish_read_beat();
    if (aw_ready && req.aw_valid === 1'b1) accept_aw(req.aw);
    if (w_ready && req.w_valid === 1'b1) begin
      w_data.push_back(req.w.data);
      w_strb.push_back(req.w.strb);
      w_last.push_back(req.w.last);
    end
    if (ar_ready && req.ar_valid === 1'b1) accept_ar(req.ar);
    match_writes();

    // Next cycle
    aw_ready = chance(aw_ready_percent);
    w_ready = chance(w_ready_percent);
    ar_ready = chance(ar_ready_percent);
    rsp.aw_ready = aw_ready;
    rsp.w_ready = w_ready;
    rsp.ar_ready = ar_ready;

    if (!r_valid && reads.size() != 0 && reads[0].ready_at <= now() && chance(r_valid_percent)) r_valid = 1;
    if (r_valid) begin
      kz_ar_tb_burst burst = reads[0];
      rsp.r_valid = 1'b1;
      rsp.r.id = '0;
      rsp.r.data = burst.data[burst.beat];
      rsp.r.resp = burst.error ? 2'b10 : 2'b00;
      rsp.r.last = burst.beat == burst.beats - 1;
    end

    if (!b_valid && writes.size() != 0 && writes[0].ready_at <= now() && chance(b_valid_percent)) b_valid = 1;
    if (b_valid) begin
      rsp.b_valid = 1'b1;
      rsp.b.id = '0;
      rsp.b.resp = writes[0].error ? 2'b10 : 2'b00;
    end
    vif.axi_rsp <= rsp;
  endfunction

  // A read sees memory as it is when accepted. A write still waiting for its response to the
  // same bytes would make the data depend on timing, so it is an error of the master.
  function void accept_ar(kz_ar_axi_ax_t ar);
    kz_ar_tb_burst burst = new();
    check_ax("AR", ar);
    burst.addr = ar.addr;
    burst.beats = ar.len + 1;
    burst.accepted_at = now();
    burst.ready_at = now() + latency();
    read_count++;
    if (keep_log) read_log.push_back(burst.addr);
    burst.error = in_error_range(burst.addr, burst.beats) || read_count == read_error_at;
    if (burst.error) errors_given++;
    foreach (write_addr[i])
      if (write_addr[i].overlaps(burst.addr, burst.beats))
        fail($sformatf("read at %012h while the write at %012h has no data yet", burst.addr, write_addr[i].addr));
    foreach (writes[i])
      if (writes[i].overlaps(burst.addr, burst.beats))
        fail($sformatf("read at %012h before the response of the write at %012h accepted in cycle %0d",
                       burst.addr, writes[i].addr, writes[i].accepted_at));
    ordered_reads++;
    for (int b = 0; b < burst.beats; b++) begin
      bit [42:0] key = burst.addr[47:5] + b;
      burst.data.push_back(store.exists(key) ? store[key] : {8{32'hA5A5A5A5}});
    end
    reads.push_back(burst);
    reads_out++;
    if (reads_out > max_reads) max_reads = reads_out;
    if (reads_out > KzArDefaultCfg.MaxReads)
      fail($sformatf("%0d reads outstanding, more than %0d", reads_out, KzArDefaultCfg.MaxReads));
  endfunction

  function void finish_read_beat();
    kz_ar_tb_burst burst = reads[0];
    r_valid = 0;
    burst.beat++;
    if (burst.beat == burst.beats) begin
      void'(reads.pop_front());
      reads_out--;
    end
  endfunction

  function void accept_aw(kz_ar_axi_ax_t aw);
    kz_ar_tb_burst burst = new();
    check_ax("AW", aw);
    burst.addr = aw.addr;
    burst.beats = aw.len + 1;
    burst.accepted_at = now();
    write_count++;
    if (keep_log) write_log.push_back(burst.addr);
    burst.error = in_error_range(burst.addr, burst.beats) || write_count == write_error_at;
    if (burst.error) errors_given++;
    foreach (reads[i])
      if (reads[i].overlaps(burst.addr, burst.beats)) write_over_read++;
    write_addr.push_back(burst);
    writes_out++;
    if (writes_out > max_writes) max_writes = writes_out;
    if (writes_out > KzArDefaultCfg.MaxWrites)
      fail($sformatf("%0d writes outstanding, more than %0d", writes_out, KzArDefaultCfg.MaxWrites));
  endfunction

  // Write data joins its address in order; W may run ahead of AW
  function void match_writes();
    while (write_addr.size() != 0 && w_data.size() >= write_addr[0].beats) begin
      kz_ar_tb_burst burst = write_addr.pop_front();
      for (int b = 0; b < burst.beats; b++) begin
        bit last = w_last.pop_front();
        burst.data.push_back(w_data.pop_front());
        burst.strb.push_back(w_strb.pop_front());
        if (last != (b == burst.beats - 1))
          fail($sformatf("write at %012h: WLAST %b on beat %0d of %0d", burst.addr, last, b, burst.beats));
      end
      check_strobes(burst);
      burst.ready_at = now() + latency();
      writes.push_back(burst);
    end
  endfunction

  // Full strobes but on the last beat, which is strobed from byte 0 up. A beat without strobes
  // writes nothing and is let through, as a master may use it to finish a burst it gave up; a
  // piece left unwritten that way still fails the result check.
  function void check_strobes(kz_ar_tb_burst burst);
    for (int b = 0; b < burst.beats; b++) begin
      bit [31:0] strb = burst.strb[b];
      if (strb == 0) begin
        empty_beats++;
        continue;
      end
      if (b < burst.beats - 1 && strb != '1)
        fail($sformatf("write at %012h: strobes %08h on beat %0d before the last", burst.addr, strb, b));
      if (b == burst.beats - 1 && ((strb + 1) & strb) != 0)
        fail($sformatf("write at %012h: last strobes %08h not a run from byte 0", burst.addr, strb));
      for (int i = 0; i < 32; i++)
        if (strb[i]) begin
          bit [47:0] a = burst.addr + 32 * b + i;
          bit inside_range = 0;
          foreach (allowed[r]) if (a >= allowed[r].low && a < allowed[r].high) inside_range = 1;
          if (!inside_range) begin
            fail($sformatf("write to %012h outside every destination range", a));
            break;
          end
        end
    end
  endfunction

  // Data reaches memory with its response; an error response writes nothing
  function void finish_write();
    kz_ar_tb_burst burst = writes.pop_front();
    b_valid = 0;
    writes_out--;
    if (burst.error) return;
    for (int b = 0; b < burst.beats; b++) begin
      bit [42:0] key = burst.addr[47:5] + b;
      bit [255:0] word = store.exists(key) ? store[key] : '0;
      for (int i = 0; i < 32; i++)
        if (burst.strb[b][i]) word[8*i+:8] = burst.data[b][8*i+:8];
      store[key] = word;
    end
  endfunction
endclass
