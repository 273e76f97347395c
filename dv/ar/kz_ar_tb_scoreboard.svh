// Checks of results, completion records, engine packet formats and host traffic

class kz_ar_tb_scoreboard;
  kz_ar_tb_memory memory[MaxEngines];

  // Records each engine still owes, in posting order
  kz_ar_tb_coll owed[MaxEngines][$];
  kz_ar_tb_coll by_number[int unsigned];

  // Host packets on their way, by id
  kz_ar_tb_packet host_pending[int unsigned];
  int             host_to[int unsigned];
  int unsigned    host_delivered;
  int unsigned    host_lost_count;

  // Sends after a failure: the collective numbers each engine has sent an abort for, its recent
  // data packets and engine beats taken, and by stream the sequence numbers sent, the highest ack
  // count delivered and the cycles between which the retransmission timer last restarted
  typedef struct {
    int unsigned shown_at;
    int unsigned coll;
    string       text;
  } sent_t;

  bit          aborted      [MaxEngines][int unsigned];
  sent_t       recent_data  [MaxEngines][$];
  int unsigned recent_beats [MaxEngines][$];
  int unsigned last_stream  [MaxEngines];
  int unsigned sent_top     [int unsigned];
  int unsigned acked_top    [int unsigned];
  int unsigned restart_first[int unsigned];
  int unsigned restart_last [int unsigned];
  int unsigned failed_at    [MaxEngines][int unsigned];

  // The paths between the router port and the timer are not specified. A restart by an ack is
  // placed from its delivery to ack_slack cycles after it, and one by a send from fail_slack
  // cycles before the head is first presented to that cycle. A head counts from the cycle it is
  // first presented, because TVALID may not be withdrawn. On an idle port the engine's abort
  // follows the periods counted from an ack's delivery six cycles later than those counted from
  // a head, so we allow six cycles for the ack path.
  int unsigned fail_slack = 4;
  int unsigned ack_slack = 6;

  // A data packet whose head is in the engine's output stage at the failure still goes out whole,
  // so at most this many flits are taken ahead of it after the expiry
  int unsigned stage_flits = 3;

  // Acks by stream: the last one sent, and the duplicate data packets delivered and not yet
  // answered. The answer to a duplicate can wait behind a data packet at a slow router port, so
  // one delivered up to this many cycles before a repeated ack accounts for it.
  kz_ar_ack_fields_t last_ack    [int unsigned];
  int unsigned       last_ack_at [int unsigned];
  int unsigned       duplicates  [int unsigned][$];
  bit                seen_seq    [int unsigned][int unsigned];
  int unsigned       duplicate_window = 64;
  int unsigned       ack_repeat_checks;

  // Figures
  int unsigned records;
  int unsigned collectives_passed;
  int unsigned collectives_failed;
  int unsigned bytes_checked;
  int unsigned data_packets;
  int unsigned control_packets[8];

  function void expect_record(int engine, kz_ar_tb_coll coll);
    owed[engine].push_back(coll);
    by_number[coll.number] = coll;
  endfunction

  function int unsigned owed_count(int engine);
    return owed[engine].size();
  endfunction

  // A completion record read from an engine
  function void on_record(int engine, kz_ar_compl_t record, int unsigned cycle);
    kz_ar_tb_coll coll;
    records++;
    if (owed[engine].size() == 0) begin
      tb_error($sformatf("engine %0d: completion record coll %0d tag %02h cause %s that no descriptor explains",
                         engine, record.coll, record.tag, record.cause.name()));
      return;
    end
    coll = owed[engine].pop_front();
    coll.done[engine] = 1;
    coll.seen[engine] = record.cause;
    coll.done_at[engine] = cycle;
    if (record.coll != coll.number[15:0] || record.tag != coll.tag) begin
      tb_error($sformatf("engine %0d: completion record coll %0d tag %02h, expected coll %0d tag %02h",
                         engine, record.coll, record.tag, coll.number[15:0], coll.tag));
      coll.failures++;
    end
    if (!(coll.allowed[engine] & cause_bit(record.cause))) begin
      tb_error($sformatf("engine %0d: %s ended with %s, allowed causes %03h", engine, coll.describe(),
                         record.cause.name(), coll.allowed[engine]));
      coll.failures++;
    end
    if (record.cause == CauseNone && coll.check_data) check_result(engine, coll);
    memory[engine].disallow(coll.dst[engine], 49'(coll.dst[engine]) + coll.bytes());
    $display("cycle %0d: engine %0d completed %s: %s", cycle, engine, coll.describe(), record.cause.name());
    if (coll.complete()) finish_coll(coll);
  endfunction

  function void finish_coll(kz_ar_tb_coll coll);
    bit all_none = 1;
    foreach (coll.comm.member[r])
      if (coll.seen[coll.comm.member[r]] != CauseNone) all_none = 0;
    if (coll.failures == 0 && all_none) collectives_passed++;
    if (coll.failures != 0) collectives_failed++;
  endfunction

  // Destination bytes against the reference model
  function void check_result(int engine, kz_ar_tb_coll coll);
    byte unsigned seen[];
    int unsigned wrong = 0;
    int first_wrong = -1;
    if (!coll.expected.exists(engine)) begin
      tb_error($sformatf("engine %0d: no reference result for %s", engine, coll.describe()));
      coll.failures++;
      return;
    end
    memory[engine].read_bytes(coll.dst[engine], coll.bytes(), seen);
    for (int i = 0; i < coll.bytes(); i++)
      if (seen[i] !== coll.expected[engine].data[i]) begin
        if (first_wrong < 0) first_wrong = i;
        wrong++;
      end
    bytes_checked += coll.bytes();
    if (wrong != 0) begin
      int e = first_wrong - first_wrong % type_bytes(coll.dtype);
      tb_error($sformatf("engine %0d: %s has %0d wrong bytes, first at offset %0d: element %0d is %s, expected %s",
                         engine, coll.describe(), wrong, first_wrong, e / type_bytes(coll.dtype),
                         element_text(seen, e, coll.dtype), element_text(coll.expected[engine].data, e, coll.dtype)));
      coll.failures++;
    end
  endfunction

  function string element_text(byte unsigned data[], int offset, dtype_e dtype);
    if (dtype == TypeBf16) return $sformatf("%04h", {data[offset+1], data[offset]});
    return $sformatf("%08h", {data[offset+3], data[offset+2], data[offset+1], data[offset]});
  endfunction

  function int unsigned stream_key(int e, int unsigned coll, int unsigned phase);
    return (e << 19) | (coll << 3) | phase;
  endfunction

  // State of an engine that is reset, so that collective numbers may be used again
  function void forget(int engine);
    int unsigned keys[$];
    aborted[engine].delete();
    recent_data[engine].delete();
    recent_beats[engine].delete();
    failed_at[engine].delete();
    foreach (sent_top[key]) if ((key >> 19) == engine) keys.push_back(key);
    foreach (seen_seq[key]) if ((key >> 19) == engine) keys.push_back(key);
    foreach (last_ack[key]) if ((key >> 19) == engine) keys.push_back(key);
    foreach (acked_top[key]) if ((key >> 19) == engine) keys.push_back(key);
    foreach (keys[i]) begin
      sent_top.delete(keys[i]);
      acked_top.delete(keys[i]);
      restart_first.delete(keys[i]);
      restart_last.delete(keys[i]);
      last_ack.delete(keys[i]);
      last_ack_at.delete(keys[i]);
      seen_seq.delete(keys[i]);
      duplicates.delete(keys[i]);
    end
  endfunction

  // Engine packets delivered to an engine by the network
  function void on_delivered(int engine, kz_ar_tb_packet packet);
    int unsigned key = stream_key(engine, packet.coll(), packet.phase());
    if (packet.kind() == KindAck) begin
      kz_ar_ack_fields_t ack = packet.ack_fields();
      int unsigned top = acked_top.exists(key) ? acked_top[key] : 0;
      if (ack.whole) acked_top[key] = 1 << SeqWidth;
      else if (ack.count > top) begin
        acked_top[key] = ack.count;
        note_restart(key, now(), now() + ack_slack);
      end
    end else if (packet.kind() == KindData) begin
      kz_ar_data_fields_t data = packet.data_fields();
      if (seen_seq.exists(key) && seen_seq[key].exists(data.seq)) duplicates[key].push_back(now());
      seen_seq[key][data.seq] = 1;
    end
  endfunction

  // Every restart of a stream's timer lies in its own window of cycles, so the last one lies
  // between the latest first cycle and the latest last cycle of those windows
  function void note_restart(int unsigned key, int unsigned first, int unsigned last);
    if (!restart_first.exists(key) || first > restart_first[key]) restart_first[key] = first;
    if (!restart_last.exists(key) || last > restart_last[key]) restart_last[key] = last;
  endfunction

  // A data head as the engine first presents it, before any ack delivered while the packet is
  // taken. The timer of the stream restarts when an ack advances the count and when a packet is
  // sent with none unacknowledged.
  function void on_head_shown(int engine, bit [127:0] flit);
    kz_ar_head_t head = head_of(flit);
    kz_ar_data_fields_t data;
    int unsigned key;
    int unsigned top;
    int unsigned covered;
    if (head.kind != KindData) return;
    data = kz_ar_data_fields_t'(head.fields[$bits(kz_ar_data_fields_t)-1:0]);
    key = stream_key(engine, head.coll, head.phase);
    top = sent_top.exists(key) ? sent_top[key] : 0;
    covered = acked_top.exists(key) ? acked_top[key] : 0;
    if (covered >= top) note_restart(key, now() - fail_slack, now());
    if (data.seq + 1 > top) sent_top[key] = data.seq + 1;
    last_stream[engine] = key;
  endfunction

  function void on_engine_beat(int engine);
    recent_beats[engine].push_back(now());
    if (recent_beats[engine].size() > 64) void'(recent_beats[engine].pop_front());
  endfunction

  // No data packet of a collective follows the engine's abort for it
  function void check_data_sent(int engine, kz_ar_tb_packet packet);
    sent_t sent;
    if (aborted[engine].exists(packet.coll()))
      tb_error($sformatf("engine %0d: %s after the engine sent an abort for its collective", engine,
                         packet.describe()));
    sent.shown_at = packet.shown_at;
    sent.coll = packet.coll();
    sent.text = packet.describe();
    recent_data[engine].push_back(sent);
    if (recent_data[engine].size() > 256) void'(recent_data[engine].pop_front());
  endfunction

  // An engine's own RETRY_LIMIT abort: the collective ended at the last expiry before it, a whole
  // number of periods after the last restart of the timer of its stream. One data packet whose
  // head was already in the output stage may follow that expiry, and no other.
  function void check_abort_sent(int engine, kz_ar_tb_packet packet);
    kz_ar_abort_fields_t fields = packet.abort_fields();
    int unsigned coll = packet.coll();
    int unsigned key = last_stream[engine];
    int unsigned period = retx_setting[engine];
    if (fields.cause == CauseDisabled) return;
    if (fields.cause == CauseRetryLimit && fields.origin == packet.src() && !aborted[engine].exists(coll) &&
        ((key >> 3) & 16'hFFFF) == coll && restart_first.exists(key) &&
        packet.shown_at - restart_first[key] >= period) begin
      int unsigned periods = (packet.shown_at - restart_first[key]) / period * period;
      int unsigned expiry = restart_first[key] + periods;
      int unsigned latest = restart_last[key] + periods;
      int unsigned late = 0;
      failed_at[engine][coll] = expiry;
      for (int i = 0; i < recent_data[engine].size(); i++) begin
        sent_t sent = recent_data[engine][i];
        int unsigned ahead = 0;
        if (sent.coll != coll || sent.shown_at <= latest) continue;
        late++;
        for (int b = 0; b < recent_beats[engine].size(); b++)
          if (recent_beats[engine][b] > latest && recent_beats[engine][b] < sent.shown_at) ahead++;
        if (late > 1)
          tb_error($sformatf("engine %0d: %s presented in cycle %0d, a second data packet after the expiry in cycles %0d to %0d that ended its collective",
                             engine, sent.text, sent.shown_at, expiry, latest));
        else if (ahead >= stage_flits)
          tb_error($sformatf("engine %0d: %s presented in cycle %0d behind %0d flits taken after the expiry in cycles %0d to %0d that ended its collective, so it was started after it",
                             engine, sent.text, sent.shown_at, ahead, expiry, latest));
      end
    end
    aborted[engine][coll] = 1;
  endfunction

  // An ack that repeats the stream's previous one answers a duplicate of the stream, and each
  // duplicate accounts for one such ack. Whole-phase acks answer finished phases and are left out.
  function void check_ack_sent(int engine, kz_ar_tb_packet packet);
    kz_ar_ack_fields_t ack = packet.ack_fields();
    int unsigned key = stream_key(engine, packet.coll(), packet.phase());
    if (ack.whole) return;
    ack_repeat_checks++;
    if (last_ack.exists(key) && last_ack[key] == ack) begin
      while (duplicates.exists(key) && duplicates[key].size() != 0 &&
             duplicates[key][0] + duplicate_window < now())
        void'(duplicates[key].pop_front());
      if (duplicates.exists(key) && duplicates[key].size() != 0) void'(duplicates[key].pop_front());
      else
        tb_error($sformatf("engine %0d: %s repeats its ack of cycle %0d with no duplicate to answer",
                           engine, packet.describe(), last_ack_at[key]));
    end
    last_ack[key] = ack;
    last_ack_at[key] = now();
  endfunction

  // Engine packets as they enter the network
  function void on_engine_packet(int engine, kz_ar_tb_packet packet);
    kz_ar_head_t head = packet.head();
    if (int'(head.kind) > int'(KindAbort)) begin
      tb_error($sformatf("engine %0d: packet of kind %0d", engine, head.kind));
      return;
    end
    if (head.kind == KindAbort) check_abort_sent(engine, packet);
    if (head.kind == KindAck) check_ack_sent(engine, packet);
    if (head.kind == KindData) begin
      kz_ar_data_fields_t fields = packet.data_fields();
      check_data_sent(engine, packet);
      data_packets++;
      if (fields.reserved != 0) tb_error($sformatf("engine %0d: data packet with bits 127:123 set", engine));
      if (by_number.exists(head.coll)) begin
        kz_ar_tb_coll coll = by_number[head.coll];
        int unsigned pieces = (coll.bytes() + PieceBytes - 1) / PieceBytes;
        int unsigned length;
        if (fields.piece >= pieces) begin
          tb_error($sformatf("engine %0d: %s names a piece past %0d", engine, packet.describe(), pieces));
          return;
        end
        length = fields.piece == pieces - 1 ? coll.bytes() - PieceBytes * (pieces - 1) : PieceBytes;
        if (packet.flits.size() != 1 + (length + FlitBytes - 1) / FlitBytes)
          tb_error($sformatf("engine %0d: %s for a piece of %0d bytes", engine, packet.describe(), length));
        else if (length % FlitBytes != 0 &&
                 (packet.flits[packet.flits.size()-1] >> (8 * (length % FlitBytes))) != '0)
          tb_error($sformatf("engine %0d: %s has unused bytes set in its last flit", engine, packet.describe()));
      end
    end else begin
      control_packets[head.kind]++;
      if (packet.flits.size() != 1)
        tb_error($sformatf("engine %0d: %s is not one flit", engine, packet.describe()));
    end
  endfunction

  // Host traffic
  function void host_expect(int unsigned id, int to, kz_ar_tb_packet packet);
    host_pending[id] = packet;
    host_to[id] = to;
  endfunction

  function void host_lost(kz_ar_tb_packet packet);
    int unsigned id = packet.flits[0][127:96];
    if (host_pending.exists(id)) begin
      host_pending.delete(id);
      host_to.delete(id);
      host_lost_count++;
    end
  endfunction

  // Router-owned header bits 47:24 are left out of the comparison
  function void host_arrived(int engine, bit [127:0] flits[$]);
    int unsigned id = flits[0][127:96];
    kz_ar_tb_packet want;
    bit same;
    if (!host_pending.exists(id)) begin
      tb_error($sformatf("host %0d: packet id %0d unexpected or delivered twice", engine, id));
      return;
    end
    want = host_pending[id];
    if (host_to[id] != engine)
      tb_error($sformatf("host %0d: packet id %0d for engine %0d", engine, id, host_to[id]));
    same = want.flits.size() == flits.size();
    if (same)
      foreach (flits[f]) begin
        bit [127:0] a = flits[f];
        bit [127:0] b = want.flits[f];
        if (f == 0) begin
          a[HeaderWidth-1:24] = '0;
          b[HeaderWidth-1:24] = '0;
        end
        if (a !== b) same = 0;
      end
    if (!same)
      tb_error($sformatf("host %0d: packet id %0d changed: %0d flits, head %032h, expected %0d flits, head %032h",
                         engine, id, flits.size(), flits[0], want.flits.size(), want.flits[0]));
    host_pending.delete(id);
    host_to.delete(id);
    host_delivered++;
  endfunction

  function void final_check();
    for (int e = 0; e < MaxEngines; e++)
      for (int i = 0; i < owed[e].size(); i++)
        tb_error($sformatf("engine %0d: no completion record for %s", e, owed[e][i].describe()));
    if (host_pending.size() != 0) begin
      int unsigned id;
      void'(host_pending.first(id));
      tb_error($sformatf("%0d host packets never arrived, first id %0d for engine %0d", host_pending.size(), id,
                         host_to[id]));
    end
  endfunction
endclass
