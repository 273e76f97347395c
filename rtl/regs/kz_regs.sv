// APB4 registers
//
// The address is decoded in the setup phase into registered selects and an
// error flag, which the access phase uses to write. Plain registers answer in
// the first access cycle. Table, bitmap and bank accesses are sent to the
// reconfiguration controller as a one-cycle request and held with wait states
// until its done pulse, which also gives the read data and the error. The event
// counters add the pulses of every port through a two-stage pipeline and saturate.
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
  // verilator lint_off UNUSEDSIGNAL
  // Drain, mailbox, reinjection and output port events are tied off for now
  input  kz_local_events_t                local_events_i,
  input  kz_out_events_t   [NumPorts-1:0] out_events_i,
  input  kz_mbox_events_t                 mbox_events_i,
  input  kz_drain_status_t [NumBanks-1:0] drain_i,
  // verilator lint_on UNUSEDSIGNAL
  output kz_mbox_cmd_t                    mbox_cmd_o,
  // verilator lint_off UNUSEDSIGNAL
  input  kz_mbox_status_t                 mbox_status_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                            irq_o
);

  localparam int unsigned EntryWidth = entry_width(Cfg);
  localparam logic [ApbDataWidth-1:0] EntryMask = ApbDataWidth'((64'd1 << EntryWidth) - 1);
  localparam radix_t MaxRadix = radix_t'(1 << CoordWidth);
  localparam radix_t ResetRadix = MaxRadix;
  localparam threshold_t ResetThreshold = threshold_t'(128);
  localparam hops_t ResetHopBudget = hops_t'(64);

  // Counters, in address order from RegCntDeadDest
  localparam int unsigned NumCounters = 7;
  localparam int unsigned CntDeadDest = 0;
  localparam int unsigned CntBadInject = 1;
  localparam int unsigned CntPoison = 2;
  localparam int unsigned CntRecoverBlocked = 3;
  localparam int unsigned CntRecoverHops = 4;
  localparam int unsigned CntEject = 5;
  localparam int unsigned CntLinkError = 6;
  localparam int unsigned NumSources = NumPorts + 1;
  localparam int unsigned IncWidth = $clog2(NumSources + 1);

  // Field positions
  localparam int unsigned RadixYLsb = 8;
  localparam int unsigned RadixZLsb = 16;
  localparam int unsigned TableBankBit = 16;
  localparam int unsigned BankStatusStride = 16;
  localparam int unsigned BankEpochLsb = 4;
  localparam int unsigned BankRegionBit = 8;
  localparam int unsigned LinkLiveLsb = 8;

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
    logic                   table_addr;
    logic                   table_data;
    logic                   bitmap_addr;
    logic                   bitmap_data;
    logic [NumCounters-1:0] counter;
  } select_t;

  // APB decode
  logic                                                access;
  logic                                                write;
  logic                                                mapped;
  logic                                                cfg_access;
  cfg_op_e                                             cfg_op;
  logic                                                radix_legal;
  logic                                                done;
  logic                                                pready;
  logic                                                write_done;
  logic       [    ApbDataWidth-1:0]                   rdata;

  // Decode registered in the setup phase
  logic                                                decode_load;
  select_t                                             select;
  logic                                                refused;
  select_t                                             select_q;
  logic                                                refused_q;
  logic                                                cfg_access_q;
  logic                                                access_ready;
  logic                                                access_error;

  // Configuration registers
  logic                                                ready_q;
  logic                                                enable_q;
  node_t                                               self_q;
  radix_t                                              radix_x_q;
  radix_t                                              radix_y_q;
  radix_t                                              radix_z_q;
  threshold_t                                          threshold_q;
  hops_t                                               hop_budget_q;
  logic       [ TableIndexWidth-1:0]                   table_index_q;
  logic       [ TableIndexWidth-1:0]                   table_index_next;
  logic                                                table_bank_q;
  logic       [BitmapIndexWidth-1:0]                   bitmap_word_q;
  logic       [BitmapIndexWidth-1:0]                   bitmap_word_next;
  radix_t                                              wr_radix_x;
  radix_t                                              wr_radix_y;
  radix_t                                              wr_radix_z;

  // Reconfiguration request
  cfg_state_e                                          cfg_state_q;
  logic                                                cfg_start;
  cfg_op_e                                             cfg_op_q;
  logic                                                cfg_bank_q;
  logic       [       NodeWidth-1:0]                   cfg_index_q;
  logic       [    ApbDataWidth-1:0]                   cfg_data_q;

  // Counters
  logic       [     NumCounters-1:0][  NumSources-1:0] events;
  logic       [     NumCounters-1:0][  NumSources-1:0] events_q;
  logic       [     NumCounters-1:0][    IncWidth-1:0] inc_q;
  logic       [     NumCounters-1:0][CounterWidth-1:0] count_q;
  logic       [     NumCounters-1:0][  CounterWidth:0] sum;
  logic       [     NumCounters-1:0]                   clear;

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
      RegId, RegCtrl, RegNode, RegRadix, RegThreshold, RegHopBudget, RegBankStatus, RegTableAddr,
      RegBitmapAddr, RegLinkStatus, RegCntDeadDest, RegCntBadInj, RegCntPoison, RegCntRecBlock,
      RegCntRecHops, RegCntEject, RegCntLinkErr: begin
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

  // Selects and refusals, for the access phase
  always_comb begin
    select = '0;
    select.ctrl = apb_req_i.paddr == RegCtrl;
    select.node = apb_req_i.paddr == RegNode;
    select.radix = apb_req_i.paddr == RegRadix;
    select.threshold = apb_req_i.paddr == RegThreshold;
    select.hop_budget = apb_req_i.paddr == RegHopBudget;
    select.table_addr = apb_req_i.paddr == RegTableAddr;
    select.table_data = apb_req_i.paddr == RegTableData;
    select.bitmap_addr = apb_req_i.paddr == RegBitmapAddr;
    select.bitmap_data = apb_req_i.paddr == RegBitmapData;
    foreach (select.counter[c]) begin
      select.counter[c] = apb_req_i.paddr == RegCntDeadDest + ApbAddrWidth'(4 * c);
    end
  end

  assign refused = !mapped || (apb_req_i.pwrite && select.radix && !radix_legal);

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
  assign done = (cfg_state_q == CfgWait) && cfg_rsp_i.done;
  assign pready = ready_q && (!cfg_access || done);
  assign access_ready = ready_q && (!cfg_access_q || done);
  assign access_error = refused_q || (cfg_access_q && cfg_rsp_i.error);
  assign write_done = write && access_ready && !access_error;

  // Read data
  always_comb begin
    rdata = '0;
    unique case (apb_req_i.paddr)
      RegId:          rdata = KzIdValue;
      RegCtrl:        rdata[0] = enable_q;
      RegNode:        rdata[NodeWidth-1:0] = self_q;
      RegRadix: begin
        rdata[RadixWidth-1:0]        = radix_x_q;
        rdata[RadixYLsb+:RadixWidth] = radix_y_q;
        rdata[RadixZLsb+:RadixWidth] = radix_z_q;
      end
      RegThreshold:   rdata[ThresholdWidth-1:0] = threshold_q;
      RegHopBudget:   rdata[HopWidth-1:0] = hop_budget_q;
      RegBankStatus: begin
        foreach (bank_i[b]) begin
          rdata[b*BankStatusStride+:2]                       = bank_i[b].state;
          rdata[b*BankStatusStride+BankEpochLsb+:EpochWidth] = bank_i[b].epoch;
          rdata[b*BankStatusStride+BankRegionBit]            = bank_i[b].region;
        end
      end
      RegTableAddr: begin
        rdata[TableIndexWidth-1:0] = table_index_q;
        rdata[TableBankBit]        = table_bank_q;
      end
      RegTableData:   rdata = cfg_rsp_i.data & EntryMask;
      RegBitmapAddr:  rdata[BitmapIndexWidth-1:0] = bitmap_word_q;
      RegBitmapData:  rdata = cfg_rsp_i.data;
      RegLinkStatus: begin
        rdata[NumNetPorts-1:0]          = link_up_i;
        rdata[LinkLiveLsb+:NumNetPorts] = link_live_i;
      end
      RegCntDeadDest: rdata = count_q[CntDeadDest];
      RegCntBadInj:   rdata = count_q[CntBadInject];
      RegCntPoison:   rdata = count_q[CntPoison];
      RegCntRecBlock: rdata = count_q[CntRecoverBlocked];
      RegCntRecHops:  rdata = count_q[CntRecoverHops];
      RegCntEject:    rdata = count_q[CntEject];
      RegCntLinkErr:  rdata = count_q[CntLinkError];
      default:        ;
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
      ready_q      <= 1'b0;
      enable_q     <= 1'b0;
      self_q       <= '0;
      radix_x_q    <= ResetRadix;
      radix_y_q    <= ResetRadix;
      radix_z_q    <= ResetRadix;
      threshold_q  <= ResetThreshold;
      hop_budget_q <= ResetHopBudget;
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
    node_cfg_o            = '0;
    node_cfg_o.enable     = enable_q;
    node_cfg_o.self       = self_q;
    node_cfg_o.radix_x    = radix_x_q;
    node_cfg_o.radix_y    = radix_y_q;
    node_cfg_o.radix_z    = radix_z_q;
    node_cfg_o.hop_budget = hop_budget_q;
    node_cfg_o.threshold  = threshold_q;
  end

  // Event sources per counter, seven ports then the local interface
  always_comb begin
    events = '0;
    foreach (port_events_i[p]) begin
      events[CntDeadDest][p]       = port_events_i[p].dead_dest;
      events[CntRecoverBlocked][p] = port_events_i[p].recover_blocked;
      events[CntRecoverHops][p]    = port_events_i[p].recover_hops;
      events[CntEject][p]          = port_events_i[p].eject;
      events[CntLinkError][p]      = port_events_i[p].link_error;
    end
    events[CntDeadDest][NumPorts]  = local_events_i.dead_dest;
    events[CntBadInject][NumPorts] = local_events_i.bad_inject;
    events[CntPoison][NumPorts]    = local_events_i.poison_drop;
  end

  // Pulses, their sum, then the saturating add
  always_comb begin
    foreach (count_q[c]) begin
      clear[c] = write_done && select_q.counter[c];
      sum[c]   = {1'b0, count_q[c]} + (CounterWidth + 1)'(inc_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      inc_q    <= '0;
      count_q  <= '0;
    end else begin
      events_q <= events;
      foreach (count_q[c]) begin
        inc_q[c] <= IncWidth'($countones(events_q[c]));
        if (clear[c]) begin
          count_q[c] <= '0;
        end else if (sum[c][CounterWidth]) begin
          count_q[c] <= '1;
        end else begin
          count_q[c] <= sum[c][CounterWidth-1:0];
        end
      end
    end
  end

  // The event FIFO and the interrupt are not built yet
  assign irq_o = 1'b0;
  assign mbox_cmd_o = '0;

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
`endif
  // verilog_format: on

endmodule
