// Reference model of the link seen from the router pins: every flit once, in order and intact

class kz_link_tb_scoreboard;
  typedef struct {
    kz_flit_t    flit;
    int unsigned cycle;
    bit          losable;
  } entry_t;

  // Flits on their way, by sending end
  entry_t expected[2][$];

  int unsigned sent[2];
  int unsigned delivered[2];
  int unsigned lost[2];
  int unsigned drops = 0;
  int unsigned last_drop_cycle = 0;
  int unsigned after_drop[2];

  // Latency of every delivered flit, pin to pin
  int unsigned latency_min[2];
  int unsigned latency_max[2];
  int unsigned last_latency[2];
  int unsigned tag_latency[int unsigned];
  bit log_tags = 0;

  function new();
    for (int side = 0; side < 2; side++) begin
      sent[side] = 0;
      delivered[side] = 0;
      lost[side] = 0;
      after_drop[side] = 0;
      latency_min[side] = '1;
      latency_max[side] = 0;
      last_latency[side] = 0;
    end
  endfunction

  function void reset_latency();
    for (int side = 0; side < 2; side++) begin
      latency_min[side] = '1;
      latency_max[side] = 0;
    end
  endfunction

  function void on_send(int side, kz_flit_t flit, int unsigned cycle);
    entry_t entry;
    entry.flit = flit;
    entry.cycle = cycle;
    entry.losable = 0;
    expected[side].push_back(entry);
    sent[side]++;
  endfunction

  // A flit sent before a drop at either end may be lost, as long as it is not yet delivered
  function void on_drop(int side, int unsigned cycle);
    drops++;
    last_drop_cycle = cycle;
    for (int from = 0; from < 2; from++) begin
      after_drop[from] = 0;
      for (int i = 0; i < expected[from].size(); i++) expected[from][i].losable = 1;
    end
    $display("cycle %0d: link_up fell at %s, %0d and %0d flits in flight may be lost", cycle,
             end_name(side), expected[0].size(), expected[1].size());
  endfunction

  // Once the receiver is up again nothing from before the drop may arrive
  function void on_rise(int side, int unsigned cycle);
    int from = 1 - side;
    while (expected[from].size() > 0 && expected[from][0].losable) begin
      void'(expected[from].pop_front());
      lost[from]++;
    end
    for (int i = 0; i < expected[from].size(); i++)
      if (expected[from][i].losable)
        tb_error($sformatf("scoreboard: flit %08h from %s marked losable behind a live one",
                           expected[from][i].flit.data[31:0], end_name(from)));
    $display("cycle %0d: link_up rose at %s", cycle, end_name(side));
  endfunction

  function void on_deliver(int side, kz_flit_t flit, int unsigned cycle);
    int from = 1 - side;
    int found = -1;
    int unsigned latency;

    while (expected[from].size() > 0 && expected[from][0].flit != flit && expected[from][0].losable) begin
      void'(expected[from].pop_front());
      lost[from]++;
    end

    if (expected[from].size() == 0 || expected[from][0].flit != flit) begin
      for (int i = 0; i < expected[from].size(); i++)
        if (found < 0 && expected[from][i].flit == flit) found = i;
      if (found < 0) begin
        tb_error($sformatf("scoreboard: %s got flit %08h lane %0d that is a duplicate, corrupted or never sent",
                           end_name(side), flit.data[31:0], flit.lane));
        return;
      end
      tb_error($sformatf("scoreboard: %s got flit %08h ahead of %0d older flits, the oldest %08h",
                         end_name(side), flit.data[31:0], found, expected[from][0].flit.data[31:0]));
      for (int i = 0; i < found; i++) begin
        void'(expected[from].pop_front());
        lost[from]++;
      end
    end

    latency = cycle - expected[from][0].cycle;
    void'(expected[from].pop_front());
    delivered[from]++;
    after_drop[from]++;
    last_latency[from] = latency;
    if (latency < latency_min[from]) latency_min[from] = latency;
    if (latency > latency_max[from]) latency_max[from] = latency;
    if (log_tags) tag_latency[flit.data[31:0]] = latency;
  endfunction

  // Flits still owed that no drop excuses
  function int unsigned owed(int from);
    int unsigned count = 0;
    for (int i = 0; i < expected[from].size(); i++)
      if (!expected[from][i].losable) count++;
    return count;
  endfunction

  function void final_check();
    for (int from = 0; from < 2; from++)
      if (owed(from) > 0)
        tb_error($sformatf("scoreboard: %0d flits from %s never delivered, the oldest %08h sent in cycle %0d",
                           owed(from), end_name(from), expected[from][0].flit.data[31:0],
                           expected[from][0].cycle));
  endfunction

  function void summary();
    for (int from = 0; from < 2; from++)
      $display("%s to %s: %0d sent, %0d delivered, %0d lost to drops, latency %0d to %0d",
               end_name(from), end_name(1 - from), sent[from], delivered[from], lost[from],
               latency_min[from] == '1 ? 0 : latency_min[from], latency_max[from]);
    $display("link drops: %0d", drops);
  endfunction
endclass
