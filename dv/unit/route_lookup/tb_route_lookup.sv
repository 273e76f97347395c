// Lookup pipeline with the table banks, checked against a reference model
module tb_route_lookup;
  import kz_pkg::*;

  localparam kz_cfg_t Cfg = KzDefaultCfg;
  localparam int unsigned EntryWidth = entry_width(Cfg);
  localparam int unsigned WordWidth = 2 * EntryWidth;
  localparam int unsigned WordAddrWidth = TableIndexWidth - 1;
  localparam int unsigned TableWords = 1 << WordAddrWidth;
  localparam int unsigned NumDeadReads = NumBanks + 1;
  localparam time ClkPeriod = 10ns;
  localparam int unsigned MaxWait = NumPorts - 1;

  // Kinds of response, counted to show that every case was hit
  typedef enum int unsigned {
    SeenDetourPorts,
    SeenDetourEmpty,
    SeenDetourDead,
    SeenDetourNoBank,
    SeenEscapePorts,
    SeenEscapeEject,
    SeenEscapeDead,
    SeenEscapeNoBank,
    SeenEscapeControl,
    SeenEscapeDownPhase,
    SeenRecoverPorts,
    SeenRecoverEject,
    SeenRecoverDead,
    SeenRecoverNoBank,
    SeenUnboundEpochLive,
    SeenBoundLoaded,
    SeenBoundDraining,
    SeenAllLinksDead,
    SeenBothBanks,
    SeenBusyHold,
    NumSeen
  } seen_e;

  // Request granted in one cycle, answered in the next
  typedef struct {
    bit           valid;
    bit           direct;
    int unsigned  bank;
    lookup_kind_e kind;
    lane_e        lane;
    bit           phase;
    node_t        dest;
    epoch_t       bank_epoch;
  } pending_t;

  logic clk;
  logic rst_n;

  // Lookup side
  kz_node_cfg_t node_cfg;
  kz_bank_t [NumBanks-1:0] bank;
  logic [NumBanks-1:0] bank_busy;
  net_mask_t link_live;
  kz_lookup_req_t [NumPorts-1:0] req;
  logic [NumPorts-1:0] gnt;
  kz_lookup_rsp_t [NumPorts-1:0] rsp;
  logic [NumBanks-1:0] lookup_en;
  logic [NumBanks-1:0][WordAddrWidth-1:0] lookup_addr;
  logic [NumBanks-1:0][WordWidth-1:0] ram_rdata;
  node_t [NumDeadReads-1:0] dead_addr;
  logic [NumDeadReads-1:0] dead;

  // Configuration side
  logic [NumBanks-1:0] cfg_en;
  logic [NumBanks-1:0] cfg_we;
  logic [NumBanks-1:0][WordAddrWidth-1:0] cfg_addr;
  logic [NumBanks-1:0][WordWidth-1:0] cfg_wdata;
  logic bitmap_we;
  logic [BitmapIndexWidth-1:0] bitmap_word;
  logic [BitmapWordWidth-1:0] bitmap_wdata;
  logic [BitmapWordWidth-1:0] bitmap_rdata;

  kz_route_lookup #(
    .Cfg(Cfg)
  ) u_lookup (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .node_cfg_i (node_cfg),
    .bank_i     (bank),
    .bank_busy_i(bank_busy),
    .link_live_i(link_live),
    .req_i      (req),
    .gnt_o      (gnt),
    .rsp_o      (rsp),
    .ram_en_o   (lookup_en),
    .ram_addr_o (lookup_addr),
    .ram_rdata_i(ram_rdata),
    .dead_addr_o(dead_addr[NumBanks-1:0]),
    .dead_i     (dead[NumBanks-1:0])
  );

  kz_route_table #(
    .Cfg         (Cfg),
    .NumDeadReads(NumDeadReads)
  ) u_table (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .lookup_en_i   (lookup_en),
    .lookup_addr_i (lookup_addr),
    .cfg_en_i      (cfg_en),
    .cfg_we_i      (cfg_we),
    .cfg_addr_i    (cfg_addr),
    .cfg_wdata_i   (cfg_wdata),
    .rdata_o       (ram_rdata),
    .bitmap_we_i   (bitmap_we),
    .bitmap_word_i (bitmap_word),
    .bitmap_wdata_i(bitmap_wdata),
    .bitmap_rdata_o(bitmap_rdata),
    .dead_addr_i   (dead_addr),
    .dead_o        (dead)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  // Reference state
  logic [EntryWidth-1:0] table_model[NumBanks][NumNodes];
  bit dead_model[NumNodes];
  pending_t pending[NumPorts];
  logic [NumPorts-1:0] granted;
  int unsigned wait_count[NumPorts];
  int unsigned grant_count[NumPorts];
  int unsigned seen[NumSeen];
  int unsigned errors;
  int unsigned checked;

  // Traffic settings of the running phase
  int unsigned load_pct;
  int unsigned busy_pct;
  int unsigned bank_change_pct;
  int unsigned live_change_pct;
  int unsigned cfg_write_pct;
  int unsigned bitmap_write_pct;
  int unsigned epoch_random_pct;
  int unsigned unbound_pct;
  bit kind_fixed;
  lookup_kind_e fixed_kind;
  logic [NumBanks-1:0] busy_forced;

  // Model of the bank choice, written from the bank rules: escape and control
  // read the bound bank, detour and recovery the current one
  function automatic void choose_bank(input kz_lookup_req_t request, output bit use_ram,
                                      output int unsigned bank_index);
    bit current[NumBanks];
    for (int b = 0; b < NumBanks; b++) begin
      current[b] = bank[b].state == BankCurrent;
    end
    use_ram = 1'b1;
    bank_index = 0;
    if (request.kind == LookupEscape) begin
      use_ram = request.bound;
      bank_index = int'(request.bank);
    end else begin
      if (current[0]) begin
        bank_index = 0;
      end else if (current[1]) begin
        bank_index = 1;
      end else begin
        use_ram = 1'b0;
      end
    end
  endfunction

  // Model of the route, written from the response rules. A detour keeps its
  // whole set and is parked when none of it is live.
  function automatic kz_route_t expect_route(input pending_t pend, input net_mask_t live,
                                             output bit parked);
    kz_route_t route;
    logic [EntryWidth-1:0] entry;
    net_mask_t detour_mask;
    net_mask_t up_mask;
    net_mask_t down_mask;
    net_mask_t legal;
    bit phase;

    route = '0;
    parked = 1'b0;
    if (pend.direct) begin
      if (pend.kind == LookupDetour) begin
        route.lane = LaneAdaptive;
        parked = 1'b1;
        seen[SeenDetourNoBank]++;
      end else begin
        route.lane = (pend.kind == LookupEscape) ? pend.lane : LaneEscape;
        route.eject = 1'b1;
        route.eject_cause = EjectLostPath;
        route.to_local = 1'b1;
        route.ports = 7'b000_0001;
        seen[(pend.kind==LookupEscape)?SeenEscapeNoBank : SeenRecoverNoBank]++;
      end
      return route;
    end

    entry = table_model[pend.bank][pend.dest];
    down_mask = entry[5:0];
    up_mask = entry[11:6];
    detour_mask = Cfg.DetourTable ? net_mask_t'(entry >> 12) : '0;
    route.bank = pend.bank[0];
    route.epoch = pend.bank_epoch;

    if (pend.kind == LookupDetour) begin
      route.lane = LaneAdaptive;
      if (dead_model[pend.dest]) begin
        route.discard = 1'b1;
        seen[SeenDetourDead]++;
      end else begin
        route.ports = {detour_mask, 1'b0};
        parked = (detour_mask & live) == '0;
        seen[parked ? SeenDetourEmpty : SeenDetourPorts]++;
      end
      return route;
    end

    phase = (pend.kind == LookupEscape) ? pend.phase : 1'b0;
    route.lane = (pend.kind == LookupEscape) ? pend.lane : LaneEscape;
    route.stamp = 1'b1;
    route.bound = 1'b1;
    legal = (phase ? down_mask : (up_mask | down_mask)) & live;
    if (live == '0) seen[SeenAllLinksDead]++;
    if (pend.kind == LookupEscape && pend.lane == LaneControl) seen[SeenEscapeControl]++;
    if (pend.kind == LookupEscape && phase) seen[SeenEscapeDownPhase]++;
    if (dead_model[pend.dest]) begin
      route.discard = 1'b1;
      seen[(pend.kind==LookupEscape)?SeenEscapeDead : SeenRecoverDead]++;
    end else if (legal == '0) begin
      route.eject = 1'b1;
      route.eject_cause = EjectLostPath;
      route.to_local = 1'b1;
      route.ports = 7'b000_0001;
      seen[(pend.kind==LookupEscape)?SeenEscapeEject : SeenRecoverEject]++;
    end else begin
      route.ports = {legal, 1'b0};
      route.down  = {legal & down_mask, 1'b0};
      seen[(pend.kind==LookupEscape)?SeenEscapePorts : SeenRecoverPorts]++;
    end
    return route;
  endfunction

  function automatic string route_text(input kz_route_t route);
    return $sformatf(
        "ports=%b down=%b lane=%0d discard=%b eject=%b cause=%0d local=%b stamp=%b bound=%b bank=%b epoch=%0d",
        route.ports,
        route.down,
        route.lane,
        route.discard,
        route.eject,
        route.eject_cause,
        route.to_local,
        route.stamp,
        route.bound,
        route.bank,
        route.epoch
    );
  endfunction

  // Random request as an input port would make it
  function automatic kz_lookup_req_t random_request();
    kz_lookup_req_t request;
    int unsigned pick;
    request = '0;
    request.valid = 1'b1;
    pick = $urandom_range(2);
    request.kind = kind_fixed ? fixed_kind : lookup_kind_e'(pick);
    if (request.kind == LookupEscape) begin
      request.lane = ($urandom_range(3) == 0) ? LaneControl : LaneEscape;
    end else begin
      request.lane = LaneAdaptive;
    end
    request.dest  = node_t'($urandom_range(NumNodes - 1));
    request.phase = 1'($urandom_range(1));
    if ($urandom_range(99) >= epoch_random_pct) begin
      request.epoch = bank[$urandom_range(NumBanks-1)].epoch;
    end else begin
      request.epoch = epoch_t'($urandom_range(15));
    end
    bind_request(request);
    return request;
  endfunction

  // An escape head is bound, as the input port would bind it, to a live bank of
  // its epoch. Some heads stay unbound although a bank of their epoch is live,
  // as one written before the arm would.
  function automatic void bind_request(ref kz_lookup_req_t request);
    bit live[NumBanks];
    request.bound = 1'b0;
    request.bank  = 1'b0;
    if (request.kind != LookupEscape) begin
      // Recovery ignores the fields, which may hold anything
      request.bound = 1'($urandom_range(1));
      request.bank  = 1'($urandom_range(1));
      return;
    end
    for (int b = 0; b < NumBanks; b++) begin
      live[b] = bank[b].state != BankFree && bank[b].epoch == request.epoch;
    end
    if ($urandom_range(99) < unbound_pct) return;
    for (int b = 0; b < NumBanks; b++) begin
      if (live[b] && (!live[1-b] || $urandom_range(1) == 0)) begin
        request.bound = 1'b1;
        request.bank  = 1'(b);
        return;
      end
    end
  endfunction

  // A bank change keeps the bound heads whose bank is still live with their epoch,
  // and replaces the others, whose binding could not have happened
  function automatic void rebind_held();
    for (int p = 0; p < NumPorts; p++) begin
      if (req[p].valid && req[p].kind == LookupEscape && req[p].bound &&
          (bank[req[p].bank].state == BankFree || bank[req[p].bank].epoch != req[p].epoch)) begin
        req[p] = random_request();
      end
    end
  endfunction

  // A held request may want the other bank after a bank change
  function automatic void clear_waits();
    for (int p = 0; p < NumPorts; p++) wait_count[p] = 0;
  endfunction

  // Bank states set by a directed phase
  function automatic void set_banks(input kz_bank_t bank0, input kz_bank_t bank1);
    bank[0] = bank0;
    bank[1] = bank1;
    rebind_held();
    clear_waits();
  endfunction

  // Random bank states with at most one current bank
  function automatic void random_banks();
    for (int b = 0; b < NumBanks; b++) begin
      bank[b].state  = bank_state_e'($urandom_range(3));
      bank[b].epoch  = epoch_t'($urandom_range(15));
      bank[b].region = 1'($urandom_range(1));
    end
    if (bank[0].state == BankCurrent && bank[1].state == BankCurrent) begin
      bank[$urandom_range(1)].state = BankDraining;
    end
    if ($urandom_range(7) == 0) begin
      bank[1].epoch = bank[0].epoch;
    end
    rebind_held();
    clear_waits();
  endfunction

  // Check one cycle, sampled late in the cycle
  task automatic check_cycle();
    bit use_ram[NumPorts];
    int unsigned port_bank[NumPorts];
    int unsigned bank_grants[NumBanks];
    int unsigned bank_requests[NumBanks];
    kz_route_t want;
    bit want_parked;

    if ($isunknown(gnt) || $isunknown(lookup_en) || $isunknown(lookup_addr)) begin
      $error("unknown grant or read control: gnt %b en %b", gnt, lookup_en);
      errors++;
    end

    // Responses to last cycle's grants
    for (int p = 0; p < NumPorts; p++) begin
      if (pending[p].valid) begin
        want = expect_route(pending[p], link_live, want_parked);
        checked++;
        if (rsp[p].valid !== 1'b1) begin
          $error("port %0d: no response one cycle after the grant", p);
          errors++;
        end else if (rsp[p].lane !== pending[p].lane || rsp[p].route !== want ||
                     rsp[p].parked !== want_parked) begin
          $error("port %0d kind %0d dest %h: got lane %0d parked %0b %s, want lane %0d parked %0b %s",
                 p, pending[p].kind, pending[p].dest, rsp[p].lane, rsp[p].parked,
                 route_text(rsp[p].route), pending[p].lane, want_parked, route_text(want));
          errors++;
        end
      end else if (rsp[p].valid !== 1'b0) begin
        $error("port %0d: response without a grant", p);
        errors++;
      end
    end

    // Grants of this cycle
    for (int b = 0; b < NumBanks; b++) begin
      bank_grants[b]   = 0;
      bank_requests[b] = 0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      pending[p].valid = 1'b0;
      use_ram[p] = 1'b0;
      port_bank[p] = 0;
      if (!req[p].valid) begin
        if (gnt[p]) begin
          $error("port %0d: grant without a request", p);
          errors++;
        end
        continue;
      end
      choose_bank(req[p], use_ram[p], port_bank[p]);
      if (!use_ram[p]) begin
        if (!gnt[p]) begin
          $error("port %0d: request with no bank to read was not granted at once", p);
          errors++;
        end
      end else begin
        bank_requests[port_bank[p]]++;
        if (gnt[p]) begin
          bank_grants[port_bank[p]]++;
          if (bank_busy[port_bank[p]]) begin
            $error("port %0d: grant on busy bank %0d", p, port_bank[p]);
            errors++;
          end
          if (lookup_addr[port_bank[p]] !== req[p].dest[NodeWidth-1:1]) begin
            $error("port %0d: bank %0d read address %h for destination %h", p, port_bank[p],
                   lookup_addr[port_bank[p]], req[p].dest);
            errors++;
          end
        end
      end
      if (gnt[p]) begin
        pending[p].valid = 1'b1;
        pending[p].direct = !use_ram[p];
        pending[p].bank = port_bank[p];
        pending[p].kind = req[p].kind;
        pending[p].lane = req[p].lane;
        pending[p].phase = req[p].phase;
        pending[p].dest = req[p].dest;
        pending[p].bank_epoch = bank[port_bank[p]].epoch;
        grant_count[p]++;
      end
    end

    for (int b = 0; b < NumBanks; b++) begin
      if (bank_grants[b] > 1) begin
        $error("bank %0d: %0d grants in one cycle", b, bank_grants[b]);
        errors++;
      end
      if (bank_requests[b] != 0 && !bank_busy[b] && bank_grants[b] == 0) begin
        $error("bank %0d: requests waiting and no grant", b);
        errors++;
      end
      if (lookup_en[b] !== (bank_grants[b] != 0)) begin
        $error("bank %0d: read enable %b with %0d grants", b, lookup_en[b], bank_grants[b]);
        errors++;
      end
      if (bank_requests[b] != 0 && bank_busy[b]) seen[SeenBusyHold]++;
    end
    if (bank_grants[0] != 0 && bank_grants[1] != 0) seen[SeenBothBanks]++;
    for (int p = 0; p < NumPorts; p++) begin
      if (req[p].valid && req[p].kind == LookupEscape && gnt[p]) begin
        if (!req[p].bound && ((bank[0].state != BankFree && bank[0].epoch == req[p].epoch) ||
                              (bank[1].state != BankFree && bank[1].epoch == req[p].epoch))) begin
          seen[SeenUnboundEpochLive]++;
        end
        if (req[p].bound && bank[req[p].bank].state == BankLoaded) seen[SeenBoundLoaded]++;
        if (req[p].bound && bank[req[p].bank].state == BankDraining) seen[SeenBoundDraining]++;
      end
    end

    granted = gnt;

    // Round-robin bound: another port of the same bank wins at most once ahead
    for (int p = 0; p < NumPorts; p++) begin
      if (req[p].valid && use_ram[p] && !gnt[p] && bank_grants[port_bank[p]] != 0) begin
        wait_count[p]++;
        if (wait_count[p] > MaxWait) begin
          $error("port %0d: passed over %0d times on bank %0d", p, wait_count[p], port_bank[p]);
          errors++;
        end
      end else if (!req[p].valid || gnt[p]) begin
        wait_count[p] = 0;
      end
    end

    // Bitmap word read and the spare single-bit port
    if (bitmap_rdata !== bitmap_word_model(int'(bitmap_word))) begin
      $error("bitmap word %0d: got %h", bitmap_word, bitmap_rdata);
      errors++;
    end
    if (dead[NumBanks] !== dead_model[dead_addr[NumBanks]]) begin
      $error("dead bit of node %h: got %b", dead_addr[NumBanks], dead[NumBanks]);
      errors++;
    end
  endtask

  function automatic logic [BitmapWordWidth-1:0] bitmap_word_model(input int unsigned word);
    logic [BitmapWordWidth-1:0] value;
    for (int i = 0; i < BitmapWordWidth; i++) begin
      value[i] = dead_model[word*BitmapWordWidth+i];
    end
    return value;
  endfunction

  // Writes driven this cycle take effect at the clock edge
  task automatic commit_writes();
    for (int b = 0; b < NumBanks; b++) begin
      if (cfg_en[b] && cfg_we[b]) begin
        table_model[b][2*cfg_addr[b]]   = cfg_wdata[b][EntryWidth-1:0];
        table_model[b][2*cfg_addr[b]+1] = cfg_wdata[b][WordWidth-1:EntryWidth];
      end
    end
    if (bitmap_we) begin
      for (int i = 0; i < BitmapWordWidth; i++) begin
        dead_model[bitmap_word*BitmapWordWidth+i] = bitmap_wdata[i];
      end
    end
  endtask

  // Inputs of the next cycle
  task automatic drive_cycle();
    for (int p = 0; p < NumPorts; p++) begin
      if (!req[p].valid || granted[p]) begin
        if ($urandom_range(99) < load_pct) begin
          req[p] = random_request();
        end else begin
          req[p] = '0;
        end
      end
    end

    if ($urandom_range(999) < bank_change_pct * 10) begin
      random_banks();
    end
    if ($urandom_range(99) < live_change_pct) begin
      link_live = net_mask_t'($urandom());
    end

    for (int b = 0; b < NumBanks; b++) begin
      bank_busy[b] = busy_forced[b] || ($urandom_range(99) < busy_pct);
      cfg_en[b] = bank_busy[b];
      cfg_we[b] = bank_busy[b] && bank[b].state == BankFree && ($urandom_range(99) < cfg_write_pct);
      cfg_addr[b] = WordAddrWidth'($urandom());
      cfg_wdata[b] = random_word();
    end

    bitmap_we = $urandom_range(99) < bitmap_write_pct;
    bitmap_word = BitmapIndexWidth'($urandom());
    bitmap_wdata = random_bitmap_word();
    dead_addr[NumBanks] = node_t'($urandom());
  endtask

  function automatic logic [WordWidth-1:0] random_word();
    logic [WordWidth-1:0] word;
    for (int i = 0; i < WordWidth; i++) word[i] = 1'($urandom_range(1));
    return word;
  endfunction

  // About one node in eight dead
  function automatic logic [BitmapWordWidth-1:0] random_bitmap_word();
    return BitmapWordWidth'($urandom() & $urandom() & $urandom());
  endfunction

  task automatic run_cycles(input int unsigned cycles);
    repeat (cycles) begin
      #(ClkPeriod * 7 / 10);
      check_cycle();
      commit_writes();
      @(posedge clk);
      #(ClkPeriod / 10);
      drive_cycle();
    end
  endtask

  task automatic set_phase(input int unsigned load, input int unsigned busy,
                           input int unsigned bank_change, input int unsigned live_change,
                           input int unsigned cfg_write, input int unsigned bitmap_write);
    load_pct = load;
    busy_pct = busy;
    bank_change_pct = bank_change;
    live_change_pct = live_change;
    cfg_write_pct = cfg_write;
    bitmap_write_pct = bitmap_write;
    epoch_random_pct = 30;
    unbound_pct = 15;
    kind_fixed = 1'b0;
    busy_forced = '0;
  endtask

  task automatic clear_traffic();
    req = '0;
    granted = '0;
    for (int p = 0; p < NumPorts; p++) begin
      pending[p].valid = 1'b0;
      wait_count[p] = 0;
    end
  endtask

  // Whole-bank load through the configuration port, before traffic
  task automatic load_tables();
    for (int b = 0; b < NumBanks; b++) begin
      for (int unsigned w = 0; w < TableWords; w++) begin
        cfg_en = '0;
        cfg_we = '0;
        cfg_en[b] = 1'b1;
        cfg_we[b] = 1'b1;
        cfg_addr[b] = WordAddrWidth'(w);
        cfg_wdata[b] = random_word();
        @(posedge clk);
        table_model[b][2*w]   = cfg_wdata[b][EntryWidth-1:0];
        table_model[b][2*w+1] = cfg_wdata[b][WordWidth-1:EntryWidth];
        #(ClkPeriod / 10);
      end
    end
    cfg_en = '0;
    cfg_we = '0;
    for (int unsigned w = 0; w < BitmapWords; w++) begin
      bitmap_we = 1'b1;
      bitmap_word = BitmapIndexWidth'(w);
      bitmap_wdata = random_bitmap_word();
      @(posedge clk);
      for (int i = 0; i < BitmapWordWidth; i++) dead_model[w*BitmapWordWidth+i] = bitmap_wdata[i];
      #(ClkPeriod / 10);
    end
    bitmap_we = 1'b0;
  endtask

  // Entered just after a clock edge, like every phase
  task automatic apply_reset();
    rst_n = 1'b0;
    clear_traffic();
    bank_busy = '0;
    cfg_en = '0;
    cfg_we = '0;
    bitmap_we = 1'b0;
    for (int n = 0; n < NumNodes; n++) dead_model[n] = 1'b0;
    repeat (3) @(posedge clk);
    #(ClkPeriod / 10);
    rst_n = 1'b1;
  endtask

  // Fairness under full load on one bank: every port gets the same share
  task automatic fairness_phase(input lookup_kind_e kind, input int unsigned busy);
    int unsigned low;
    int unsigned high;
    set_phase(0, 0, 0, 0, 0, 0);
    run_cycles(20);
    set_phase(100, busy, 0, 5, 0, 0);
    epoch_random_pct = 0;
    unbound_pct = 0;
    kind_fixed = 1'b1;
    fixed_kind = kind;
    for (int p = 0; p < NumPorts; p++) grant_count[p] = 0;
    run_cycles(700);
    low  = grant_count[0];
    high = grant_count[0];
    for (int p = 1; p < NumPorts; p++) begin
      if (grant_count[p] < low) low = grant_count[p];
      if (grant_count[p] > high) high = grant_count[p];
    end
    $display("fairness kind %0d busy %0d%%: grants per port %0d to %0d", kind, busy, low, high);
    if (low == 0 || high - low > 1) begin
      $error("unfair share under full load: %0d to %0d grants", low, high);
      errors++;
    end
  endtask

  initial begin
    errors  = 0;
    checked = 0;
    for (int s = 0; s < NumSeen; s++) seen[s] = 0;
    node_cfg = '0;
    bank = '0;
    bank_busy = '0;
    link_live = '1;
    req = '0;
    cfg_en = '0;
    cfg_we = '0;
    cfg_addr = '0;
    cfg_wdata = '0;
    bitmap_we = 1'b0;
    bitmap_word = '0;
    bitmap_wdata = '0;
    dead_addr[NumBanks] = '0;
    set_phase(0, 0, 0, 0, 0, 0);
    clear_traffic();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(ClkPeriod / 10);
    rst_n = 1'b1;
    for (int n = 0; n < NumNodes; n++) dead_model[n] = 1'b0;

    load_tables();

    // Both banks free: nothing is read
    set_phase(60, 0, 0, 20, 0, 0);
    run_cycles(300);

    // Random banks, links, bitmap and busy cycles
    for (int phase = 0; phase < 30; phase++) begin
      random_banks();
      set_phase($urandom_range(20, 100), $urandom_range(0, 40), $urandom_range(0, 3),
                $urandom_range(0, 50), 50, $urandom_range(0, 5));
      run_cycles(500);
    end

    // Full load on the current bank and on one escape bank
    link_live = '1;
    set_banks('{state: BankCurrent, epoch: 4'd3, region: 1'b1},
              '{state: BankLoaded, epoch: 4'd9, region: 1'b0});
    fairness_phase(LookupDetour, 0);
    fairness_phase(LookupRecover, 30);
    set_banks('{state: BankCurrent, epoch: 4'd3, region: 1'b1},
              '{state: BankFree, epoch: 4'd3, region: 1'b0});
    fairness_phase(LookupEscape, 0);

    // Heads bound before a commit keep reading their bank, recovery moves over
    set_banks('{state: BankCurrent, epoch: 4'd3, region: 1'b0},
              '{state: BankLoaded, epoch: 4'd4, region: 1'b0});
    set_phase(100, 10, 0, 10, 0, 0);
    epoch_random_pct = 0;
    run_cycles(200);
    set_banks('{state: BankDraining, epoch: 4'd3, region: 1'b0},
              '{state: BankCurrent, epoch: 4'd4, region: 1'b0});
    run_cycles(200);

    // Every link dead: escape and recovery lose their path
    set_phase(100, 0, 0, 0, 0, 0);
    link_live = '0;
    run_cycles(200);
    link_live = '1;

    // One bank held busy: the other bank and the direct answers carry on
    set_banks('{state: BankCurrent, epoch: 4'd5, region: 1'b1},
              '{state: BankDraining, epoch: 4'd6, region: 1'b0});
    set_phase(100, 0, 0, 10, 0, 0);
    busy_forced = 2'b01;
    run_cycles(80);
    busy_forced = 2'b10;
    run_cycles(80);
    busy_forced = 2'b11;
    run_cycles(40);
    busy_forced = 2'b00;
    run_cycles(40);

    // Reset under traffic, the bitmap comes back all live
    set_phase(80, 20, 2, 20, 50, 5);
    run_cycles(100);
    apply_reset();
    run_cycles(500);

    for (int s = 0; s < NumSeen; s++) begin
      seen_e kind;
      kind = seen_e'(s);
      // Without the detour table every detour answer is empty
      if (kind == SeenDetourPorts && !Cfg.DetourTable) continue;
      if (seen[s] == 0) begin
        $error("case %s never seen", kind.name());
        errors++;
      end
    end
    $display("%0d responses checked", checked);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
