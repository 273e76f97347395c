// Unit testbench of the APB4 registers
module tb_regs;
  import kz_pkg::*;

  localparam kz_cfg_t Cfg = KzDefaultCfg;
  localparam int NumCounters = 7;
  localparam logic [31:0] EntryMask = Cfg.DetourTable ? 32'h0003_FFFF : 32'h0000_0FFF;
  localparam longint CounterMax = 64'hFFFF_FFFF;

  // Register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrNode = 12'h008;
  localparam logic [11:0] AddrRadix = 12'h00C;
  localparam logic [11:0] AddrThreshold = 12'h010;
  localparam logic [11:0] AddrHopBudget = 12'h014;
  localparam logic [11:0] AddrBankCmd = 12'h020;
  localparam logic [11:0] AddrBankStatus = 12'h024;
  localparam logic [11:0] AddrTableAddr = 12'h030;
  localparam logic [11:0] AddrTableData = 12'h034;
  localparam logic [11:0] AddrBitmapAddr = 12'h038;
  localparam logic [11:0] AddrBitmapData = 12'h03C;
  localparam logic [11:0] AddrLinkStatus = 12'h040;
  localparam logic [11:0] AddrCounter = 12'h080;

  // Counter order in the map
  localparam int CntDeadDest = 0;
  localparam int CntBadInject = 1;
  localparam int CntPoison = 2;
  localparam int CntRecoverBlocked = 3;
  localparam int CntRecoverHops = 4;
  localparam int CntEject = 5;
  localparam int CntLinkError = 6;

  logic                               clk;
  logic                               rst_n;
  kz_apb_req_t                        apb_req;
  kz_apb_rsp_t                        apb_rsp;
  kz_node_cfg_t                       node_cfg;
  kz_cfg_req_t                        cfg_req;
  kz_cfg_rsp_t                        cfg_rsp;
  kz_bank_t         [NumBanks-1:0]    bank;
  net_mask_t                          link_up;
  net_mask_t                          link_live;
  kz_port_events_t  [NumPorts-1:0]    port_events;
  kz_local_events_t                   local_events;
  kz_out_events_t   [NumPorts-1:0]    out_events;
  kz_mbox_events_t                    mbox_events;
  kz_drain_status_t [NumBanks-1:0]    drain;
  kz_mbox_cmd_t                       mbox_cmd;
  kz_mbox_status_t                    mbox_status;
  logic                               irq;

  int                                 errors;
  longint                             cycle;

  kz_regs #(
    .Cfg(Cfg)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .apb_req_i     (apb_req),
    .apb_rsp_o     (apb_rsp),
    .node_cfg_o    (node_cfg),
    .cfg_req_o     (cfg_req),
    .cfg_rsp_i     (cfg_rsp),
    .bank_i        (bank),
    .link_up_i     (link_up),
    .link_live_i   (link_live),
    .port_events_i (port_events),
    .local_events_i(local_events),
    .out_events_i  (out_events),
    .mbox_events_i (mbox_events),
    .drain_i       (drain),
    .mbox_cmd_o    (mbox_cmd),
    .mbox_status_i (mbox_status),
    .irq_o         (irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic coin();
    return logic'($urandom_range(1));
  endfunction

  function automatic void fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    if (irq !== 1'b0) fail("irq_o is not 0");
  end

  // Reconfiguration controller, answering after a random delay
  logic [31:0] table_model  [NumBanks][NumNodes];
  logic [31:0] bitmap_model [BitmapWords];
  kz_bank_t    bank_model   [NumBanks];
  int          delay_max;
  int          request_count;
  kz_cfg_req_t last_request;
  kz_cfg_rsp_t last_response;
  int          last_delay;
  int          countdown;
  logic        request_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign bank[b] = bank_model[b];
  end

  function automatic kz_cfg_rsp_t execute(input kz_cfg_req_t request);
    kz_cfg_rsp_t response;
    logic [1:0] command;
    int target;
    int loaded;
    response = '0;
    response.done = 1'b1;
    case (request.op)
      CfgBankCmd: begin
        command = request.data[1:0];
        target = int'(request.data[4]);
        if (command == 2'd1) begin
          if (bank_model[target].state == BankFree) begin
            bank_model[target].state = BankLoaded;
            bank_model[target].epoch = request.data[11:8];
            bank_model[target].region = request.data[12];
          end else begin
            response.error = 1'b1;
          end
        end else if (command == 2'd2) begin
          loaded = -1;
          for (int b = NumBanks - 1; b >= 0; b--) if (bank_model[b].state == BankLoaded) loaded = b;
          if (loaded < 0) begin
            response.error = 1'b1;
          end else begin
            for (int b = 0; b < NumBanks; b++)
              if (bank_model[b].state == BankCurrent) bank_model[b].state = BankDraining;
            bank_model[loaded].state = BankCurrent;
          end
        end else begin
          response.error = 1'b1;
        end
      end
      CfgTableWrite: begin
        if (bank_model[request.bank].state != BankFree) response.error = 1'b1;
        else table_model[request.bank][request.index] = request.data;
      end
      // Bits above the entry are left random, the registers must clear them
      CfgTableRead:
      response.data = table_model[request.bank][request.index] | ($urandom() & ~EntryMask);
      CfgBitmapWrite: bitmap_model[request.index[BitmapIndexWidth-1:0]] = request.data;
      CfgBitmapRead: response.data = bitmap_model[request.index[BitmapIndexWidth-1:0]];
      default: fail($sformatf("request with op %0d", request.op));
    endcase
    return response;
  endfunction

  kz_cfg_rsp_t pending_response;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp <= '0;
      countdown = -1;
      request_q = 1'b0;
    end else begin
      kz_cfg_rsp_t response;
      response = '0;
      response.error = coin();
      response.data = $urandom();
      if (cfg_req.valid) begin
        if (request_q) fail("reconfiguration request longer than one cycle");
        if (countdown >= 0) fail("reconfiguration request while one is open");
        request_count++;
        last_request = cfg_req;
        pending_response = execute(cfg_req);
        last_response = pending_response;
        countdown = $urandom_range(delay_max);
        last_delay = countdown;
      end
      request_q = cfg_req.valid;
      if (countdown == 0) begin
        response = pending_response;
        countdown = -1;
      end else if (countdown > 0) begin
        countdown--;
      end
      cfg_rsp <= response;
    end
  end

  // Event pulses and counter model
  typedef struct {
    longint cycle;
    int     amount;
  } pulse_t;

  pulse_t pulses       [NumCounters][$];
  longint counter_model[NumCounters];
  int     event_percent;

  always @(negedge clk) begin
    kz_port_events_t port;
    for (int p = 0; p < NumPorts; p++) begin
      port = '0;
      if ($urandom_range(99) < event_percent) port.dead_dest = 1'b1;
      if ($urandom_range(99) < event_percent) port.link_error = 1'b1;
      if ($urandom_range(99) < event_percent) port.recover_blocked = 1'b1;
      if ($urandom_range(99) < event_percent) port.recover_hops = 1'b1;
      if ($urandom_range(99) < event_percent) port.eject = 1'b1;
      port_events[p] = port;
    end
    local_events = '0;
    if ($urandom_range(99) < event_percent) local_events.bad_inject = 1'b1;
    if ($urandom_range(99) < event_percent) local_events.dead_dest = 1'b1;
    if ($urandom_range(99) < event_percent) local_events.poison_drop = 1'b1;
  end

  // Pulses as the registers sample them, summed per counter
  always @(posedge clk) begin
    if (rst_n) begin
      int amount[NumCounters];
      pulse_t pulse;
      foreach (amount[c]) amount[c] = 0;
      for (int p = 0; p < NumPorts; p++) begin
        amount[CntDeadDest] += int'(port_events[p].dead_dest);
        amount[CntLinkError] += int'(port_events[p].link_error);
        amount[CntRecoverBlocked] += int'(port_events[p].recover_blocked);
        amount[CntRecoverHops] += int'(port_events[p].recover_hops);
        amount[CntEject] += int'(port_events[p].eject);
      end
      amount[CntBadInject] += int'(local_events.bad_inject);
      amount[CntDeadDest] += int'(local_events.dead_dest);
      amount[CntPoison] += int'(local_events.poison_drop);
      foreach (amount[c]) begin
        if (amount[c] != 0) begin
          pulse.cycle = cycle;
          pulse.amount = amount[c];
          pulses[c].push_back(pulse);
        end
      end
    end
  end

  // An event in cycle t is read from cycle t + 3 on; a clear in cycle w drops events up to w - 2
  function automatic longint counter_at(input int c, input longint read_cycle);
    while (pulses[c].size() > 0 && pulses[c][0].cycle <= read_cycle - 3) begin
      counter_model[c] += longint'(pulses[c][0].amount);
      if (counter_model[c] > CounterMax) counter_model[c] = CounterMax;
      void'(pulses[c].pop_front());
    end
    return counter_model[c];
  endfunction

  function automatic void counter_clear(input int c, input longint write_cycle);
    while (pulses[c].size() > 0 && pulses[c][0].cycle <= write_cycle - 2)
      void'(pulses[c].pop_front());
    counter_model[c] = 0;
  endfunction

  // APB master and register model
  logic        enable_model;
  logic [11:0] self_model;
  logic [ 4:0] radix_model      [3];
  logic [11:0] threshold_model;
  logic [ 7:0] hop_budget_model;
  logic [11:0] table_index_model;
  logic        table_bank_model;
  logic [ 6:0] bitmap_word_model;
  int          idle_percent;
  int          accesses;
  int          waited_accesses;
  int          error_responses;
  int          saturated_reads;

  task automatic drive_idle();
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    apb_req.pwrite = coin();
    apb_req.paddr = 12'($urandom());
    apb_req.pwdata = $urandom();
    apb_req.pstrb = 4'($urandom());
    apb_req.pprot = 3'($urandom());
  endtask

  // Starts with the setup phase in the current cycle and returns at a falling edge
  task automatic apb_transfer(input logic write, input logic [11:0] address,
                              input logic [31:0] wdata, output logic [31:0] rdata,
                              output logic error, output int waits, output longint done_cycle);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = address;
    apb_req.pwdata = wdata;
    apb_req.pstrb = coin() ? 4'hF : 4'($urandom());
    apb_req.pprot = 3'($urandom());
    @(negedge clk);
    apb_req.penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready) break;
      waits++;
      if (waits > 50) begin
        fail($sformatf("access to %h never completes", address));
        break;
      end
    end
    rdata = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    done_cycle = cycle;
    // A transfer that follows at once overrides the idle values in this same time step
    @(negedge clk);
    drive_idle();
    if ($urandom_range(99) < idle_percent) repeat ($urandom_range(3, 1)) @(negedge clk);
  endtask

  function automatic logic legal_radix(input logic [4:0] radix);
    return radix >= 5'd1 && radix <= 5'd16;
  endfunction

  function automatic logic [31:0] bank_status();
    logic [31:0] value;
    value = '0;
    for (int b = 0; b < NumBanks; b++) begin
      value[16*b+:2] = bank_model[b].state;
      value[16*b+4+:4] = bank_model[b].epoch;
      value[16*b+8] = bank_model[b].region;
    end
    return value;
  endfunction

  // One access, checked against the model and the controller's answer
  task automatic access(input logic write, input logic [11:0] address, input logic [31:0] wdata,
                        output logic [31:0] rdata, output logic error);
    logic        mapped;
    logic        reconfig;
    logic [31:0] expected;
    logic        expect_error;
    int          waits;
    int          requests;
    longint      done_cycle;
    int          counter;
    cfg_op_e     op;

    mapped = 1'b1;
    reconfig = 1'b0;
    op = CfgBankCmd;
    counter = -1;
    unique case (address)
      AddrId, AddrCtrl, AddrNode, AddrRadix, AddrThreshold, AddrHopBudget, AddrBankStatus,
      AddrTableAddr, AddrBitmapAddr, AddrLinkStatus: ;
      AddrBankCmd: begin
        reconfig = write;
        op = CfgBankCmd;
      end
      AddrTableData: begin
        reconfig = 1'b1;
        op = write ? CfgTableWrite : CfgTableRead;
      end
      AddrBitmapData: begin
        reconfig = 1'b1;
        op = write ? CfgBitmapWrite : CfgBitmapRead;
      end
      default: begin
        if (int'(address) >= int'(AddrCounter) &&
            int'(address) < int'(AddrCounter) + 4 * NumCounters && address[1:0] == 2'b00)
          counter = (int'(address) - int'(AddrCounter)) / 4;
        else mapped = 1'b0;
      end
    endcase

    requests = request_count;
    apb_transfer(write, address, wdata, rdata, error, waits, done_cycle);
    accesses++;
    if (waits != 0) waited_accesses++;
    if (error) error_responses++;

    // Wait states and the request to the controller
    if (reconfig) begin
      if (request_count != requests + 1) begin
        fail($sformatf("%h: %0d controller requests", address, request_count - requests));
      end else begin
        if (waits != last_delay + 1)
          fail($sformatf("%h: %0d wait states for a controller delay of %0d", address, waits,
                         last_delay));
        if (last_request.op != op) fail($sformatf("%h: controller op %0d", address, last_request.op));
        case (op)
          CfgBankCmd:
          if (last_request.data != wdata) fail("bank command data");
          CfgTableWrite: begin
            if (last_request.bank != table_bank_model || last_request.index != table_index_model)
              fail("table write position");
            if (last_request.data != (wdata & EntryMask)) fail("table write data");
          end
          CfgTableRead:
          if (last_request.bank != table_bank_model || last_request.index != table_index_model)
            fail("table read position");
          CfgBitmapWrite: begin
            if (last_request.index != 12'(bitmap_word_model)) fail("bitmap write word");
            if (last_request.data != wdata) fail("bitmap write data");
          end
          default:
          if (last_request.index != 12'(bitmap_word_model)) fail("bitmap read word");
        endcase
      end
    end else begin
      if (request_count != requests) fail($sformatf("%h: unexpected controller request", address));
      if (waits != 0) fail($sformatf("%h: %0d wait states", address, waits));
    end

    // Error response
    expect_error = !mapped || (reconfig && last_response.error) ||
                   (write && address == AddrRadix &&
                    !(legal_radix(wdata[4:0]) && legal_radix(wdata[12:8]) &&
                      legal_radix(wdata[20:16])));
    if (error != expect_error)
      fail($sformatf("%s %h: PSLVERR %0b, expected %0b", write ? "write" : "read", address, error,
                     expect_error));

    // Read data
    if (!write && !expect_error) begin
      expected = '0;
      unique case (address)
        AddrId: expected = 32'h4B5A_0100;
        AddrCtrl: expected[0] = enable_model;
        AddrNode: expected[11:0] = self_model;
        AddrRadix: begin
          expected[4:0] = radix_model[0];
          expected[12:8] = radix_model[1];
          expected[20:16] = radix_model[2];
        end
        AddrThreshold: expected[11:0] = threshold_model;
        AddrHopBudget: expected[7:0] = hop_budget_model;
        AddrBankCmd: expected = '0;
        AddrBankStatus: expected = bank_status();
        AddrTableAddr: begin
          expected[11:0] = table_index_model;
          expected[16] = table_bank_model;
        end
        AddrTableData: expected = last_response.data & EntryMask;
        AddrBitmapAddr: expected[6:0] = bitmap_word_model;
        AddrBitmapData: expected = last_response.data;
        AddrLinkStatus: begin
          expected[5:0] = link_up;
          expected[13:8] = link_live;
        end
        default: expected = 32'(counter_at(counter, done_cycle));
      endcase
      if (rdata != expected)
        fail($sformatf("read %h: %h, expected %h", address, rdata, expected));
      if (counter >= 0 && expected == 32'hFFFF_FFFF) saturated_reads++;
    end

    // Register model
    if (write && !expect_error) begin
      unique case (address)
        AddrCtrl: enable_model = wdata[0];
        AddrNode: self_model = wdata[11:0];
        AddrRadix: radix_model = '{wdata[4:0], wdata[12:8], wdata[20:16]};
        AddrThreshold: threshold_model = wdata[11:0];
        AddrHopBudget: hop_budget_model = wdata[7:0];
        AddrTableAddr: begin
          table_index_model = wdata[11:0];
          table_bank_model = wdata[16];
        end
        AddrTableData: table_index_model++;
        AddrBitmapAddr: bitmap_word_model = wdata[6:0];
        AddrBitmapData: bitmap_word_model++;
        default: if (counter >= 0) counter_clear(counter, done_cycle);
      endcase
    end
    check_outputs();
  endtask

  task automatic check_outputs();
    if (node_cfg.enable != enable_model) fail("node_cfg_o.enable");
    if (node_cfg.self != self_model) fail("node_cfg_o.self");
    if (node_cfg.radix_x != radix_model[0]) fail("node_cfg_o.radix_x");
    if (node_cfg.radix_y != radix_model[1]) fail("node_cfg_o.radix_y");
    if (node_cfg.radix_z != radix_model[2]) fail("node_cfg_o.radix_z");
    if (node_cfg.threshold != threshold_model) fail("node_cfg_o.threshold");
    if (node_cfg.hop_budget != hop_budget_model) fail("node_cfg_o.hop_budget");
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic error;
    access(1'b1, address, wdata, rdata, error);
  endtask

  task automatic read_reg(input logic [11:0] address);
    logic [31:0] rdata;
    logic error;
    access(1'b0, address, 32'($urandom()), rdata, error);
  endtask

  task automatic write_expect(input logic [11:0] address, input logic [31:0] wdata,
                              input logic expect_error);
    logic [31:0] rdata;
    logic error;
    access(1'b1, address, wdata, rdata, error);
    if (error != expect_error)
      fail($sformatf("write %h = %h: PSLVERR %0b in the directed case", address, wdata, error));
  endtask

  task automatic reset_models();
    enable_model = 1'b0;
    self_model = '0;
    radix_model = '{5'd16, 5'd16, 5'd16};
    threshold_model = 12'd128;
    hop_budget_model = 8'd64;
    table_index_model = '0;
    table_bank_model = 1'b0;
    bitmap_word_model = '0;
    foreach (counter_model[c]) begin
      counter_model[c] = 0;
      pulses[c].delete();
    end
  endtask

  task automatic read_all();
    for (int a = 0; a <= 12'h098; a += 4) read_reg(12'(a));
  endtask

  // Sequence
  task automatic hold_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    // An access already under way sees PREADY low throughout the reset
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b1;
    apb_req.paddr = AddrId;
    apb_req.pwrite = 1'b0;
    reset_models();
    repeat (cycles) begin
      @(negedge clk);
      if (apb_rsp.pready) fail("PREADY high in reset");
      if (cfg_req.valid) fail("controller request in reset");
    end
  endtask

  initial begin
    logic [31:0] rdata;
    logic error;
    longint done_cycle;
    int waits;
    logic [NumCounters-1:0][31:0] preset;

    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    delay_max = 4;
    idle_percent = 30;
    event_percent = 10;
    link_up = '0;
    link_live = '0;
    out_events = '0;
    mbox_events = '0;
    drain = '0;
    mbox_status = '0;
    foreach (bank_model[b]) bank_model[b] = '0;
    foreach (bitmap_model[w]) bitmap_model[w] = '0;
    for (int b = 0; b < NumBanks; b++)
      for (int n = 0; n < NumNodes; n++) table_model[b][n] = '0;
    drive_idle();
    reset_models();
    repeat (3) @(negedge clk);
    if (apb_rsp.pready) fail("PREADY high in reset");

    // Setup phase in the cycle that reset is released
    rst_n = 1'b1;
    apb_transfer(1'b0, AddrId, 32'h0, rdata, error, waits, done_cycle);
    if (waits != 0 || error || rdata != 32'h4B5A_0100)
      fail($sformatf("first access after reset: %0d waits, PSLVERR %0b, %h", waits, error, rdata));

    // Reset values
    read_all();
    check_outputs();

    // Every byte address, read and then written with random data
    for (int a = 0; a < 4096; a++) begin
      read_reg(12'(a));
      write_reg(12'(a), $urandom());
    end
    read_all();

    // Radix fields one at a time, every value
    for (int field = 0; field < 3; field++) begin
      for (int value = 0; value < 32; value++) begin
        logic [4:0] radix[3];
        radix = '{5'($urandom_range(16, 1)), 5'($urandom_range(16, 1)), 5'($urandom_range(16, 1))};
        radix[field] = 5'(value);
        write_expect(AddrRadix, {11'($urandom()), radix[2], 3'($urandom()), radix[1], 3'($urandom()),
                                 radix[0]}, !legal_radix(5'(value)));
        read_reg(AddrRadix);
      end
    end

    // Bank commands against the controller model
    hold_reset(2);
    @(negedge clk);
    rst_n = 1'b1;
    foreach (bank_model[b]) bank_model[b] = '0;
    write_expect(AddrBankCmd, 32'h0000_0000, 1'b1);
    write_expect(AddrBankCmd, 32'h0000_0003, 1'b1);
    write_expect(AddrBankCmd, 32'h0000_0002, 1'b1);
    write_expect(AddrBankCmd, 32'h0000_1701, 1'b0);
    read_reg(AddrBankStatus);
    write_expect(AddrBankCmd, 32'h0000_0501, 1'b1);
    write_expect(AddrBankCmd, 32'h0000_0002, 1'b0);
    read_reg(AddrBankStatus);
    write_expect(AddrBankCmd, 32'h0000_0002, 1'b1);
    write_expect(AddrBankCmd, 32'h0000_0911, 1'b0);
    write_expect(AddrBankCmd, 32'h0000_0002, 1'b0);
    read_reg(AddrBankStatus);
    read_reg(AddrBankCmd);

    // Table port: refused in a bank that is not free, no step on refusal, wrap at 4,095
    write_expect(AddrTableAddr, 32'h0000_0123, 1'b0);
    write_expect(AddrTableData, 32'h0001_2345, 1'b1);
    read_reg(AddrTableAddr);
    foreach (bank_model[b]) bank_model[b] = '0;
    write_expect(AddrTableAddr, 32'h0001_0FFE, 1'b0);
    for (int i = 0; i < 4; i++) write_expect(AddrTableData, $urandom(), 1'b0);
    read_reg(AddrTableAddr);
    write_expect(AddrTableAddr, 32'hFFFE_0FFE, 1'b0);
    for (int i = 0; i < 4; i++) begin
      read_reg(AddrTableData);
      read_reg(AddrTableAddr);
    end
    bank_model[1].state = BankLoaded;
    write_expect(AddrTableAddr, 32'h0001_0000, 1'b0);
    write_expect(AddrTableData, $urandom(), 1'b1);
    read_reg(AddrTableAddr);
    read_reg(AddrTableData);
    bank_model[1].state = BankFree;
    for (int i = 0; i < 40; i++) begin
      write_reg(AddrTableAddr, {15'($urandom()), 1'($urandom()), 4'($urandom()), 12'($urandom())});
      write_expect(AddrTableData, $urandom(), 1'b0);
      write_reg(AddrTableAddr, {15'($urandom()), 1'($urandom()), 4'($urandom()), 12'($urandom())});
      read_reg(AddrTableData);
    end

    // Bitmap port: steps and wraps at 127
    write_expect(AddrBitmapAddr, 32'hFFFF_FF7D, 1'b0);
    for (int i = 0; i < 5; i++) write_expect(AddrBitmapData, $urandom(), 1'b0);
    read_reg(AddrBitmapAddr);
    write_expect(AddrBitmapAddr, 32'h0000_007D, 1'b0);
    for (int i = 0; i < 5; i++) begin
      read_reg(AddrBitmapData);
      read_reg(AddrBitmapAddr);
    end

    // Every controller delay, back to back and with gaps
    for (int delay = 0; delay < 8; delay++) begin
      delay_max = delay;
      idle_percent = (delay % 2 == 0) ? 0 : 50;
      for (int i = 0; i < 12; i++) begin
        case ($urandom_range(5))
          0: read_reg(AddrTableData);
          1: write_reg(AddrTableData, $urandom());
          2: read_reg(AddrBitmapData);
          3: write_reg(AddrBitmapData, $urandom());
          4: write_reg(AddrBankCmd, $urandom());
          default: read_reg(12'(4 * $urandom_range(38)));
        endcase
      end
    end
    delay_max = 4;
    idle_percent = 30;

    // Status inputs
    for (int i = 0; i < 50; i++) begin
      @(negedge clk);
      link_up = 6'($urandom());
      link_live = 6'($urandom());
      foreach (bank_model[b]) bank_model[b] = kz_bank_t'(7'($urandom()));
      read_reg(AddrLinkStatus);
      read_reg(AddrBankStatus);
    end

    // Counters under random events, read and cleared at random
    for (int rate = 0; rate <= 100; rate += 25) begin
      event_percent = rate;
      for (int i = 0; i < 200; i++) begin
        if ($urandom_range(3) == 0) write_reg(AddrCounter + 12'(4 * $urandom_range(NumCounters - 1)),
                                              $urandom());
        else read_reg(AddrCounter + 12'(4 * $urandom_range(NumCounters - 1)));
      end
    end

    // Saturation: start each counter just below the top, with all sources pulsing
    event_percent = 0;
    repeat (6) @(negedge clk);
    for (int c = 0; c < NumCounters; c++) void'(counter_at(c, cycle + 10));
    preset = '{32'h7FFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FF00, 32'hFFFF_FFFE, 32'hFFFF_FFF0,
               32'hFFFF_FFFA, 32'hFFFF_FFC0};
    force dut.count_q = preset;
    @(negedge clk);
    release dut.count_q;
    foreach (counter_model[c]) counter_model[c] = longint'(preset[c]);
    event_percent = 100;
    for (int i = 0; i < 60; i++) read_reg(AddrCounter + 12'(4 * (i % NumCounters)));
    event_percent = 50;
    for (int i = 0; i < 60; i++) read_reg(AddrCounter + 12'(4 * (i % NumCounters)));
    for (int c = 0; c < NumCounters; c++) begin
      write_reg(AddrCounter + 12'(4 * c), $urandom());
      read_reg(AddrCounter + 12'(4 * c));
    end
    event_percent = 0;
    repeat (6) @(negedge clk);
    for (int c = 0; c < NumCounters; c++) begin
      write_reg(AddrCounter + 12'(4 * c), 32'h0);
      read_reg(AddrCounter + 12'(4 * c));
    end

    // Setup phase in the first full cycle after a reset, to a controller register
    event_percent = 10;
    hold_reset(3);
    @(negedge clk);
    rst_n = 1'b1;
    drive_idle();
    foreach (bank_model[b]) bank_model[b] = '0;
    @(negedge clk);
    read_reg(AddrTableData);
    read_all();

    // Reset released together with the setup phase of a plain write
    hold_reset(2);
    @(negedge clk);
    rst_n = 1'b1;
    write_reg(AddrThreshold, 32'h0000_0ABC);
    read_all();
    write_reg(AddrCtrl, 32'h1);
    write_reg(AddrHopBudget, 32'h0);
    write_reg(AddrThreshold, 32'h0);
    read_all();

    // An access still under way when reset is released completes in its second
    // cycle, because PREADY is low in the first
    hold_reset(2);
    apb_req.pwrite = 1'b1;
    apb_req.paddr = AddrThreshold;
    apb_req.pwdata = 32'h0000_0321;
    @(negedge clk);
    rst_n = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready) break;
      waits++;
      if (waits > 5) begin
        fail("access across the reset never completes");
        break;
      end
    end
    if (waits != 1 || apb_rsp.pslverr)
      fail($sformatf("access across the reset: %0d waits, PSLVERR %0b", waits, apb_rsp.pslverr));
    @(negedge clk);
    drive_idle();
    threshold_model = 12'h321;
    check_outputs();
    read_all();

    // Random traffic over the whole map
    idle_percent = 20;
    for (int i = 0; i < 3000; i++) begin
      logic [11:0] address;
      address = ($urandom_range(9) == 0) ? 12'($urandom()) : 12'(4 * $urandom_range(38));
      if (address == AddrCtrl || address == AddrRadix || coin()) read_reg(address);
      else write_reg(address, $urandom());
    end

    if (saturated_reads < NumCounters) fail($sformatf("only %0d saturated reads", saturated_reads));
    repeat (5) @(negedge clk);
    $display("%0d accesses, %0d with wait states, %0d with PSLVERR, %0d controller requests",
             accesses, waited_accesses, error_responses, request_count);
    $display("%0d reads of a saturated counter", saturated_reads);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #20_000_000;
    fail("time-out");
    $finish;
  end

endmodule
