// APB4 registers
//
// The address is decoded in the setup phase into registered selects, and plain
// registers answer in the first access cycle. Table, bitmap and bank accesses go
// to the reconfiguration controller as a one-cycle request and wait for its done
// pulse, which brings the read data and the error. Event pulses are registered
// once for the saturating counters and the event FIFO, and mailbox commands leave
// as registered one-cycle pulses.
module kz_regs
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg       = KzDefaultCfg,
  parameter type     apb_req_t = kz_apb_req_t,
  parameter type     apb_rsp_t = kz_apb_rsp_t
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  // Byte strobes and protection are ignored, every write is a whole word
  input  apb_req_t                        apb_req_i,
  // verilator lint_on UNUSEDSIGNAL
  output apb_rsp_t                        apb_rsp_o,
  output kz_node_cfg_t                    node_cfg_o,
  output kz_cfg_req_t                     cfg_req_o,
  input  kz_cfg_rsp_t                     cfg_rsp_i,
  input  kz_bank_t         [NumBanks-1:0] bank_i,
  input  net_mask_t                       link_up_i,
  input  net_mask_t                       link_live_i,
  input  kz_port_events_t  [NumPorts-1:0] port_events_i,
  input  kz_local_events_t                local_events_i,
  input  kz_out_events_t   [NumPorts-1:0] out_events_i,
  // verilator lint_off UNUSEDSIGNAL
  // Sent messages and fault reports are not counted
  input  kz_mbox_events_t                 mbox_events_i,
  // verilator lint_on UNUSEDSIGNAL
  input  kz_drain_status_t [NumBanks-1:0] drain_i,
  output kz_mbox_cmd_t                    mbox_cmd_o,
  input  kz_mbox_status_t                 mbox_status_i,
  output logic                            irq_o
);

  localparam int unsigned EntryWidth = entry_width(Cfg);
  localparam logic [ApbDataWidth-1:0] EntryMask = ApbDataWidth'((64'd1 << EntryWidth) - 1);
  localparam radix_t MaxRadix = radix_t'(1 << CoordWidth);
  localparam radix_t ResetRadix = MaxRadix;
  localparam threshold_t ResetThreshold = threshold_t'(128);
  localparam hops_t ResetHopBudget = hops_t'(64);

  // Counters, in address order from RegCntDeadDest
  localparam int unsigned NumCounters = 13;
  localparam int unsigned CntDeadDest = 0;
  localparam int unsigned CntBadInject = 1;
  localparam int unsigned CntPoison = 2;
  localparam int unsigned CntRecoverBlocked = 3;
  localparam int unsigned CntRecoverHops = 4;
  localparam int unsigned CntEject = 5;
  localparam int unsigned CntLinkError = 6;
  localparam int unsigned CntTruncate = 7;
  localparam int unsigned CntDrain = 8;
  localparam int unsigned CntDrainFlit = 9;
  localparam int unsigned CntTimeout = 10;
  localparam int unsigned CntReinject = 11;
  localparam int unsigned CntMailbox = 12;

  // Event sources: the seven ports, then one slot for the local interface or
  // for events with no port
  localparam int unsigned NumSources = NumPorts + 1;
  localparam int unsigned SlotNone = NumPorts;
  localparam int unsigned NumKinds = 12;
  localparam int unsigned EventCountWidth = $clog2(Cfg.EventDepth + 1);

  // Field positions
  localparam int unsigned RadixYLsb = 8;
  localparam int unsigned RadixZLsb = 16;
  localparam int unsigned TableBankBit = 16;
  localparam int unsigned BankStatusStride = 16;
  localparam int unsigned BankEpochLsb = 4;
  localparam int unsigned BankRegionBit = 8;
  localparam int unsigned LinkLiveLsb = 8;
  localparam int unsigned ReportEnableBit = 16;
  localparam int unsigned MboxPortLsb = 12;
  localparam int unsigned MboxNeighbourBit = 16;
  localparam int unsigned MboxCountLsb = 8;
  localparam int unsigned MboxValidBit = 16;
  localparam int unsigned MboxWordsTx = 3;
  localparam int unsigned MboxLastWidth = PayloadWidth - 2 * ApbDataWidth;
  localparam int unsigned OverflowBit = 8;

  typedef enum logic [1:0] {
    CfgIdle,
    CfgIssue,
    CfgWait
  } cfg_state_e;

  // Registers written by the access phase
  typedef struct packed {
    logic                   ctrl;
    logic                   node;
    logic                   radix;
    logic                   threshold;
    logic                   hop_budget;
    logic                   throttle_gap;
    logic                   fault_report;
    logic                   bank_cmd;
    logic                   table_addr;
    logic                   table_data;
    logic                   bitmap_addr;
    logic                   bitmap_data;
    logic [MboxWordsTx-1:0] mbox_data;
    logic                   mbox_cmd;
    logic                   mbox_pop;
    logic                   event_status;
    logic                   event_data;
    logic                   irq_status;
    logic                   irq_enable;
    logic [NumCounters-1:0] counter;
  } select_t;

  // APB decode
  logic                                                      access;
  logic                                                      write;
  logic                                                      mapped;
  logic                                                      cfg_access;
  cfg_op_e                                                   cfg_op;
  logic                                                      radix_legal;
  logic                                                      mbox_port_legal;
  logic                                                      done;
  logic                                                      pready;
  logic                                                      write_done;
  logic                                                      read_done;
  logic             [    ApbDataWidth-1:0]                   rdata;

  // Decode registered in the setup phase
  logic                                                      decode_load;
  select_t                                                   select;
  logic                                                      refused;
  select_t                                                   select_q;
  logic                                                      refused_q;
  logic                                                      cfg_access_q;
  logic                                                      access_ready;
  logic                                                      access_refused;
  logic                                                      access_error;

  // Configuration registers
  logic                                                      ready_q;
  logic                                                      enable_q;
  node_t                                                     self_q;
  radix_t                                                    radix_x_q;
  radix_t                                                    radix_y_q;
  radix_t                                                    radix_z_q;
  threshold_t                                                threshold_q;
  hops_t                                                     hop_budget_q;
  logic             [   ThrottleWidth-1:0]                   throttle_gap_q;
  logic                                                      report_enable_q;
  node_t                                                     report_dest_q;
  logic             [ TableIndexWidth-1:0]                   table_index_q;
  logic             [ TableIndexWidth-1:0]                   table_index_next;
  logic                                                      table_bank_q;
  logic             [BitmapIndexWidth-1:0]                   bitmap_word_q;
  logic             [BitmapIndexWidth-1:0]                   bitmap_word_next;
  radix_t                                                    wr_radix_x;
  radix_t                                                    wr_radix_y;
  radix_t                                                    wr_radix_z;

  // Reconfiguration request
  cfg_state_e                                                cfg_state_q;
  logic                                                      cfg_start;
  cfg_op_e                                                   cfg_op_q;
  logic                                                      cfg_bank_q;
  logic             [       NodeWidth-1:0]                   cfg_index_q;
  logic             [    ApbDataWidth-1:0]                   cfg_data_q;
  logic                                                      bank_error;

  // Mailbox
  logic             [    ApbDataWidth-1:0]                   mbox_data0_q;
  logic             [    ApbDataWidth-1:0]                   mbox_data1_q;
  logic             [   MboxLastWidth-1:0]                   mbox_data2_q;
  logic                                                      mbox_send_q;
  logic                                                      mbox_pop_q;
  logic                                                      mbox_neighbour_q;
  port_index_t                                               mbox_port_q;
  node_t                                                     mbox_dest_q;

  // Event inputs, registered once for the counters and the event FIFO
  kz_port_events_t  [        NumPorts-1:0]                   port_events_q;
  kz_out_events_t   [        NumPorts-1:0]                   out_events_q;
  kz_local_events_t                                          local_events_q;
  logic                                                      mbox_arrival_q;
  logic                                                      bank_error_q;
  net_mask_t                                                 live_q;
  net_mask_t                                                 live_prev_q;
  logic             [                15:0]                   time_q;

  // Counters
  logic             [     NumCounters-1:0][  NumSources-1:0] events;
  logic             [     NumCounters-1:0][CounterWidth-1:0] count;
  logic             [     NumCounters-1:0]                   clear;

  // Event FIFO and interrupt
  logic             [        NumKinds-1:0][  NumSources-1:0] kinds;
  logic             [    ApbDataWidth-1:0]                   event_head;
  logic                                                      event_empty;
  logic             [ EventCountWidth-1:0]                   event_count;
  logic                                                      event_pop;
  logic                                                      overflow;
  logic                                                      overflow_clear;
  logic                                                      overflow_event;
  logic                                                      link_error;
  logic                                                      error_q;
  logic             [          NumIrq-1:0]                   irq_status;
  logic             [          NumIrq-1:0]                   irq_enable_q;
  logic                                                      irq_q;

  function automatic logic legal_radix(input radix_t radix);
    return (radix != '0) && (radix <= MaxRadix);
  endfunction

  assign access = apb_req_i.psel && apb_req_i.penable;
  assign write  = access && apb_req_i.pwrite;

  // Address decode
  always_comb begin
    mapped     = 1'b1;
    cfg_access = 1'b0;
    cfg_op     = CfgBankCmd;
    unique case (apb_req_i.paddr)
      RegId, RegCtrl, RegNode, RegRadix, RegThreshold, RegHopBudget, RegThrottleGap,
      RegFaultReport, RegBankStatus, RegDrain0, RegDrain1, RegTableAddr, RegBitmapAddr,
      RegLinkStatus, RegMboxTxData0, RegMboxTxData1, RegMboxTxData2, RegMboxTxCmd,
      RegMboxStatus, RegMboxRxData0, RegMboxRxData1, RegMboxRxData2, RegMboxRxData3,
      RegMboxRxPop, RegCntDeadDest, RegCntBadInj, RegCntPoison, RegCntRecBlock, RegCntRecHops,
      RegCntEject, RegCntLinkErr, RegCntTruncate, RegCntDrain, RegCntDrainFlit, RegCntTimeout,
      RegCntReinject, RegCntMailbox, RegEventStatus, RegEventData, RegIrqStatus,
      RegIrqEnable: begin
      end
      RegBankCmd: begin
        cfg_access = apb_req_i.pwrite;
        cfg_op     = CfgBankCmd;
      end
      RegTableData: begin
        cfg_access = 1'b1;
        cfg_op     = apb_req_i.pwrite ? CfgTableWrite : CfgTableRead;
      end
      RegBitmapData: begin
        cfg_access = 1'b1;
        cfg_op     = apb_req_i.pwrite ? CfgBitmapWrite : CfgBitmapRead;
      end
      default: mapped = 1'b0;
    endcase
  end

  assign wr_radix_x = apb_req_i.pwdata[RadixWidth-1:0];
  assign wr_radix_y = apb_req_i.pwdata[RadixYLsb+:RadixWidth];
  assign wr_radix_z = apb_req_i.pwdata[RadixZLsb+:RadixWidth];
  assign radix_legal = &{legal_radix(wr_radix_x), legal_radix(wr_radix_y), legal_radix(wr_radix_z)};

  // A neighbour message names a network port
  assign mbox_port_legal = !apb_req_i.pwdata[MboxNeighbourBit] ||
      (apb_req_i.pwdata[MboxPortLsb+:PortWidth] inside {[PortWidth'(1) : PortWidth'(NumNetPorts)]});

  // Selects and refusals, for the access phase
  always_comb begin
    select = '0;
    select.ctrl = apb_req_i.paddr == RegCtrl;
    select.node = apb_req_i.paddr == RegNode;
    select.radix = apb_req_i.paddr == RegRadix;
    select.threshold = apb_req_i.paddr == RegThreshold;
    select.hop_budget = apb_req_i.paddr == RegHopBudget;
    select.throttle_gap = apb_req_i.paddr == RegThrottleGap;
    select.fault_report = apb_req_i.paddr == RegFaultReport;
    select.bank_cmd = apb_req_i.paddr == RegBankCmd;
    select.table_addr = apb_req_i.paddr == RegTableAddr;
    select.table_data = apb_req_i.paddr == RegTableData;
    select.bitmap_addr = apb_req_i.paddr == RegBitmapAddr;
    select.bitmap_data = apb_req_i.paddr == RegBitmapData;
    foreach (select.mbox_data[w]) begin
      select.mbox_data[w] = apb_req_i.paddr == RegMboxTxData0 + ApbAddrWidth'(4 * w);
    end
    select.mbox_cmd = apb_req_i.paddr == RegMboxTxCmd;
    select.mbox_pop = apb_req_i.paddr == RegMboxRxPop;
    select.event_status = apb_req_i.paddr == RegEventStatus;
    select.event_data = apb_req_i.paddr == RegEventData;
    select.irq_status = apb_req_i.paddr == RegIrqStatus;
    select.irq_enable = apb_req_i.paddr == RegIrqEnable;
    foreach (select.counter[c]) begin
      select.counter[c] = apb_req_i.paddr == RegCntDeadDest + ApbAddrWidth'(4 * c);
    end
  end

  assign refused = !mapped || (apb_req_i.pwrite && select.radix && !radix_legal) ||
                   (apb_req_i.pwrite && select.mbox_cmd && !mbox_port_legal);

  // APB holds the address, direction and data from the setup phase to the end of
  // the access. The first cycle after reset also loads, which covers an access
  // whose setup phase fell in the reset.
  assign decode_load = !ready_q || (apb_req_i.psel && !apb_req_i.penable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q     <= '0;
      refused_q    <= 1'b0;
      cfg_access_q <= 1'b0;
    end else if (decode_load) begin
      select_q     <= select;
      refused_q    <= refused;
      cfg_access_q <= cfg_access;
    end
  end

  // Completion and error. PREADY follows the live decode, so that it reads the
  // same outside transfers, and the access phase writes from the registered one.
  // Mailbox commands are refused on the mailbox state of the access phase, and a
  // send pulse still on its way counts as busy.
  assign done = (cfg_state_q == CfgWait) && cfg_rsp_i.done;
  assign pready = ready_q && (!cfg_access || done);
  assign access_ready = ready_q && (!cfg_access_q || done);
  assign access_refused = apb_req_i.pwrite &&
      ((select_q.mbox_cmd && (mbox_status_i.tx_busy || mbox_send_q || !enable_q)) ||
       (select_q.mbox_pop && !mbox_status_i.rx_valid));
  assign access_error = refused_q || access_refused || (cfg_access_q && cfg_rsp_i.error);
  assign write_done = write && access_ready && !access_error;
  assign read_done = access && !apb_req_i.pwrite && access_ready && !access_error;
  assign bank_error = write && done && select_q.bank_cmd && cfg_rsp_i.error;

  // Read data
  always_comb begin
    rdata = '0;
    unique case (apb_req_i.paddr)
      RegId: rdata = KzIdValue;
      RegCtrl: rdata[0] = enable_q;
      RegNode: rdata[NodeWidth-1:0] = self_q;
      RegRadix: begin
        rdata[RadixWidth-1:0]        = radix_x_q;
        rdata[RadixYLsb+:RadixWidth] = radix_y_q;
        rdata[RadixZLsb+:RadixWidth] = radix_z_q;
      end
      RegThreshold: rdata[ThresholdWidth-1:0] = threshold_q;
      RegHopBudget: rdata[HopWidth-1:0] = hop_budget_q;
      RegThrottleGap: rdata[ThrottleWidth-1:0] = throttle_gap_q;
      RegFaultReport: begin
        rdata[NodeWidth-1:0]   = report_dest_q;
        rdata[ReportEnableBit] = report_enable_q;
      end
      RegBankStatus: begin
        foreach (bank_i[b]) begin
          rdata[b*BankStatusStride+:2]                       = bank_i[b].state;
          rdata[b*BankStatusStride+BankEpochLsb+:EpochWidth] = bank_i[b].epoch;
          rdata[b*BankStatusStride+BankRegionBit]            = bank_i[b].region;
        end
      end
      RegDrain0: rdata = drain_i[0];
      RegDrain1: rdata = drain_i[1];
      RegTableAddr: begin
        rdata[TableIndexWidth-1:0] = table_index_q;
        rdata[TableBankBit]        = table_bank_q;
      end
      RegTableData: rdata = cfg_rsp_i.data & EntryMask;
      RegBitmapAddr: rdata[BitmapIndexWidth-1:0] = bitmap_word_q;
      RegBitmapData: rdata = cfg_rsp_i.data;
      RegLinkStatus: begin
        rdata[NumNetPorts-1:0]          = link_up_i;
        rdata[LinkLiveLsb+:NumNetPorts] = link_live_i;
      end
      RegMboxTxData0: rdata = mbox_data0_q;
      RegMboxTxData1: rdata = mbox_data1_q;
      RegMboxTxData2: rdata[MboxLastWidth-1:0] = mbox_data2_q;
      RegMboxStatus: begin
        rdata[0]                                           = mbox_status_i.tx_busy;
        rdata[MboxCountLsb+:$bits(mbox_status_i.rx_count)] = mbox_status_i.rx_count;
        rdata[MboxValidBit]                                = mbox_status_i.rx_valid;
      end
      RegMboxRxData0: rdata = mbox_status_i.rx_valid ? mbox_status_i.rx_data[0+:ApbDataWidth] : '0;
      RegMboxRxData1: rdata = mbox_status_i.rx_valid ? mbox_status_i.rx_data[32+:ApbDataWidth] : '0;
      RegMboxRxData2: rdata = mbox_status_i.rx_valid ? mbox_status_i.rx_data[64+:ApbDataWidth] : '0;
      RegMboxRxData3: rdata = mbox_status_i.rx_valid ? mbox_status_i.rx_data[96+:ApbDataWidth] : '0;
      RegCntDeadDest: rdata = count[CntDeadDest];
      RegCntBadInj: rdata = count[CntBadInject];
      RegCntPoison: rdata = count[CntPoison];
      RegCntRecBlock: rdata = count[CntRecoverBlocked];
      RegCntRecHops: rdata = count[CntRecoverHops];
      RegCntEject: rdata = count[CntEject];
      RegCntLinkErr: rdata = count[CntLinkError];
      RegCntTruncate: rdata = count[CntTruncate];
      RegCntDrain: rdata = count[CntDrain];
      RegCntDrainFlit: rdata = count[CntDrainFlit];
      RegCntTimeout: rdata = count[CntTimeout];
      RegCntReinject: rdata = count[CntReinject];
      RegCntMailbox: rdata = count[CntMailbox];
      RegEventStatus: begin
        rdata[EventCountWidth-1:0] = event_count;
        rdata[OverflowBit]         = overflow;
      end
      RegEventData: rdata = event_head;
      RegIrqStatus: rdata[NumIrq-1:0] = irq_status;
      RegIrqEnable: rdata[NumIrq-1:0] = irq_enable_q;
      default: ;
    endcase
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready;
    apb_rsp_o.prdata  = rdata;
    apb_rsp_o.pslverr = access && access_ready && access_error;
  end

  // Configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q         <= 1'b0;
      enable_q        <= 1'b0;
      self_q          <= '0;
      radix_x_q       <= ResetRadix;
      radix_y_q       <= ResetRadix;
      radix_z_q       <= ResetRadix;
      threshold_q     <= ResetThreshold;
      hop_budget_q    <= ResetHopBudget;
      throttle_gap_q  <= '0;
      report_enable_q <= 1'b0;
      report_dest_q   <= '0;
    end else begin
      ready_q <= 1'b1;
      if (write_done && select_q.ctrl) begin
        enable_q <= apb_req_i.pwdata[0];
      end
      if (write_done && select_q.node) begin
        self_q <= node_t'(apb_req_i.pwdata[NodeWidth-1:0]);
      end
      if (write_done && select_q.radix) begin
        radix_x_q <= wr_radix_x;
        radix_y_q <= wr_radix_y;
        radix_z_q <= wr_radix_z;
      end
      if (write_done && select_q.threshold) begin
        threshold_q <= apb_req_i.pwdata[ThresholdWidth-1:0];
      end
      if (write_done && select_q.hop_budget) begin
        hop_budget_q <= apb_req_i.pwdata[HopWidth-1:0];
      end
      if (write_done && select_q.throttle_gap) begin
        throttle_gap_q <= apb_req_i.pwdata[ThrottleWidth-1:0];
      end
      if (write_done && select_q.fault_report) begin
        report_dest_q   <= node_t'(apb_req_i.pwdata[NodeWidth-1:0]);
        report_enable_q <= apb_req_i.pwdata[ReportEnableBit];
      end
    end
  end

  // Table and bitmap pointers, stepped by successful data writes
  assign table_index_next = table_index_q + 1'b1;
  assign bitmap_word_next = bitmap_word_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_index_q <= '0;
      table_bank_q  <= 1'b0;
      bitmap_word_q <= '0;
    end else if (write_done && select_q.table_addr) begin
      table_index_q <= apb_req_i.pwdata[TableIndexWidth-1:0];
      table_bank_q  <= apb_req_i.pwdata[TableBankBit];
    end else if (write_done && select_q.table_data) begin
      table_index_q <= table_index_next;
    end else if (write_done && select_q.bitmap_addr) begin
      bitmap_word_q <= apb_req_i.pwdata[BitmapIndexWidth-1:0];
    end else if (write_done && select_q.bitmap_data) begin
      bitmap_word_q <= bitmap_word_next;
    end
  end

  // Reconfiguration request, registered from the setup phase
  assign cfg_start = (cfg_state_q == CfgIdle) && apb_req_i.psel && cfg_access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_state_q <= CfgIdle;
    end else begin
      unique case (cfg_state_q)
        CfgIdle: begin
          if (cfg_start) begin
            cfg_state_q <= CfgIssue;
          end
        end
        CfgIssue: cfg_state_q <= CfgWait;
        CfgWait: begin
          if (cfg_rsp_i.done) begin
            cfg_state_q <= CfgIdle;
          end
        end
        default:  cfg_state_q <= CfgIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_op_q    <= CfgBankCmd;
      cfg_bank_q  <= 1'b0;
      cfg_index_q <= '0;
    end else if (cfg_start) begin
      cfg_op_q <= cfg_op;
      cfg_bank_q <= table_bank_q;
      cfg_index_q <= (cfg_op == CfgBitmapWrite || cfg_op == CfgBitmapRead) ?
          NodeWidth'(bitmap_word_q) : table_index_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_start) begin
      cfg_data_q <= (cfg_op == CfgTableWrite) ? (apb_req_i.pwdata & EntryMask) : apb_req_i.pwdata;
    end
  end

  always_comb begin
    cfg_req_o       = '0;
    cfg_req_o.valid = cfg_state_q == CfgIssue;
    cfg_req_o.op    = cfg_op_q;
    cfg_req_o.bank  = cfg_bank_q;
    cfg_req_o.index = cfg_index_q;
    cfg_req_o.data  = cfg_data_q;
  end

  // Node configuration
  always_comb begin
    node_cfg_o               = '0;
    node_cfg_o.enable        = enable_q;
    node_cfg_o.self          = self_q;
    node_cfg_o.radix_x       = radix_x_q;
    node_cfg_o.radix_y       = radix_y_q;
    node_cfg_o.radix_z       = radix_z_q;
    node_cfg_o.hop_budget    = hop_budget_q;
    node_cfg_o.threshold     = threshold_q;
    node_cfg_o.throttle_gap  = throttle_gap_q;
    node_cfg_o.report_enable = report_enable_q;
    node_cfg_o.report_dest   = report_dest_q;
  end

  // Mailbox payload and commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mbox_data0_q <= '0;
      mbox_data1_q <= '0;
      mbox_data2_q <= '0;
    end else begin
      if (write_done && select_q.mbox_data[0]) begin
        mbox_data0_q <= apb_req_i.pwdata;
      end
      if (write_done && select_q.mbox_data[1]) begin
        mbox_data1_q <= apb_req_i.pwdata;
      end
      if (write_done && select_q.mbox_data[2]) begin
        mbox_data2_q <= apb_req_i.pwdata[MboxLastWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mbox_send_q      <= 1'b0;
      mbox_pop_q       <= 1'b0;
      mbox_neighbour_q <= 1'b0;
      mbox_port_q      <= '0;
      mbox_dest_q      <= '0;
    end else begin
      mbox_send_q <= write_done && select_q.mbox_cmd;
      mbox_pop_q  <= write_done && select_q.mbox_pop;
      if (write_done && select_q.mbox_cmd) begin
        mbox_neighbour_q <= apb_req_i.pwdata[MboxNeighbourBit];
        mbox_port_q      <= apb_req_i.pwdata[MboxPortLsb+:PortWidth];
        mbox_dest_q      <= node_t'(apb_req_i.pwdata[NodeWidth-1:0]);
      end
    end
  end

  always_comb begin
    mbox_cmd_o           = '0;
    mbox_cmd_o.send      = mbox_send_q;
    mbox_cmd_o.neighbour = mbox_neighbour_q;
    mbox_cmd_o.port      = mbox_port_q;
    mbox_cmd_o.dest      = mbox_dest_q;
    mbox_cmd_o.payload   = {mbox_data2_q, mbox_data1_q, mbox_data0_q};
    mbox_cmd_o.pop       = mbox_pop_q;
  end

  // Event inputs and the stamp counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_events_q  <= '0;
      out_events_q   <= '0;
      local_events_q <= '0;
      mbox_arrival_q <= 1'b0;
      bank_error_q   <= 1'b0;
      live_q         <= '0;
      live_prev_q    <= '0;
      time_q         <= '0;
    end else begin
      port_events_q  <= port_events_i;
      out_events_q   <= out_events_i;
      local_events_q <= local_events_i;
      mbox_arrival_q <= mbox_events_i.arrival;
      bank_error_q   <= bank_error;
      live_q         <= link_live_i;
      live_prev_q    <= live_q;
      time_q         <= time_q + 1'b1;
    end
  end

  // Counter sources, seven ports then the local interface or the mailbox
  always_comb begin
    events = '0;
    foreach (port_events_q[p]) begin
      events[CntDeadDest][p]       = port_events_q[p].dead_dest;
      events[CntRecoverBlocked][p] = port_events_q[p].recover_blocked;
      events[CntRecoverHops][p]    = port_events_q[p].recover_hops;
      events[CntEject][p]          = port_events_q[p].eject;
      events[CntLinkError][p]      = port_events_q[p].link_error;
      events[CntTruncate][p]       = port_events_q[p].truncate;
      events[CntDrain][p]          = out_events_q[p].drain_packet;
      events[CntDrainFlit][p]      = out_events_q[p].drain_flit;
      events[CntTimeout][p]        = port_events_q[p].eject_timeout;
    end
    events[CntDeadDest][SlotNone]  = local_events_q.dead_dest;
    events[CntBadInject][SlotNone] = local_events_q.bad_inject;
    events[CntPoison][SlotNone]    = local_events_q.poison_drop;
    events[CntReinject][SlotNone]  = local_events_q.reinject;
    events[CntMailbox][SlotNone]   = mbox_arrival_q;
  end

  always_comb begin
    foreach (clear[c]) begin
      clear[c] = write_done && select_q.counter[c];
    end
  end

  kz_counters #(
    .NumCounters(NumCounters),
    .NumSources (NumSources)
  ) u_counters (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .events_i(events),
    .clear_i (clear),
    .count_o (count)
  );

  // Event kinds by port. Local interface events are on port 0, link edges on
  // their network port, mailbox arrivals and bank command errors on no port.
  always_comb begin
    kinds = '0;
    foreach (port_events_q[p]) begin
      kinds[EventDeadDest-1][p] = port_events_q[p].dead_dest;
      kinds[EventTruncate-1][p] = port_events_q[p].truncate;
      kinds[EventDrain-1][p] = out_events_q[p].drain_packet;
      kinds[EventRecover-1][p] = port_events_q[p].recover_blocked || port_events_q[p].recover_hops;
      kinds[EventEject-1][p] = port_events_q[p].eject || port_events_q[p].eject_timeout;
      kinds[EventLinkError-1][p] = port_events_q[p].link_error;
    end
    foreach (live_q[n]) begin
      kinds[EventLinkDown-1][n+1] = live_prev_q[n] && !live_q[n];
      kinds[EventLinkUp-1][n+1]   = !live_prev_q[n] && live_q[n];
    end
    kinds[EventDeadDest-1][PortLocal] = port_events_q[PortLocal].dead_dest ||
                                        local_events_q.dead_dest;
    kinds[EventBadInject-1][PortLocal] = local_events_q.bad_inject;
    kinds[EventPoison-1][PortLocal] = local_events_q.poison_drop;
    kinds[EventMailbox-1][SlotNone] = mbox_arrival_q;
    kinds[EventCmdError-1][SlotNone] = bank_error_q;
  end

  assign event_pop = read_done && select_q.event_data && !event_empty;
  assign overflow_clear = write_done && select_q.event_status && apb_req_i.pwdata[OverflowBit];

  kz_event_fifo #(
    .Depth   (Cfg.EventDepth),
    .NumKinds(NumKinds),
    .NumSlots(NumSources)
  ) u_events (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .events_i        (kinds),
    .time_i          (time_q),
    .pop_i           (event_pop),
    .overflow_clear_i(overflow_clear),
    .head_o          (event_head),
    .empty_o         (event_empty),
    .count_o         (event_count),
    .overflow_o      (overflow),
    .overflow_event_o(overflow_event)
  );

  // Interrupt. The error cause is sticky and a new error wins over its clear.
  always_comb begin
    link_error = 1'b0;
    foreach (port_events_q[p]) begin
      link_error |= port_events_q[p].link_error;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
    end else if (overflow_event || bank_error_q || link_error) begin
      error_q <= 1'b1;
    end else if (write_done && select_q.irq_status && apb_req_i.pwdata[IrqError]) begin
      error_q <= 1'b0;
    end
  end

  always_comb begin
    irq_status             = '0;
    irq_status[IrqEvent]   = !event_empty;
    irq_status[IrqMailbox] = mbox_status_i.rx_valid;
    irq_status[IrqError]   = error_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (write_done && select_q.irq_enable) begin
        irq_enable_q <= apb_req_i.pwdata[NumIrq-1:0];
      end
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  a_apb_enable_selected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.penable |-> apb_req_i.psel);
  a_apb_setup_then_access : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);
  a_apb_held_while_waiting : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && !pready |=> access && $stable(apb_req_i.paddr) && $stable(apb_req_i.pwrite) &&
      $stable(apb_req_i.pwdata));
  a_apb_access_ends : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && pready |=> !apb_req_i.penable);
  a_apb_error_on_completion : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pslverr |-> access && apb_rsp_o.pready);
  a_wait_only_for_cfg : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && !pready |-> cfg_access || !ready_q);
  a_decode_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && ready_q |-> select_q == select && refused_q == refused &&
      cfg_access_q == cfg_access);
  a_cfg_pulse : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_req_o.valid |=> !cfg_req_o.valid);
  a_cfg_done_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_rsp_i.done |-> cfg_state_q == CfgWait);
  a_cfg_within_access : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_state_q != CfgIdle |-> access && cfg_access);
  a_radix_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    legal_radix(radix_x_q) && legal_radix(radix_y_q) && legal_radix(radix_z_q));
  a_mbox_pulse : assert property (@(posedge clk_i) disable iff (!rst_ni)
    mbox_cmd_o.send || mbox_cmd_o.pop |=> !mbox_cmd_o.send && !mbox_cmd_o.pop);
  a_mbox_send_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    mbox_cmd_o.send |-> $past(!mbox_status_i.tx_busy && enable_q));
  a_mbox_send_port : assert property (@(posedge clk_i) disable iff (!rst_ni)
    mbox_cmd_o.send && mbox_cmd_o.neighbour |->
      mbox_cmd_o.port != '0 && int'(mbox_cmd_o.port) <= int'(NumNetPorts));
  a_mbox_pop_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    mbox_cmd_o.pop |-> $past(mbox_status_i.rx_valid));
  a_irq_registered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> irq_o == $past(|(irq_status & irq_enable_q)));
  a_error_sticky : assert property (@(posedge clk_i) disable iff (!rst_ni)
    error_q && !(write_done && select_q.irq_status) |=> error_q);
`endif
  // verilog_format: on

endmodule
