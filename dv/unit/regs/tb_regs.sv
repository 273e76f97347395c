// Unit testbench of the APB4 registers
module tb_regs;
  import kz_pkg::*;

  localparam kz_cfg_t Cfg = KzDefaultCfg;
  localparam int NumCounters = 13;
  localparam int EventDepth = Cfg.EventDepth;
  localparam logic [31:0] EntryMask = Cfg.DetourTable ? 32'h0003_FFFF : 32'h0000_0FFF;
  localparam longint CounterMax = 64'hFFFF_FFFF;

  // Register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrNode = 12'h008;
  localparam logic [11:0] AddrRadix = 12'h00C;
  localparam logic [11:0] AddrThreshold = 12'h010;
  localparam logic [11:0] AddrHopBudget = 12'h014;
  localparam logic [11:0] AddrThrottleGap = 12'h018;
  localparam logic [11:0] AddrFaultReport = 12'h01C;
  localparam logic [11:0] AddrBankCmd = 12'h020;
  localparam logic [11:0] AddrBankStatus = 12'h024;
  localparam logic [11:0] AddrDrain0 = 12'h028;
  localparam logic [11:0] AddrDrain1 = 12'h02C;
  localparam logic [11:0] AddrTableAddr = 12'h030;
  localparam logic [11:0] AddrTableData = 12'h034;
  localparam logic [11:0] AddrBitmapAddr = 12'h038;
  localparam logic [11:0] AddrBitmapData = 12'h03C;
  localparam logic [11:0] AddrLinkStatus = 12'h040;
  localparam logic [11:0] AddrMboxData0 = 12'h050;
  localparam logic [11:0] AddrMboxData1 = 12'h054;
  localparam logic [11:0] AddrMboxData2 = 12'h058;
  localparam logic [11:0] AddrMboxCmd = 12'h05C;
  localparam logic [11:0] AddrMboxStatus = 12'h060;
  localparam logic [11:0] AddrMboxRx0 = 12'h064;
  localparam logic [11:0] AddrMboxRx3 = 12'h070;
  localparam logic [11:0] AddrMboxPop = 12'h074;
  localparam logic [11:0] AddrCounter = 12'h080;
  localparam logic [11:0] AddrEventStatus = 12'h0C0;
  localparam logic [11:0] AddrEventData = 12'h0C4;
  localparam logic [11:0] AddrIrqStatus = 12'h0D0;
  localparam logic [11:0] AddrIrqEnable = 12'h0D4;
  localparam logic [11:0] AddrLast = 12'h0D4;

  // Counter order in the map
  localparam int CntDeadDest = 0;
  localparam int CntBadInject = 1;
  localparam int CntPoison = 2;
  localparam int CntRecoverBlocked = 3;
  localparam int CntRecoverHops = 4;
  localparam int CntEject = 5;
  localparam int CntLinkError = 6;
  localparam int CntTruncate = 7;
  localparam int CntDrain = 8;
  localparam int CntDrainFlit = 9;
  localparam int CntTimeout = 10;
  localparam int CntReinject = 11;
  localparam int CntMailbox = 12;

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

  logic hold_events;

  always @(negedge clk) begin
    kz_port_events_t port;
    if (!hold_events) begin
    for (int p = 0; p < NumPorts; p++) begin
      port = '0;
      if ($urandom_range(99) < event_percent) port.dead_dest = 1'b1;
      if ($urandom_range(99) < event_percent) port.link_error = 1'b1;
      if ($urandom_range(99) < event_percent) port.recover_blocked = 1'b1;
      if ($urandom_range(99) < event_percent) port.recover_hops = 1'b1;
      if ($urandom_range(99) < event_percent) port.eject = 1'b1;
      if ($urandom_range(99) < event_percent) port.eject_timeout = 1'b1;
      if ($urandom_range(99) < event_percent) port.truncate = 1'b1;
      port_events[p] = port;
      out_events[p] = '0;
      if ($urandom_range(99) < event_percent) out_events[p].drain_packet = 1'b1;
      if ($urandom_range(99) < event_percent) out_events[p].drain_flit = 1'b1;
    end
    local_events = '0;
    if ($urandom_range(99) < event_percent) local_events.bad_inject = 1'b1;
    if ($urandom_range(99) < event_percent) local_events.dead_dest = 1'b1;
    if ($urandom_range(99) < event_percent) local_events.poison_drop = 1'b1;
    if ($urandom_range(99) < event_percent) local_events.reinject = 1'b1;
    if ($urandom_range(999) < 10 * event_percent / 4) link_live = link_live ^ 6'(1 << $urandom_range(5));
    end
    foreach (drain[b]) drain[b] = kz_drain_status_t'($urandom());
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
        amount[CntTimeout] += int'(port_events[p].eject_timeout);
        amount[CntTruncate] += int'(port_events[p].truncate);
        amount[CntDrain] += int'(out_events[p].drain_packet);
        amount[CntDrainFlit] += int'(out_events[p].drain_flit);
      end
      amount[CntBadInject] += int'(local_events.bad_inject);
      amount[CntDeadDest] += int'(local_events.dead_dest);
      amount[CntPoison] += int'(local_events.poison_drop);
      amount[CntReinject] += int'(local_events.reinject);
      amount[CntMailbox] += int'(mbox_events.arrival);
      foreach (amount[c]) begin
        if (amount[c] != 0) begin
          pulse.cycle = cycle;
          pulse.amount = amount[c];
          pulses[c].push_back(pulse);
        end
      end
    end
  end

  // An event in cycle t is read from cycle t + 3 on. A clear in cycle w drops exactly the
  // events a read in cycle w shows, those up to w - 3, and keeps the later ones.
  function automatic longint counter_at(input int c, input longint read_cycle);
    while (pulses[c].size() > 0 && pulses[c][0].cycle <= read_cycle - 3) begin
      counter_model[c] += longint'(pulses[c][0].amount);
      if (counter_model[c] > CounterMax) counter_model[c] = CounterMax;
      void'(pulses[c].pop_front());
    end
    return counter_model[c];
  endfunction

  function automatic void counter_clear(input int c, input longint write_cycle);
    while (pulses[c].size() > 0 && pulses[c][0].cycle <= write_cycle - 3)
      void'(pulses[c].pop_front());
    counter_model[c] = 0;
  endfunction


  // Mailbox: TX busy for a while after each send, an RX FIFO filled at random
  typedef struct {
    logic [11:0] dest;
    logic [2:0]  port;
    logic        neighbour;
    logic [79:0] payload;
  } send_t;

  send_t        send_expected[$];
  logic [31:0]  mbox_data_model[3];
  logic [31:0]  last_event_read;
  logic [127:0] rx_queue[$];
  int           busy_left;
  int           arrival_percent;
  int           sends_seen;
  int           pops_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_left = 0;
      rx_queue.delete();
      mbox_status <= '0;
      mbox_events <= '0;
    end else begin
      kz_mbox_status_t status;
      logic arrival;
      // A send accepted in this cycle is expected as a pulse in the next
      if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
          apb_req.paddr == AddrMboxCmd && !apb_rsp.pslverr) begin
        send_t send;
        send.dest = apb_req.pwdata[11:0];
        send.port = apb_req.pwdata[14:12];
        send.neighbour = apb_req.pwdata[16];
        send.payload = {mbox_data_model[2][15:0], mbox_data_model[1], mbox_data_model[0]};
        send_expected.push_back(send);
      end
      if (mbox_cmd.send) begin
        sends_seen++;
        if (mbox_status.tx_busy) fail("mailbox send while TX busy");
        if (send_expected.size() == 0) begin
          fail("mailbox send without an accepted MBOX_TX_CMD write");
        end else begin
          send_t expected;
          expected = send_expected.pop_front();
          if (mbox_cmd.dest != expected.dest || mbox_cmd.port != expected.port ||
              mbox_cmd.neighbour != expected.neighbour || mbox_cmd.payload != expected.payload)
            fail($sformatf("mailbox send fields %h %0d %0b %h, expected %h %0d %0b %h",
                           mbox_cmd.dest, mbox_cmd.port, mbox_cmd.neighbour, mbox_cmd.payload,
                           expected.dest, expected.port, expected.neighbour, expected.payload));
        end
        busy_left = $urandom_range(8, 1);
      end else if (busy_left > 0) begin
        busy_left--;
      end
      if (mbox_cmd.pop) begin
        pops_seen++;
        if (rx_queue.size() == 0) fail("mailbox pop while the RX FIFO is empty");
        else void'(rx_queue.pop_front());
      end
      arrival = rx_queue.size() < Cfg.MailboxDepth && $urandom_range(99) < arrival_percent;
      if (arrival) rx_queue.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
      status = '0;
      status.tx_busy = busy_left > 0;
      status.rx_count = 4'(rx_queue.size());
      status.rx_valid = rx_queue.size() > 0;
      // Data behind an empty FIFO is left random, the registers must read 0
      status.rx_data = (rx_queue.size() > 0) ? rx_queue[0] :
                       {$urandom(), $urandom(), $urandom(), $urandom()};
      mbox_status <= status;
      mbox_events <= '0;
      mbox_events.arrival <= arrival;
      mbox_events.sent <= coin();
      mbox_events.report <= coin();
    end
  end

  // Event FIFO, error cause and interrupt, cycle by cycle. Reads of EVENT_STATUS,
  // EVENT_DATA and IRQ_STATUS are checked here against the state of their cycle.
  kz_port_events_t  [NumPorts-1:0] m_port_q;
  kz_out_events_t   [NumPorts-1:0] m_out_q;
  kz_local_events_t                m_local_q;
  logic                            m_arrival_q;
  logic                            m_bank_error_q;
  logic             [5:0]          m_live_q;
  logic             [5:0]          m_live_prev_q;
  logic             [15:0]         m_time;
  logic             [7:0]          m_pending   [12];
  logic             [15:0]         m_stamp     [12];
  logic             [31:0]         m_fifo      [$];
  logic                            m_overflow;
  logic                            m_overflow_event_q;
  logic                            m_error;
  logic             [2:0]          m_irq_enable;
  logic                            m_irq;
  int                              entries_pushed;
  int                              entries_dropped;
  int                              event_reads;
  int                              irq_high_cycles;

  function automatic logic [7:0] kind_mask(input int kind);
    logic [7:0] mask;
    mask = '0;
    for (int p = 0; p < NumPorts; p++) begin
      case (kind)
        3: mask[p] = m_port_q[p].dead_dest;
        4: mask[p] = m_port_q[p].truncate;
        5: mask[p] = m_out_q[p].drain_packet;
        8: mask[p] = m_port_q[p].recover_blocked || m_port_q[p].recover_hops;
        9: mask[p] = m_port_q[p].eject || m_port_q[p].eject_timeout;
        12: mask[p] = m_port_q[p].link_error;
        default: ;
      endcase
    end
    for (int n = 0; n < 6; n++) begin
      if (kind == 1) mask[n+1] = m_live_prev_q[n] && !m_live_q[n];
      if (kind == 2) mask[n+1] = !m_live_prev_q[n] && m_live_q[n];
    end
    case (kind)
      3: mask[0] = mask[0] || m_local_q.dead_dest;
      6: mask[0] = m_local_q.bad_inject;
      7: mask[0] = m_local_q.poison_drop;
      10: mask[7] = m_arrival_q;
      11: mask[7] = m_bank_error_q;
      default: ;
    endcase
    return mask;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_port_q = '0;
      m_out_q = '0;
      m_local_q = '0;
      m_arrival_q = 1'b0;
      m_bank_error_q = 1'b0;
      m_live_q = '0;
      m_live_prev_q = '0;
      m_time = '0;
      foreach (m_pending[k]) begin
        m_pending[k] = '0;
        m_stamp[k] = '0;
      end
      m_fifo.delete();
      m_overflow = 1'b0;
      m_overflow_event_q = 1'b0;
      m_error = 1'b0;
      m_irq_enable = '0;
      m_irq = 1'b0;
    end else begin
      logic        done;
      logic        read_ok;
      logic        write_ok;
      logic [31:0] status_word;
      logic [2:0]  irq_status;
      logic        push;
      logic [31:0] entry;
      logic        pop;
      logic        drop;
      logic        link_error;
      logic [7:0]  picked[12];

      // Transfers that complete in this cycle
      done = apb_req.psel && apb_req.penable && apb_rsp.pready;
      read_ok = done && !apb_req.pwrite && !apb_rsp.pslverr;
      write_ok = done && apb_req.pwrite && !apb_rsp.pslverr;

      irq_status = {m_error, mbox_status.rx_valid, logic'(m_fifo.size() > 0)};
      if (irq !== m_irq) fail($sformatf("irq_o %b, expected %b", irq, m_irq));
      irq_high_cycles += int'(m_irq);
      if (read_ok && apb_req.paddr == AddrEventStatus) begin
        status_word = '0;
        status_word[4:0] = 5'(m_fifo.size());
        status_word[8] = m_overflow;
        if (apb_rsp.prdata != status_word)
          fail($sformatf("EVENT_STATUS %h, expected %h", apb_rsp.prdata, status_word));
      end
      if (read_ok && apb_req.paddr == AddrEventData) begin
        event_reads++;
        if (apb_rsp.prdata != ((m_fifo.size() > 0) ? m_fifo[0] : 32'h0))
          fail($sformatf("EVENT_DATA %h, expected %h", apb_rsp.prdata,
                         (m_fifo.size() > 0) ? m_fifo[0] : 32'h0));
        if (m_fifo.size() > 0) last_event_read = m_fifo[0];
        else last_event_read = '0;
      end
      if (read_ok && apb_req.paddr == AddrIrqStatus && apb_rsp.prdata != {29'h0, irq_status})
        fail($sformatf("IRQ_STATUS %h, expected %h", apb_rsp.prdata, irq_status));

      // Entry of this cycle, lowest kind then lowest port
      push = 1'b0;
      entry = '0;
      foreach (picked[k]) picked[k] = '0;
      for (int k = 0; k < 12 && !push; k++) begin
        for (int p = 0; p < 8 && !push; p++) begin
          if (m_pending[k][p]) begin
            push = 1'b1;
            entry = {m_stamp[k], 4'h0, 4'(p), 4'h0, 4'(k + 1)};
            picked[k][p] = 1'b1;
          end
        end
      end
      pop = read_ok && apb_req.paddr == AddrEventData && m_fifo.size() > 0;
      drop = push && m_fifo.size() == EventDepth && !pop;
      if (pop) void'(m_fifo.pop_front());
      if (push && !drop) begin
        m_fifo.push_back(entry);
        entries_pushed++;
      end
      if (drop) entries_dropped++;

      // Sticky flags, a new error wins over its clear
      link_error = 1'b0;
      foreach (m_port_q[p]) link_error |= m_port_q[p].link_error;
      if (m_overflow_event_q || m_bank_error_q || link_error) m_error = 1'b1;
      else if (write_ok && apb_req.paddr == AddrIrqStatus && apb_req.pwdata[2]) m_error = 1'b0;
      m_overflow = drop || (m_overflow &&
                            !(write_ok && apb_req.paddr == AddrEventStatus && apb_req.pwdata[8]));
      m_overflow_event_q = drop;
      m_irq = |(irq_status & m_irq_enable);
      if (write_ok && apb_req.paddr == AddrIrqEnable) m_irq_enable = apb_req.pwdata[2:0];

      // Pending kinds take the events registered in the previous cycle
      for (int k = 0; k < 12; k++) begin
        logic [7:0] remaining;
        logic [7:0] arriving;
        remaining = m_pending[k] & ~picked[k];
        arriving = kind_mask(k + 1);
        if (remaining == '0 && arriving != '0) m_stamp[k] = m_time;
        m_pending[k] = remaining | arriving;
      end

      // Inputs registered for the next cycle
      m_port_q = port_events;
      m_out_q = out_events;
      m_local_q = local_events;
      m_arrival_q = mbox_events.arrival;
      m_bank_error_q = done && apb_req.pwrite && apb_req.paddr == AddrBankCmd && apb_rsp.pslverr;
      m_live_prev_q = m_live_q;
      m_live_q = link_live;
      m_time++;
    end
  end

  // APB master and register model
  kz_mbox_status_t                 status_at_done;
  net_mask_t                       live_at_done;
  kz_drain_status_t [NumBanks-1:0] drain_at_done;
  logic        [ 5:0] throttle_gap_model;
  logic               report_enable_model;
  logic        [11:0] report_dest_model;
  int                 mbox_sends;
  int                 mbox_refusals;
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
    status_at_done = mbox_status;
    live_at_done = link_live;
    drain_at_done = drain;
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
      AddrId, AddrCtrl, AddrNode, AddrRadix, AddrThreshold, AddrHopBudget, AddrThrottleGap,
      AddrFaultReport, AddrBankStatus, AddrDrain0, AddrDrain1, AddrTableAddr, AddrBitmapAddr,
      AddrLinkStatus, AddrMboxData0, AddrMboxData1, AddrMboxData2, AddrMboxCmd, AddrMboxStatus,
      12'h064, 12'h068, 12'h06C, AddrMboxRx3, AddrMboxPop, AddrEventStatus, AddrEventData,
      AddrIrqStatus, AddrIrqEnable: ;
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
                      legal_radix(wdata[20:16]))) ||
                   (write && address == AddrMboxCmd &&
                    (status_at_done.tx_busy || !enable_model ||
                     (wdata[16] && !(wdata[14:12] inside {[3'd1 : 3'd6]})))) ||
                   (write && address == AddrMboxPop && !status_at_done.rx_valid);
    if (write && address == AddrMboxCmd) begin
      if (expect_error) mbox_refusals++;
      else mbox_sends++;
    end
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
        AddrThrottleGap: expected[5:0] = throttle_gap_model;
        AddrFaultReport: begin
          expected[11:0] = report_dest_model;
          expected[16] = report_enable_model;
        end
        AddrBankCmd: expected = '0;
        AddrBankStatus: expected = bank_status();
        AddrDrain0: expected = drain_at_done[0];
        AddrDrain1: expected = drain_at_done[1];
        AddrMboxData0: expected = mbox_data_model[0];
        AddrMboxData1: expected = mbox_data_model[1];
        AddrMboxData2: expected[15:0] = mbox_data_model[2][15:0];
        AddrMboxCmd, AddrMboxPop: expected = '0;
        AddrMboxStatus: begin
          expected[0] = status_at_done.tx_busy;
          expected[11:8] = status_at_done.rx_count;
          expected[16] = status_at_done.rx_valid;
        end
        12'h064, 12'h068, 12'h06C, AddrMboxRx3:
        expected = status_at_done.rx_valid ?
            status_at_done.rx_data[32*((int'(address) - int'(AddrMboxRx0)) / 4)+:32] : '0;
        // Checked cycle by cycle by the event model
        AddrEventStatus, AddrEventData, AddrIrqStatus: expected = rdata;
        AddrIrqEnable: expected[2:0] = m_irq_enable;
        AddrTableAddr: begin
          expected[11:0] = table_index_model;
          expected[16] = table_bank_model;
        end
        AddrTableData: expected = last_response.data & EntryMask;
        AddrBitmapAddr: expected[6:0] = bitmap_word_model;
        AddrBitmapData: expected = last_response.data;
        AddrLinkStatus: begin
          expected[5:0] = link_up;
          expected[13:8] = live_at_done;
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
        AddrThrottleGap: throttle_gap_model = wdata[5:0];
        AddrFaultReport: begin
          report_dest_model = wdata[11:0];
          report_enable_model = wdata[16];
        end
        AddrMboxData0: mbox_data_model[0] = wdata;
        AddrMboxData1: mbox_data_model[1] = wdata;
        AddrMboxData2: mbox_data_model[2] = {16'h0, wdata[15:0]};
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
    if (node_cfg.throttle_gap != throttle_gap_model) fail("node_cfg_o.throttle_gap");
    if (node_cfg.report_enable != report_enable_model) fail("node_cfg_o.report_enable");
    if (node_cfg.report_dest != report_dest_model) fail("node_cfg_o.report_dest");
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
    throttle_gap_model = '0;
    report_enable_model = 1'b0;
    report_dest_model = '0;
    foreach (mbox_data_model[w]) mbox_data_model[w] = '0;
    send_expected.delete();
    table_index_model = '0;
    table_bank_model = 1'b0;
    bitmap_word_model = '0;
    foreach (counter_model[c]) begin
      counter_model[c] = 0;
      pulses[c].delete();
    end
  endtask

  task automatic read_all();
    for (int a = 0; a <= int'(AddrLast); a += 4) read_reg(12'(a));
  endtask

  // Directed cases drive the event inputs themselves
  task automatic quiet_events();
    @(negedge clk);
    hold_events = 1'b1;
    port_events = '0;
    out_events = '0;
    local_events = '0;
  endtask

  task automatic release_events();
    @(negedge clk);
    hold_events = 1'b0;
  endtask

  // Reads EVENT_DATA until the FIFO is empty, then clears overflow and the error
  task automatic empty_event_fifo();
    repeat (8) @(negedge clk);
    while (m_fifo.size() != 0 || m_pending_any()) read_reg(AddrEventData);
    write_reg(AddrEventStatus, 32'h100);
    write_reg(AddrIrqStatus, 32'h7);
  endtask

  function automatic logic m_pending_any();
    foreach (m_pending[k]) if (m_pending[k] != '0) return 1'b1;
    return 1'b0;
  endfunction

  // Reads one entry and checks its kind and port against the documented order
  task automatic expect_entry(input int kind, input int port, output logic [15:0] stamp);
    read_reg(AddrEventData);
    if (last_event_read[3:0] != 4'(kind) || last_event_read[11:8] != 4'(port))
      fail($sformatf("event entry %h, expected kind %0d port %0d", last_event_read, kind, port));
    stamp = last_event_read[31:16];
  endtask

  // A clearing write keeps the events a read in the same cycle would not show yet
  task automatic clear_versus_event();
    logic [31:0] rdata;
    logic        error;
    quiet_events();
    repeat (6) @(negedge clk);
    for (int k = 0; k <= 5; k++) begin
      for (int c = 0; c < NumCounters; c++) begin
        int lead;
        lead = k;
        @(negedge clk);
        fork
          begin
            // Pulse in cycle w - k, w being the access phase of the write below
            repeat (5 - lead) @(negedge clk);
            case (c)
              CntDeadDest: port_events[2].dead_dest = 1'b1;
              CntBadInject: local_events.bad_inject = 1'b1;
              CntPoison: local_events.poison_drop = 1'b1;
              CntRecoverBlocked: port_events[6].recover_blocked = 1'b1;
              CntRecoverHops: port_events[0].recover_hops = 1'b1;
              CntEject: port_events[1].eject = 1'b1;
              CntLinkError: port_events[5].link_error = 1'b1;
              CntTruncate: port_events[3].truncate = 1'b1;
              CntDrain: out_events[4].drain_packet = 1'b1;
              CntDrainFlit: out_events[0].drain_flit = 1'b1;
              CntTimeout: port_events[2].eject_timeout = 1'b1;
              CntReinject: local_events.reinject = 1'b1;
              default: ;
            endcase
            @(negedge clk);
            port_events = '0;
            out_events = '0;
            local_events = '0;
          end
          begin
            int saved;
            saved = idle_percent;
            idle_percent = 0;
            repeat (4) @(negedge clk);
            write_reg(AddrCounter + 12'(4 * c), $urandom());
            idle_percent = saved;
          end
        join
        repeat (4) @(negedge clk);
        access(1'b0, AddrCounter + 12'(4 * c), 32'h0, rdata, error);
        // The mailbox counter has no directed pulse
        if (c != CntMailbox && rdata != ((k <= 2) ? 32'd1 : 32'd0))
          fail($sformatf("counter %0d with an event %0d cycles before its clear reads %0d", c, k,
                         rdata));
      end
    end
    release_events();
  endtask

  // Several kinds and ports in one cycle, merging, then a full FIFO
  task automatic event_fifo_directed();
    logic [15:0] stamp;
    logic [15:0] first_stamp;
    logic [15:0] previous;
    logic [31:0] rdata;
    logic        error;
    int          arrival;
    arrival = arrival_percent;
    arrival_percent = 0;
    quiet_events();
    while (mbox_status.rx_valid) write_reg(AddrMboxPop, 32'h0);
    empty_event_fifo();
    if (m_fifo.size() != 0) fail("event FIFO not empty before the directed case");

    // One cycle with eight kinds on several ports
    @(negedge clk);
    port_events[3].link_error = 1'b1;
    port_events[1].dead_dest = 1'b1;
    local_events.dead_dest = 1'b1;
    local_events.bad_inject = 1'b1;
    port_events[5].truncate = 1'b1;
    out_events[2].drain_packet = 1'b1;
    port_events[4].recover_hops = 1'b1;
    port_events[6].eject_timeout = 1'b1;
    port_events[0].eject = 1'b1;
    @(negedge clk);
    port_events = '0;
    local_events = '0;
    out_events = '0;
    // The same link error again while the first one waits: merged
    port_events[3].link_error = 1'b1;
    @(negedge clk);
    port_events = '0;
    repeat (20) @(negedge clk);
    access(1'b0, AddrEventStatus, 32'h0, rdata, error);
    if (rdata != 32'd9) fail($sformatf("EVENT_STATUS %h after one busy cycle, expected 9", rdata));
    expect_entry(3, 0, first_stamp);
    expect_entry(3, 1, stamp);
    if (stamp != first_stamp) fail("entries of one cycle with different stamps");
    expect_entry(4, 5, stamp);
    expect_entry(5, 2, stamp);
    expect_entry(6, 0, stamp);
    expect_entry(8, 4, stamp);
    expect_entry(9, 0, stamp);
    expect_entry(9, 6, stamp);
    expect_entry(12, 3, stamp);
    if (stamp != first_stamp) fail("entries of one cycle with different stamps");
    access(1'b0, AddrEventData, 32'h0, rdata, error);
    if (rdata != 0) fail("EVENT_DATA of an empty FIFO is not 0");

    // Twenty events one cycle apart into sixteen entries
    write_reg(AddrIrqEnable, 32'h4);
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      port_events[i % NumPorts].link_error = 1'b1;
      @(negedge clk);
      port_events = '0;
    end
    repeat (10) @(negedge clk);
    if (irq !== 1'b1) fail("no interrupt for the error cause");
    access(1'b0, AddrEventStatus, 32'h0, rdata, error);
    if (rdata != 32'h110) fail($sformatf("EVENT_STATUS %h with a full FIFO, expected 110", rdata));
    for (int i = 0; i < EventDepth; i++) begin
      expect_entry(12, i % NumPorts, stamp);
      if (i > 0 && stamp != previous + 16'd2) fail("stamps of the full FIFO not two cycles apart");
      previous = stamp;
    end
    access(1'b0, AddrEventStatus, 32'h0, rdata, error);
    if (rdata != 32'h100) fail($sformatf("EVENT_STATUS %h after reading all, expected 100", rdata));
    write_reg(AddrEventStatus, 32'hFFFF_FEFF);
    access(1'b0, AddrEventStatus, 32'h0, rdata, error);
    if (rdata != 32'h100) fail("overflow cleared by a write without bit 8");
    write_reg(AddrEventStatus, 32'h100);
    access(1'b0, AddrEventStatus, 32'h0, rdata, error);
    if (rdata != 32'h0) fail("overflow not cleared");
    access(1'b0, AddrIrqStatus, 32'h0, rdata, error);
    if (rdata != 32'h4) fail($sformatf("IRQ_STATUS %h, expected the error cause", rdata));
    write_reg(AddrIrqStatus, 32'h3);
    access(1'b0, AddrIrqStatus, 32'h0, rdata, error);
    if (rdata != 32'h4) fail("error cause cleared without bit 2");
    write_reg(AddrIrqStatus, 32'h4);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("interrupt stays after the error cause is cleared");

    // Link edges and a bank command error
    @(negedge clk);
    link_live = 6'b000101;
    @(negedge clk);
    link_live = 6'b000100;
    foreach (bank_model[b]) bank_model[b] = '0;
    write_expect(AddrBankCmd, 32'h0000_0002, 1'b1);
    repeat (10) @(negedge clk);
    while (m_fifo.size() != 0) read_reg(AddrEventData);
    write_reg(AddrIrqStatus, 32'h4);
    arrival_percent = arrival;
    release_events();
  endtask

  // Interrupt causes one at a time
  task automatic irq_directed();
    logic [31:0] rdata;
    logic        error;
    int          arrival;
    arrival = arrival_percent;
    arrival_percent = 0;
    quiet_events();
    empty_event_fifo();
    while (mbox_status.rx_valid) write_reg(AddrMboxPop, 32'h0);
    write_reg(AddrIrqEnable, 32'h0);
    @(negedge clk);
    local_events.poison_drop = 1'b1;
    @(negedge clk);
    local_events = '0;
    repeat (8) @(negedge clk);
    if (irq !== 1'b0) fail("interrupt with every cause disabled");
    write_reg(AddrIrqEnable, 32'h1);
    repeat (2) @(negedge clk);
    if (irq !== 1'b1) fail("no interrupt for a waiting event");
    write_reg(AddrIrqStatus, 32'h1);
    repeat (2) @(negedge clk);
    if (irq !== 1'b1) fail("event cause cleared by a write");
    read_reg(AddrEventData);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("interrupt after the FIFO emptied");
    write_reg(AddrIrqEnable, 32'h2);
    arrival_percent = 100;
    repeat (3) @(negedge clk);
    arrival_percent = 0;
    repeat (2) @(negedge clk);
    if (irq !== 1'b1) fail("no interrupt for a mailbox message");
    while (mbox_status.rx_valid) write_reg(AddrMboxPop, 32'h0);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("interrupt after the mailbox emptied");
    write_reg(AddrIrqEnable, 32'h7);
    access(1'b0, AddrIrqEnable, 32'h0, rdata, error);
    if (rdata != 32'h7) fail("IRQ_ENABLE does not read back");
    write_reg(AddrIrqEnable, 32'h0);
    arrival_percent = arrival;
    release_events();
  endtask

  // Mailbox commands: refusals, pulses and their fields
  task automatic mailbox_directed();
    int arrival;
    int idle;
    arrival = arrival_percent;
    arrival_percent = 0;
    idle = idle_percent;
    idle_percent = 0;
    write_reg(AddrMboxData0, 32'h0123_4567);
    write_reg(AddrMboxData1, 32'h89AB_CDEF);
    write_reg(AddrMboxData2, 32'hFFFF_5A5A);
    write_expect(AddrCtrl, 32'h0, 1'b0);
    write_expect(AddrMboxCmd, 32'h0000_0123, 1'b1);
    write_expect(AddrCtrl, 32'h1, 1'b0);
    repeat (12) @(negedge clk);
    write_expect(AddrMboxCmd, 32'h0001_0123, 1'b1);
    write_expect(AddrMboxCmd, 32'h0001_7123, 1'b1);
    write_expect(AddrMboxCmd, 32'h0001_3123, 1'b0);
    write_expect(AddrMboxCmd, 32'h0000_0456, 1'b1);
    repeat (2) @(negedge clk);
    while (mbox_status.tx_busy) @(negedge clk);
    write_expect(AddrMboxCmd, 32'h0000_7FFF, 1'b0);
    repeat (10) @(negedge clk);
    for (int port = 1; port <= 6; port++) begin
      repeat (2) @(negedge clk);
      while (mbox_status.tx_busy) @(negedge clk);
      write_expect(AddrMboxCmd, 32'h0001_0000 | (port << 12) | $urandom_range(4095), 1'b0);
    end
    repeat (10) @(negedge clk);
    while (mbox_status.rx_valid) write_reg(AddrMboxPop, 32'h0);
    write_expect(AddrMboxPop, 32'h0, 1'b1);
    arrival_percent = 100;
    repeat (6) @(negedge clk);
    arrival_percent = 0;
    for (int i = 0; i < Cfg.MailboxDepth; i++) begin
      for (int w = 0; w < 4; w++) read_reg(AddrMboxRx0 + 12'(4 * w));
      read_reg(AddrMboxStatus);
      write_expect(AddrMboxPop, $urandom(), 1'b0);
    end
    write_expect(AddrMboxPop, 32'h0, 1'b1);
    for (int w = 0; w < 4; w++) read_reg(AddrMboxRx0 + 12'(4 * w));
    arrival_percent = arrival;
    idle_percent = idle;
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
    hold_events = 1'b0;
    arrival_percent = 10;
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
          default: read_reg(12'(4 * $urandom_range(int'(AddrLast) / 4)));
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
               32'hFFFF_FFFA, 32'hFFFF_FFC0, 32'hFFFF_FFFD, 32'hFFFF_FFF8, 32'hFFFF_FFE0,
               32'hFFFF_FF80, 32'hFFFF_FFFF, 32'hFFFF_FFFC};
    force dut.u_counters.count_q = preset;
    @(negedge clk);
    release dut.u_counters.count_q;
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

    // Directed cases of the counters, the event FIFO, the interrupt and the mailbox
    write_reg(AddrCtrl, 32'h1);
    clear_versus_event();
    event_fifo_directed();
    irq_directed();
    mailbox_directed();

    // Random traffic over the whole map, with every interrupt cause enabled
    write_reg(AddrIrqEnable, 32'h7);
    event_percent = 2;
    idle_percent = 20;
    for (int i = 0; i < 3000; i++) begin
      logic [11:0] address;
      address = ($urandom_range(9) == 0) ? 12'($urandom()) :
                12'(4 * $urandom_range(int'(AddrLast) / 4));
      if ($urandom_range(4) == 0) read_reg(AddrEventData);
      else if ($urandom_range(15) == 0) write_reg(AddrMboxCmd, $urandom());
      else if (address == AddrCtrl || address == AddrRadix || coin()) read_reg(address);
      else write_reg(address, $urandom());
    end

    if (saturated_reads < NumCounters) fail($sformatf("only %0d saturated reads", saturated_reads));
    repeat (5) @(negedge clk);
    $display("%0d accesses, %0d with wait states, %0d with PSLVERR, %0d controller requests",
             accesses, waited_accesses, error_responses, request_count);
    $display("%0d reads of a saturated counter", saturated_reads);
    $display("%0d event entries, %0d dropped, %0d read; %0d sends, %0d refused, %0d pops",
             entries_pushed, entries_dropped, event_reads, sends_seen, mbox_refusals, pops_seen);
    $display("%0d cycles with irq_o high", irq_high_cycles);
    if (entries_pushed < 500 || entries_dropped < 100 || event_reads < 200)
      fail("too few event entries, drops or reads");
    if (sends_seen < 20 || mbox_refusals < 20 || pops_seen < 20)
      fail("too few mailbox sends, refusals or pops");
    if (irq_high_cycles < 1000) fail("irq_o rarely high");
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
