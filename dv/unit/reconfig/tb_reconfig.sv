// Reconfiguration controller with the table banks and resident counts, checked against a
// reference model
module tb_reconfig;
  import kz_pkg::*;
  import kz_reconfig_narrow_pkg::*;

  localparam kz_cfg_t Cfg = KzDefaultCfg;
  localparam int unsigned EntryWidth = entry_width(Cfg);
  localparam int unsigned WordWidth = 2 * EntryWidth;
  localparam int unsigned WordAddrWidth = TableIndexWidth - 1;
  localparam int unsigned NumDeadReads = NumBanks + 1;
  localparam time ClkPeriod = 10ns;
  localparam int unsigned DoneTimeout = 20;
  localparam int unsigned NumCountPorts = 2 * NumPorts;
  localparam int unsigned CountCeiling = 240;
  localparam int unsigned DeltaMax = (1 << DeltaWidth) - 1;

  typedef enum int unsigned {
    SeenArm,
    SeenArmError,
    SeenCommit,
    SeenCommitBoth,
    SeenCommitError,
    SeenRetireError,
    SeenRetire,
    SeenRetireCount,
    SeenRetireStage,
    SeenRetireSameCycle,
    SeenRetireDisabled,
    SeenArmDisabled,
    SeenCommitDisabled,
    SeenCountHigh,
    SeenCountBothWays,
    SeenNoneError,
    SeenTableWrite,
    SeenTableWriteError,
    SeenTableRead,
    SeenTableReadLive,
    SeenBitmapWrite,
    SeenBitmapRead,
    SeenIllegalOp,
    SeenBackToBack,
    SeenResetMidOp,
    SeenNarrowWrap,
    NumSeen
  } seen_e;

  logic clk;
  logic rst_n;

  logic enable;
  kz_resident_delta_t [NumCountPorts-1:0] count;
  kz_drain_status_t [NumBanks-1:0] drain;
  logic change;
  kz_cfg_req_t cfg_req;
  kz_cfg_rsp_t cfg_rsp;
  kz_bank_t [NumBanks-1:0] bank;
  logic region;
  epoch_t current_epoch;
  logic [NumBanks-1:0] ram_en;
  logic [NumBanks-1:0] ram_we;
  logic [NumBanks-1:0][WordAddrWidth-1:0] ram_addr;
  logic [NumBanks-1:0][WordWidth-1:0] ram_wdata;
  logic [NumBanks-1:0][WordWidth-1:0] ram_rdata;
  logic bitmap_we;
  logic [BitmapIndexWidth-1:0] bitmap_word;
  logic [BitmapWordWidth-1:0] bitmap_wdata;
  logic [BitmapWordWidth-1:0] bitmap_rdata;
  node_t [NumDeadReads-1:0] dead_addr;
  logic [NumDeadReads-1:0] dead;

  // Same controller with a 4-bit event counter, on the same inputs
  kz_cfg_rsp_t narrow_rsp;
  kz_bank_t [NumBanks-1:0] narrow_bank;
  logic narrow_region;
  epoch_t narrow_epoch;
  kz_drain_status_t [NumBanks-1:0] narrow_drain;
  logic narrow_change;
  logic [NumBanks-1:0] narrow_ram_en;
  logic [NumBanks-1:0] narrow_ram_we;
  logic [NumBanks-1:0][WordAddrWidth-1:0] narrow_ram_addr;
  logic [NumBanks-1:0][WordWidth-1:0] narrow_ram_wdata;
  logic narrow_bitmap_we;
  logic [BitmapIndexWidth-1:0] narrow_bitmap_word;
  logic [BitmapWordWidth-1:0] narrow_bitmap_wdata;

  kz_reconfig_ctrl #(
    .Cfg(Cfg)
  ) u_reconfig (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .enable_i       (enable),
    .count_i        (count),
    .cfg_req_i      (cfg_req),
    .cfg_rsp_o      (cfg_rsp),
    .bank_o         (bank),
    .region_o       (region),
    .current_epoch_o(current_epoch),
    .drain_o        (drain),
    .change_o       (change),
    .ram_en_o       (ram_en),
    .ram_we_o       (ram_we),
    .ram_addr_o     (ram_addr),
    .ram_wdata_o    (ram_wdata),
    .ram_rdata_i    (ram_rdata),
    .bitmap_we_o    (bitmap_we),
    .bitmap_word_o  (bitmap_word),
    .bitmap_wdata_o (bitmap_wdata),
    .bitmap_rdata_i (bitmap_rdata)
  );

  // Its RAM requests equal those of the full-width controller, so it reads the same table
  kz_reconfig_ctrl #(
    .Cfg(NarrowCfg)
  ) u_narrow (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .enable_i       (enable),
    .count_i        (count),
    .cfg_req_i      (cfg_req),
    .cfg_rsp_o      (narrow_rsp),
    .bank_o         (narrow_bank),
    .region_o       (narrow_region),
    .current_epoch_o(narrow_epoch),
    .drain_o        (narrow_drain),
    .change_o       (narrow_change),
    .ram_en_o       (narrow_ram_en),
    .ram_we_o       (narrow_ram_we),
    .ram_addr_o     (narrow_ram_addr),
    .ram_wdata_o    (narrow_ram_wdata),
    .ram_rdata_i    (ram_rdata),
    .bitmap_we_o    (narrow_bitmap_we),
    .bitmap_word_o  (narrow_bitmap_word),
    .bitmap_wdata_o (narrow_bitmap_wdata),
    .bitmap_rdata_i (bitmap_rdata)
  );

  // Port rules of both controllers, a new drain window as soon as one closes
  bind kz_reconfig_ctrl kz_reconfig_checker #(
    .EventBits(EventBits)
  ) u_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .count_i       (count_i),
    .cfg_req_i     (cfg_req_i),
    .cfg_rsp_o     (cfg_rsp_o),
    .bank_o        (bank_o),
    .drain_o       (drain_o),
    .window_start_i(1'b1)
  );

  // The lookup port stays idle here
  kz_route_table #(
    .Cfg         (Cfg),
    .NumDeadReads(NumDeadReads)
  ) u_table (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .lookup_en_i   ('0),
    .lookup_addr_i ('0),
    .cfg_en_i      (ram_en),
    .cfg_we_i      (ram_we),
    .cfg_addr_i    (ram_addr),
    .cfg_wdata_i   (ram_wdata),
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
  kz_bank_t bank_model[NumBanks];
  logic [EntryWidth-1:0] table_model[NumBanks][NumNodes];
  bit table_known[NumBanks][NumNodes];
  logic [BitmapWordWidth-1:0] bitmap_model[BitmapWords];

  // Count model. A delta reaches the drain view two cycles after it arrives, and a
  // retire is refused while a delta of the last cycle or an increment of its own
  // cycle is in flight.
  int unsigned total_model[NumBanks];
  int unsigned view_resident[NumBanks];
  int unsigned view_events[NumBanks];
  int unsigned prev_inc[NumBanks];
  int unsigned prev_dec[NumBanks];
  bit prev_moved[NumBanks];
  int unsigned now_inc[NumBanks];
  int unsigned now_dec[NumBanks];
  int unsigned delta_pct;
  int unsigned inc_bias;
  bit drain_only;
  int unsigned count_checks;

  // Operation in flight and its expected answer
  bit in_flight;
  int unsigned in_flight_cycles;
  kz_cfg_req_t flight_req;
  bit want_error;
  bit check_data;
  logic [ApbDataWidth-1:0] want_data;
  bit bitmap_pending;
  int unsigned bitmap_pending_word;
  logic [BitmapWordWidth-1:0] bitmap_pending_data;

  bit done_seen;
  kz_cfg_rsp_t last_rsp;
  int unsigned seen[NumSeen];
  int unsigned errors;
  int unsigned ops_checked;

  function automatic void model_reset();
    for (int b = 0; b < NumBanks; b++) begin
      bank_model[b] = '{state: BankFree, epoch: '0, region: 1'b0};
      for (int n = 0; n < NumNodes; n++) table_known[b][n] = 1'b0;
    end
    for (int w = 0; w < BitmapWords; w++) bitmap_model[w] = '0;
    for (int b = 0; b < NumBanks; b++) begin
      total_model[b] = 0;
      view_resident[b] = 0;
      view_events[b] = 0;
      prev_inc[b] = 0;
      prev_dec[b] = 0;
      prev_moved[b] = 1'b0;
    end
    in_flight = 1'b0;
    bitmap_pending = 1'b0;
  endfunction

  // Expected answer and state change of one operation, from the operation rules
  function automatic void model_issue(input kz_cfg_req_t request);
    bank_cmd_e   cmd;
    int unsigned cmd_bank;
    int unsigned loaded_count;
    int unsigned commit_bank;

    want_error = 1'b0;
    check_data = 1'b0;
    want_data  = '0;

    case (request.op)
      CfgBankCmd: begin
        cmd = bank_cmd_e'(request.data[1:0]);
        cmd_bank = int'(request.data[4]);
        if ((cmd == BankCmdArm || cmd == BankCmdCommit) && !enable) begin
          want_error = 1'b1;
          seen[(cmd==BankCmdArm)?SeenArmDisabled : SeenCommitDisabled]++;
        end else if (cmd == BankCmdArm) begin
          if (bank_model[cmd_bank].state == BankFree &&
              !(bank_model[1-cmd_bank].state != BankFree &&
                bank_model[1-cmd_bank].epoch == request.data[11:8])) begin
            bank_model[cmd_bank].state  = BankLoaded;
            bank_model[cmd_bank].epoch  = request.data[11:8];
            bank_model[cmd_bank].region = request.data[12];
            seen[SeenArm]++;
          end else begin
            want_error = 1'b1;
            seen[SeenArmError]++;
          end
        end else if (cmd == BankCmdCommit) begin
          loaded_count = 0;
          commit_bank  = 0;
          for (int b = 0; b < NumBanks; b++) begin
            if (bank_model[b].state == BankLoaded) begin
              loaded_count++;
              commit_bank = b;
            end
          end
          if (loaded_count == 0) begin
            want_error = 1'b1;
            seen[SeenCommitError]++;
          end else begin
            if (loaded_count > 1) begin
              commit_bank = cmd_bank;
              seen[SeenCommitBoth]++;
            end
            for (int b = 0; b < NumBanks; b++) begin
              if (bank_model[b].state == BankCurrent) bank_model[b].state = BankDraining;
            end
            bank_model[commit_bank].state = BankCurrent;
            seen[SeenCommit]++;
          end
        end else if (cmd == BankCmdRetire) begin
          if (bank_model[cmd_bank].state != BankDraining) begin
            want_error = 1'b1;
            seen[SeenRetireError]++;
          end else if (total_model[cmd_bank] != 0) begin
            want_error = 1'b1;
            seen[SeenRetireCount]++;
          end else if (prev_moved[cmd_bank]) begin
            want_error = 1'b1;
            seen[SeenRetireStage]++;
          end else if (now_inc[cmd_bank] != 0) begin
            want_error = 1'b1;
            seen[SeenRetireSameCycle]++;
          end else begin
            bank_model[cmd_bank].state = BankFree;
            seen[SeenRetire]++;
            if (!enable) seen[SeenRetireDisabled]++;
          end
        end else begin
          want_error = 1'b1;
          seen[SeenNoneError]++;
        end
      end
      CfgTableWrite: begin
        if (bank_model[request.bank].state == BankFree) begin
          table_model[request.bank][request.index] = request.data[EntryWidth-1:0];
          table_known[request.bank][request.index] = 1'b1;
          seen[SeenTableWrite]++;
        end else begin
          want_error = 1'b1;
          seen[SeenTableWriteError]++;
        end
      end
      CfgTableRead: begin
        check_data = table_known[request.bank][request.index];
        want_data  = ApbDataWidth'(table_model[request.bank][request.index]);
        seen[SeenTableRead]++;
        if (bank_model[request.bank].state != BankFree && check_data) seen[SeenTableReadLive]++;
      end
      CfgBitmapWrite: begin
        bitmap_pending = 1'b1;
        bitmap_pending_word = int'(request.index[BitmapIndexWidth-1:0]);
        bitmap_pending_data = request.data;
        seen[SeenBitmapWrite]++;
      end
      CfgBitmapRead: begin
        check_data = 1'b1;
        want_data  = bitmap_model[request.index[BitmapIndexWidth-1:0]];
        seen[SeenBitmapRead]++;
      end
      default: begin
        want_error = 1'b1;
        seen[SeenIllegalOp]++;
      end
    endcase
  endfunction

  // Late in every cycle: outputs against the model, answers, RAM port rules
  task automatic monitor_cycle();
    logic   want_region;
    epoch_t want_epoch;

    if (!rst_n) return;

    // This cycle's deltas
    for (int b = 0; b < NumBanks; b++) begin
      now_inc[b] = 0;
      now_dec[b] = 0;
      for (int p = 0; p < NumCountPorts; p++) begin
        now_inc[b] += count[p].inc[b];
        now_dec[b] += count[p].dec[b];
      end
    end

    // Drain view and the change flag, both registered
    for (int b = 0; b < NumBanks; b++) begin
      count_checks++;
      if (drain[b].resident !== ResidentWidth'(view_resident[b]) ||
          drain[b].events !== BankEventWidth'(view_events[b])) begin
        $error("bank %0d drain view: resident %0d events %0d, want %0d %0d", b,
               drain[b].resident, drain[b].events, view_resident[b], view_events[b]);
        errors++;
      end
    end
    // The narrow controller differs only in the event counter, which wraps at 2^4.
    // Outside it, it must act as the full-width one, which is checked above.
    for (int b = 0; b < NumBanks; b++) begin
      if (narrow_drain[b].resident !== ResidentWidth'(view_resident[b]) ||
          narrow_drain[b].events !== BankEventWidth'(view_events[b] % (1 << NarrowEventBits))) begin
        $error("bank %0d narrow drain view: resident %0d events %0d, want %0d %0d", b,
               narrow_drain[b].resident, narrow_drain[b].events, view_resident[b],
               view_events[b] % (1 << NarrowEventBits));
        errors++;
      end
    end
    if (narrow_bank !== {bank_model[1], bank_model[0]}) begin
      $error("narrow controller banks %p", narrow_bank);
      errors++;
    end
    if (narrow_rsp !== cfg_rsp || narrow_region !== region ||
        narrow_epoch !== current_epoch || narrow_change !== change ||
        narrow_ram_en !== ram_en || narrow_ram_we !== ram_we || narrow_ram_addr !== ram_addr ||
        narrow_ram_wdata !== ram_wdata || narrow_bitmap_we !== bitmap_we ||
        narrow_bitmap_word !== bitmap_word || narrow_bitmap_wdata !== bitmap_wdata) begin
      $error("narrow controller differs outside its event counter");
      errors++;
    end
    if (view_events[0] >= (1 << NarrowEventBits) || view_events[1] >= (1 << NarrowEventBits)) begin
      seen[SeenNarrowWrap]++;
    end

    if (change !== (bank_model[0].state inside {BankLoaded, BankDraining} ||
                    bank_model[1].state inside {BankLoaded, BankDraining})) begin
      $error("change flag %b with banks %s %s", change, bank_model[0].state.name(),
             bank_model[1].state.name());
      errors++;
    end

    // Bank view
    want_region = 1'b0;
    want_epoch  = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (bank[b] !== bank_model[b]) begin
        $error("bank %0d: got %p, want %p", b, bank[b], bank_model[b]);
        errors++;
      end
      if (bank_model[b].state == BankCurrent) begin
        want_region = Cfg.DetourTable && bank_model[b].region;
        want_epoch  = bank_model[b].epoch;
      end
    end
    if (region !== want_region || current_epoch !== want_epoch) begin
      $error("region %b epoch %0d, want %b %0d", region, current_epoch, want_region, want_epoch);
      errors++;
    end

    // RAM port
    if ($isunknown(ram_en) || $isunknown(ram_we) || $onehot0(ram_en) !== 1'b1) begin
      $error("RAM enables %b write %b", ram_en, ram_we);
      errors++;
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (ram_we[b] && (!ram_en[b] || bank_model[b].state != BankFree)) begin
        $error("bank %0d written while %s", b, bank_model[b].state.name());
        errors++;
      end
    end

    // Dead bits
    for (int r = 0; r < NumDeadReads; r++) begin
      if (dead[r] !== bitmap_model[dead_addr[r][NodeWidth-1:5]][dead_addr[r][4:0]]) begin
        $error("dead bit of node %h: got %b", dead_addr[r], dead[r]);
        errors++;
      end
    end

    // Answer
    if ($isunknown(cfg_rsp.done)) begin
      $error("unknown done");
      errors++;
    end else if (cfg_rsp.done) begin
      if (!in_flight) begin
        $error("done with no operation in flight");
        errors++;
      end else begin
        ops_checked++;
        if (cfg_rsp.error !== want_error) begin
          $error("op %0d bank %0d index %h data %h: error %b, want %b", flight_req.op,
                 flight_req.bank, flight_req.index, flight_req.data, cfg_rsp.error, want_error);
          errors++;
        end
        if (check_data && cfg_rsp.data !== want_data) begin
          $error("op %0d bank %0d index %h: data %h, want %h", flight_req.op, flight_req.bank,
                 flight_req.index, cfg_rsp.data, want_data);
          errors++;
        end
      end
      in_flight = 1'b0;
      done_seen = 1'b1;
      last_rsp  = cfg_rsp;
      if (bitmap_pending) begin
        bitmap_model[bitmap_pending_word] = bitmap_pending_data;
        bitmap_pending = 1'b0;
      end
    end else if (in_flight) begin
      in_flight_cycles++;
      if (in_flight_cycles > DoneTimeout) begin
        $error("op %0d: no answer after %0d cycles", flight_req.op, DoneTimeout);
        errors++;
        in_flight = 1'b0;
      end
    end

    // A request in this cycle, answered at the earliest in the next one
    if (cfg_req.valid) begin
      if (in_flight) begin
        $error("testbench issued an operation while one was in flight");
        errors++;
      end
      if (cfg_rsp.done) seen[SeenBackToBack]++;
      in_flight = 1'b1;
      in_flight_cycles = 0;
      flight_req = cfg_req;
      model_issue(cfg_req);
    end

    // Deltas move the true count now and the drain view two cycles on
    for (int b = 0; b < NumBanks; b++) begin
      view_resident[b] = view_resident[b] + prev_inc[b] - prev_dec[b];
      if (prev_moved[b]) view_events[b] = (view_events[b] + 1) % (1 << BankEventWidth);
      total_model[b] = total_model[b] + now_inc[b] - now_dec[b];
      prev_inc[b] = now_inc[b];
      prev_dec[b] = now_dec[b];
      prev_moved[b] = (now_inc[b] != 0) || (now_dec[b] != 0);
      if (now_inc[b] != 0 && now_dec[b] != 0) seen[SeenCountBothWays]++;
      if (total_model[b] > 200) seen[SeenCountHigh]++;
    end
  endtask

  // Random deltas for the next cycle: increments only into live banks, decrements
  // only of what is counted, and the count kept below its width
  task automatic drive_counts();
    int unsigned room_inc;
    int unsigned room_dec;
    int unsigned amount;
    count = '0;
    if (!rst_n || $urandom_range(99) >= delta_pct) return;
    for (int b = 0; b < NumBanks; b++) begin
      room_inc = (bank_model[b].state == BankFree || drain_only ||
                  total_model[b] >= CountCeiling) ? 0 : CountCeiling - total_model[b];
      room_dec = total_model[b];
      for (int p = 0; p < NumCountPorts; p++) begin
        if ($urandom_range(99) < inc_bias && room_inc != 0) begin
          amount = $urandom_range(($urandom_range(7) == 0) ? DeltaMax : 2, 1);
          if (amount > room_inc) amount = room_inc;
          count[p].inc[b] = DeltaWidth'(amount);
          room_inc -= amount;
        end
        if ($urandom_range(99) < 30 && room_dec != 0) begin
          amount = $urandom_range(($urandom_range(7) == 0) ? DeltaMax : 2, 1);
          if (amount > room_dec) amount = room_dec;
          count[p].dec[b] = DeltaWidth'(amount);
          room_dec -= amount;
        end
      end
    end
  endtask

  task automatic tick();
    #(ClkPeriod * 6 / 10);
    monitor_cycle();
    @(posedge clk);
    #(ClkPeriod / 10);
    for (int r = 0; r < NumDeadReads; r++) dead_addr[r] = node_t'($urandom());
    drive_counts();
  endtask

  // One operation, the request held for exactly one cycle
  task automatic do_op(input cfg_op_e op, input logic bank_sel, input int unsigned index,
                       input logic [ApbDataWidth-1:0] data, output kz_cfg_rsp_t rsp);
    int unsigned waited;
    cfg_req.valid = 1'b1;
    cfg_req.op = op;
    cfg_req.bank = bank_sel;
    cfg_req.index = NodeWidth'(index);
    cfg_req.data = data;
    tick();
    // An answer in the request cycle belongs to the operation before
    done_seen = 1'b0;
    cfg_req = '0;
    cfg_req.data = ApbDataWidth'($urandom());
    waited = 0;
    while (!done_seen && waited <= DoneTimeout) begin
      tick();
      waited++;
    end
    rsp = last_rsp;
  endtask

  function automatic logic [ApbDataWidth-1:0] bank_cmd(
      input bank_cmd_e cmd, input logic bank_sel, input epoch_t epoch, input logic region_flag);
    logic [ApbDataWidth-1:0] data;
    // Unused bits random, they must be ignored
    data = ApbDataWidth'($urandom()) & ~32'h0000_1F13;
    data[1:0] = cmd;
    data[4] = bank_sel;
    data[11:8] = epoch;
    data[12] = region_flag;
    return data;
  endfunction

  function automatic logic [ApbDataWidth-1:0] random_entry();
    return ApbDataWidth'($urandom());
  endfunction

  // Directed checks of one bank state and answer
  task automatic expect_state(input int unsigned b, input bank_state_e state);
    if (bank_model[b].state != state) begin
      $error("directed sequence: bank %0d is %s, expected %s", b, bank_model[b].state.name(),
             state.name());
      errors++;
    end
  endtask

  task automatic expect_error(input kz_cfg_rsp_t rsp, input bit error, input string what);
    if (rsp.error !== error) begin
      $error("%s: error %b, expected %b", what, rsp.error, error);
      errors++;
    end
  endtask

  task automatic apply_reset(input int unsigned cycles_in);
    kz_cfg_req_t pending_req;
    pending_req = flight_req;
    if (in_flight) begin
      seen[SeenResetMidOp]++;
      // The word of an interrupted table write may or may not be written
      if (pending_req.op == CfgTableWrite) begin
        for (int b = 0; b < NumBanks; b++) begin
          table_known[b][{pending_req.index[NodeWidth-1:1], 1'b0}] = 1'b0;
          table_known[b][{pending_req.index[NodeWidth-1:1], 1'b1}] = 1'b0;
        end
      end
    end
    repeat (cycles_in) tick();
    rst_n   = 1'b0;
    cfg_req = '0;
    count   = '0;
    // A logic reset leaves the RAM alone, but we treat its contents as lost
    model_reset();
    repeat (3) tick();
    rst_n = 1'b1;
  endtask

  // One cycle of directed deltas from one port
  task automatic pulse_count(input int unsigned port, input int unsigned b, input int unsigned inc,
                             input int unsigned dec);
    count[port].inc[b] = DeltaWidth'(inc);
    count[port].dec[b] = DeltaWidth'(dec);
    tick();
  endtask

  // Write an entry, then its neighbour in the same word, and read both back
  task automatic pair_check(input logic bank_sel, input int unsigned index);
    kz_cfg_rsp_t rsp;
    logic [ApbDataWidth-1:0] first;
    logic [ApbDataWidth-1:0] second;
    first  = random_entry();
    second = random_entry();
    do_op(CfgTableWrite, bank_sel, index, first, rsp);
    do_op(CfgTableRead, bank_sel, index, '0, rsp);
    do_op(CfgTableWrite, bank_sel, index ^ 1, second, rsp);
    do_op(CfgTableRead, bank_sel, index, '0, rsp);
    do_op(CfgTableRead, bank_sel, index ^ 1, '0, rsp);
  endtask

  // Firmware drain check of bank 0: a first read, a second one `distance` cycles
  // later, and count changes in `changes` cycles from the cycle before the first
  // read. The changes alternate between +1 and -1, so both reads see a count of
  // zero, and the event counters alone tell whether the bank moved.
  task automatic drain_check(input int unsigned distance, input int unsigned changes);
    kz_drain_status_t first_full;
    kz_drain_status_t first_narrow;
    kz_drain_status_t second_full;
    kz_drain_status_t second_narrow;
    bit full_drained;
    bit narrow_drained;
    bit want_full;
    bit want_narrow;

    repeat (4) tick();
    for (int unsigned i = 0; i <= distance + 1; i++) begin
      if (i == 1) begin
        first_full   = drain[0];
        first_narrow = narrow_drain[0];
      end
      if (i == distance + 1) begin
        second_full   = drain[0];
        second_narrow = narrow_drain[0];
      end
      if (i < changes) begin
        count[0].inc[0] = DeltaWidth'(i % 2 == 0);
        count[0].dec[0] = DeltaWidth'(i % 2 == 1);
      end
      tick();
    end

    full_drained = first_full.resident == '0 && second_full.resident == '0 &&
        first_full.events == second_full.events;
    narrow_drained = first_narrow.resident == '0 && second_narrow.resident == '0 &&
        first_narrow.events == second_narrow.events;
    want_full = changes % (1 << BankEventWidth) == 0;
    want_narrow = changes % (1 << NarrowEventBits) == 0;
    $display("drain check, reads %0d cycles apart, %0d changes: %0d-bit counter %s, %0d-bit %s",
             distance, changes, BankEventWidth, full_drained ? "drained" : "not drained",
             NarrowEventBits, narrow_drained ? "drained" : "not drained");
    if (full_drained != want_full || narrow_drained != want_narrow) begin
      $error("drain check: drained %b %b, want %b %b", full_drained, narrow_drained, want_full,
             want_narrow);
      errors++;
    end
    if (distance < (1 << NarrowEventBits) && changes != 0 && narrow_drained) begin
      $error("drain check passed after %0d changes with reads %0d cycles apart", changes,
             distance);
      errors++;
    end
  endtask

  task automatic random_op();
    kz_cfg_rsp_t rsp;
    int unsigned pick;
    int unsigned index;
    logic bank_sel;
    pick = $urandom_range(99);
    bank_sel = 1'($urandom_range(1));
    index = $urandom_range(NumNodes - 1);
    // Often a neighbour of a known entry, so both halves of words get used
    if ($urandom_range(1) == 1) index = index & 32'h0000_001F;
    if (pick < 35) begin
      do_op(CfgTableWrite, bank_sel, index, random_entry(), rsp);
    end else if (pick < 60) begin
      do_op(CfgTableRead, bank_sel, index, ApbDataWidth'($urandom()), rsp);
    end else if (pick < 70) begin
      do_op(CfgBitmapWrite, bank_sel, $urandom_range(BitmapWords - 1), $urandom(), rsp);
    end else if (pick < 78) begin
      do_op(CfgBitmapRead, bank_sel, $urandom_range(BitmapWords - 1), $urandom(), rsp);
    end else if (pick < 95) begin
      do_op(CfgBankCmd, bank_sel, index, bank_cmd(
            bank_cmd_e'($urandom_range(
                3
            )),
            1'($urandom_range(
                1
            )),
            epoch_t'($urandom_range(
                15
            )),
            1'($urandom_range(
                1))
            ), rsp);
    end else begin
      do_op(cfg_op_e'($urandom_range(5, 7)), bank_sel, index, $urandom(), rsp);
    end
  endtask

  initial begin
    kz_cfg_rsp_t rsp;
    errors = 0;
    ops_checked = 0;
    for (int s = 0; s < NumSeen; s++) seen[s] = 0;
    cfg_req = '0;
    count = '0;
    enable = 1'b1;
    delta_pct = 0;
    inc_bias = 0;
    drain_only = 1'b0;
    count_checks = 0;
    dead_addr = '0;
    done_seen = 1'b0;
    flight_req = '0;
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    #(ClkPeriod / 10);
    rst_n = 1'b1;

    // After reset: all banks free, bitmap all live, first access works at once
    for (int w = 0; w < BitmapWords; w++) begin
      do_op(CfgBitmapRead, 1'b0, w, '0, rsp);
    end

    // Read-modify-write keeps the other half of the word
    for (int i = 0; i < 40; i++) begin
      pair_check(1'($urandom_range(1)), $urandom_range(NumNodes - 1));
    end
    pair_check(1'b0, 0);
    pair_check(1'b1, NumNodes - 1);

    // Arm and commit bank 0
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdArm, 1'b0, 4'd3, 1'b1), rsp);
    expect_error(rsp, 1'b0, "arm of a free bank");
    expect_state(0, BankLoaded);
    do_op(CfgTableWrite, 1'b0, 5, random_entry(), rsp);
    expect_error(rsp, 1'b1, "table write to a loaded bank");
    do_op(CfgTableRead, 1'b0, 5, '0, rsp);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdArm, 1'b0, 4'd4, 1'b0), rsp);
    expect_error(rsp, 1'b1, "arm of a loaded bank");
    do_op(CfgBankCmd, 1'b1, 0, bank_cmd(BankCmdCommit, 1'b1, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b0, "commit");
    expect_state(0, BankCurrent);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdCommit, 1'b0, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b1, "commit with nothing loaded");
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdRetire, 1'b0, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b1, "retire");
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdNone, 1'b0, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b1, "no command");
    for (int op = 5; op < 8; op++) begin
      do_op(cfg_op_e'(op), 1'b0, 0, '0, rsp);
      expect_error(rsp, 1'b1, "illegal operation");
    end
    do_op(CfgTableWrite, 1'b0, 6, random_entry(), rsp);
    expect_error(rsp, 1'b1, "table write to the current bank");

    // Load and commit bank 1, bank 0 drains
    pair_check(1'b1, 100);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdArm, 1'b1, 4'd3, 1'b0), rsp);
    expect_error(rsp, 1'b1, "arm with the epoch of the current bank");
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdArm, 1'b1, 4'd4, 1'b0), rsp);
    expect_error(rsp, 1'b0, "arm of bank 1");
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdCommit, 1'b0, 4'd0, 1'b1), rsp);
    expect_error(rsp, 1'b0, "commit of bank 1");
    expect_state(0, BankDraining);
    expect_state(1, BankCurrent);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdArm, 1'b0, 4'd5, 1'b0), rsp);
    expect_error(rsp, 1'b1, "arm of a draining bank");
    do_op(CfgTableRead, 1'b1, 100, '0, rsp);
    do_op(CfgTableRead, 1'b1, 101, '0, rsp);
    do_op(CfgTableWrite, 1'b0, 100, random_entry(), rsp);
    expect_error(rsp, 1'b1, "table write to a draining bank");

    // A request in the cycle of the previous answer
    cfg_req.valid = 1'b1;
    cfg_req.op = CfgBankCmd;
    cfg_req.data = bank_cmd(BankCmdNone, 1'b0, 4'd0, 1'b0);
    tick();
    do_op(CfgBitmapRead, 1'b0, 3, '0, rsp);
    expect_error(rsp, 1'b0, "bitmap read right behind a bank command");

    // Both banks loaded: the command names the bank to commit
    apply_reset(0);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdArm, 1'b0, 4'd7, 1'b1), rsp);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdArm, 1'b1, 4'd8, 1'b0), rsp);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdCommit, 1'b1, 4'd0, 1'b1), rsp);
    expect_state(1, BankCurrent);
    expect_state(0, BankLoaded);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdCommit, 1'b1, 4'd0, 1'b0), rsp);
    expect_state(0, BankCurrent);
    expect_state(1, BankDraining);

    // Retire against the counts: bank 0 draining, bank 1 current
    apply_reset(0);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdArm, 1'b0, 4'd1, 1'b0), rsp);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdCommit, 1'b0, 4'd0, 1'b0), rsp);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdArm, 1'b1, 4'd2, 1'b0), rsp);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdCommit, 1'b0, 4'd0, 1'b0), rsp);
    expect_state(0, BankDraining);
    pulse_count(2, 0, 3, 0);
    pulse_count(NumPorts + 3, 1, 2, 0);
    repeat (3) tick();
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdRetire, 1'b0, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b1, "retire with three heads counted");
    pulse_count(NumPorts + 2, 0, 0, 3);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdRetire, 1'b0, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b1, "retire right behind the last decrement");
    count[5].inc[0] = 1;
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdRetire, 1'b0, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b1, "retire in the cycle of an increment");
    expect_state(0, BankDraining);
    pulse_count(5, 0, 0, 1);
    tick();
    pulse_count(4, 0, 2, 0);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdRetire, 1'b0, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b1, "retire right behind an increment into an empty bank");
    pulse_count(4, 0, 0, 2);
    tick();
    pulse_count(4, 0, 1, 0);
    pulse_count(6, 0, 0, 1);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdRetire, 1'b0, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b1, "retire right behind a decrement to zero");
    tick();
    count[1].inc[1] = 4;
    count[NumPorts].dec[1] = 1;
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdRetire, 1'b0, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b0, "retire of an empty bank while the other one counts");
    expect_state(0, BankFree);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdRetire, 1'b1, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b1, "retire of the current bank");

    // Arm and commit wait for enable, retire does not
    enable = 1'b0;
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdArm, 1'b0, 4'd3, 1'b0), rsp);
    expect_error(rsp, 1'b1, "arm while disabled");
    expect_state(0, BankFree);
    enable = 1'b1;
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdArm, 1'b0, 4'd3, 1'b0), rsp);
    expect_error(rsp, 1'b0, "arm once enabled");
    enable = 1'b0;
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdCommit, 1'b0, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b1, "commit while disabled");
    expect_state(0, BankLoaded);
    enable = 1'b1;
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdCommit, 1'b0, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b0, "commit once enabled");
    expect_state(1, BankDraining);
    pulse_count(NumPorts + 6, 1, 0, 5);
    tick();
    enable = 1'b0;
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdRetire, 1'b1, 4'd0, 1'b0), rsp);
    expect_error(rsp, 1'b0, "retire while disabled");
    expect_state(1, BankFree);
    enable = 1'b1;

    // Reset clears the counts and event counters and frees the banks
    for (int p = 0; p < NumCountPorts; p++) pulse_count(p, 0, 5, 0);
    repeat (3) tick();
    if (drain[0].resident !== ResidentWidth'(5 * NumCountPorts)) begin
      $error("resident count %0d before the reset", drain[0].resident);
      errors++;
    end
    apply_reset(0);
    tick();
    if (drain !== '0 || bank !== '0) begin
      $error("counts %h or banks %h not cleared by the reset", drain, bank);
      errors++;
    end

    // Drain checks inside the bound of the 4-bit counter, at it and beyond it
    apply_reset(0);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdArm, 1'b0, 4'd1, 1'b0), rsp);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdCommit, 1'b0, 4'd0, 1'b0), rsp);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdArm, 1'b1, 4'd2, 1'b0), rsp);
    do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdCommit, 1'b0, 4'd0, 1'b0), rsp);
    expect_state(0, BankDraining);
    drain_check(15, 0);
    for (int unsigned changes = 2; changes < (1 << NarrowEventBits); changes += 2) begin
      drain_check((1 << NarrowEventBits) - 1, changes);
    end
    drain_check(1 << NarrowEventBits, (1 << NarrowEventBits) - 2);
    drain_check(1 << NarrowEventBits, 1 << NarrowEventBits);
    drain_check((1 << NarrowEventBits) + 4, 1 << NarrowEventBits);
    drain_check((1 << NarrowEventBits) + 4, (1 << NarrowEventBits) + 2);
    drain_check(3 << NarrowEventBits, 2 << NarrowEventBits);

    // Random operations and deltas, resets now and then, some in the middle of an operation
    for (int round = 0; round < 40; round++) begin
      enable = $urandom_range(9) != 0;
      delta_pct = $urandom_range(100);
      inc_bias = $urandom_range(5, 40);
      drain_only = $urandom_range(2) == 0;
      apply_reset(0);
      for (int n = 0; n < 150; n++) begin
        random_op();
        // Next request in the cycle of the answer, or a few cycles later
        if ($urandom_range(1) == 1) tick();
      end
      // Drain the counts and retire whatever drains
      drain_only = 1'b1;
      delta_pct = 50;
      repeat (40) tick();
      for (int b = 0; b < NumBanks; b++) begin
        do_op(CfgBankCmd, 1'b0, 0, bank_cmd(BankCmdRetire, 1'(b), 4'd0, 1'b0), rsp);
      end
      // Leave an operation in flight and reset under it
      cfg_req.valid = 1'b1;
      cfg_req.op = cfg_op_e'($urandom_range(4));
      cfg_req.bank = 1'($urandom_range(1));
      cfg_req.index = NodeWidth'($urandom_range(BitmapWords - 1));
      cfg_req.data = $urandom();
      tick();
      cfg_req = '0;
      apply_reset($urandom_range(2));
    end

    for (int s = 0; s < NumSeen; s++) begin
      seen_e kind;
      kind = seen_e'(s);
      if (seen[s] == 0) begin
        $error("case %s never seen", kind.name());
        errors++;
      end
    end
    $display("%0d operations and %0d drain views checked", ops_checked, count_checks);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
