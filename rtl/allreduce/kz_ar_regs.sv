// APB4 registers of the all-reduce engine
//
// The address is decoded in the setup phase into registered selects, and every
// register answers in the first access cycle. Settings written below their
// minimum store the minimum. Commands to the scheduler (doorbell, collective
// number, abort, halt clear, completion pop) leave as registered one-cycle pulses,
// which is early enough because two APB accesses are at least two cycles apart.
module kz_ar_regs
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter  kz_ar_cfg_t  Cfg             = KzArDefaultCfg,
  parameter  type         apb_req_t       = kz_apb_req_t,
  parameter  type         apb_rsp_t       = kz_apb_rsp_t,
  localparam int unsigned QueueCountWidth = $clog2(Cfg.DescDepth + 1),
  localparam int unsigned ComplCountWidth = $clog2(Cfg.ComplDepth + 1),
  localparam int unsigned NumIrqCauses    = 3
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  // Byte strobes and protection are ignored, every write is a whole word
  input  apb_req_t                              apb_req_i,
  // verilator lint_on UNUSEDSIGNAL
  output apb_rsp_t                              apb_rsp_o,
  output kz_ar_settings_t                       settings_o,
  // Scheduler commands
  output logic                                  abort_o,
  output logic                                  halt_clear_o,
  output coll_t                                 coll_start_o,
  output logic                                  coll_start_valid_o,
  output kz_ar_desc_t                           desc_o,
  output logic                                  desc_valid_o,
  input  logic                                  desc_ready_i,
  input  kz_ar_compl_t                          compl_i,
  input  logic                                  compl_valid_i,
  output logic                                  compl_pop_o,
  // Scheduler status
  input  logic                                  running_i,
  input  logic                                  halted_i,
  input  logic                                  busy_i,
  input  logic            [QueueCountWidth-1:0] queue_count_i,
  input  logic            [ComplCountWidth-1:0] compl_count_i,
  input  coll_t                                 status_coll_i,
  input  phase_e                                status_phase_i,
  input  step_t                                 status_step_i,
  input  coll_t                                 next_coll_i,
  input  logic                                  err_valid_i,
  input  coll_t                                 err_coll_i,
  input  phase_e                                err_phase_i,
  input  step_t                                 err_step_i,
  input  cause_e                                err_cause_i,
  input  cause_e                                err_remote_cause_i,
  input  node_t                                 err_peer_i,
  input  node_t                                 err_origin_i,
  // Events
  input  logic            [   NumIrqCauses-1:0] irq_events_i,
  input  kz_ar_events_t                         events_i,
  output logic                                  irq_o
);

  // Register map
  localparam logic [ApbAddrWidth-1:0] ArRegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] ArRegCtrl = 12'h004;
  localparam logic [ApbAddrWidth-1:0] ArRegStatus = 12'h008;
  localparam logic [ApbAddrWidth-1:0] ArRegNode = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] ArRegComm = 12'h010;
  localparam logic [ApbAddrWidth-1:0] ArRegNbrX = 12'h014;
  localparam logic [ApbAddrWidth-1:0] ArRegCollStart = 12'h020;
  localparam logic [ApbAddrWidth-1:0] ArRegRetxTime = 12'h024;
  localparam logic [ApbAddrWidth-1:0] ArRegRetryLimit = 12'h028;
  localparam logic [ApbAddrWidth-1:0] ArRegRecvTimeout = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] ArRegAckCoalesce = 12'h030;
  localparam logic [ApbAddrWidth-1:0] ArRegDescSrcLo = 12'h040;
  localparam logic [ApbAddrWidth-1:0] ArRegDescSrcHi = 12'h044;
  localparam logic [ApbAddrWidth-1:0] ArRegDescDstLo = 12'h048;
  localparam logic [ApbAddrWidth-1:0] ArRegDescDstHi = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] ArRegDescCount = 12'h050;
  localparam logic [ApbAddrWidth-1:0] ArRegDescCtrl = 12'h054;
  localparam logic [ApbAddrWidth-1:0] ArRegDoorbell = 12'h058;
  localparam logic [ApbAddrWidth-1:0] ArRegCompl = 12'h060;
  localparam logic [ApbAddrWidth-1:0] ArRegErrInfo = 12'h070;
  localparam logic [ApbAddrWidth-1:0] ArRegErrPeer = 12'h074;
  localparam logic [ApbAddrWidth-1:0] ArRegIrqStatus = 12'h080;
  localparam logic [ApbAddrWidth-1:0] ArRegIrqEnable = 12'h084;
  localparam logic [ApbAddrWidth-1:0] ArRegCounterBase = 12'h100;
  localparam logic [ApbDataWidth-1:0] EngineId = 32'h4B5A_4152;

  // Reset values and the smallest value each setting stores
  localparam int unsigned ResetRetxTime = 2048;
  localparam int unsigned ResetRetryLimit = 4;
  localparam int unsigned ResetRecvTimeout = 4096;
  localparam int unsigned ResetAckCoalesce = 8;
  localparam int unsigned MinRetxTime = 64;
  localparam int unsigned MinRetryLimit = 1;
  localparam int unsigned MinRecvTimeout = 64;

  // Field positions
  localparam int unsigned EnableBit = 0;
  localparam int unsigned AbortBit = 1;
  localparam int unsigned HaltClearBit = 2;
  localparam int unsigned HaltedBit = 1;
  localparam int unsigned RunningBit = 2;
  localparam int unsigned PhaseLsb = 3;
  localparam int unsigned StepLsb = 6;
  localparam int unsigned QueueLsb = 10;
  localparam int unsigned ComplCountLsb = 13;
  localparam int unsigned CollLsb = 16;
  localparam int unsigned SizeStride = 5;
  localparam int unsigned RankLsb = 16;
  localparam int unsigned RankStride = 4;
  localparam int unsigned PredLsb = 16;
  localparam int unsigned AddrHiWidth = AxiAddrWidth - ApbDataWidth;
  localparam int unsigned TypeLsb = 0;
  localparam int unsigned OpLsb = 2;
  localparam int unsigned TagLsb = 8;
  localparam int unsigned ComplValidBit = 0;
  localparam int unsigned ComplCauseLsb = 4;
  localparam int unsigned ErrPhaseLsb = 16;
  localparam int unsigned ErrStepLsb = 19;
  localparam int unsigned ErrCauseLsb = 23;
  localparam int unsigned ErrRemoteLsb = 27;
  localparam int unsigned ErrValidBit = 31;
  localparam int unsigned OriginLsb = 16;
  localparam int unsigned StatusFieldWidth = 3;

  localparam kz_ar_comm_t CommReset = '{
      self: '0,
      size: {NumDims{ring_t'(1)}},
      rank: '0,
      succ: '0,
      pred: '0
  };

  // Registers written by the access phase
  typedef struct packed {
    logic                   ctrl;
    logic                   node;
    logic                   comm;
    logic [NumDims-1:0]     nbr;
    logic                   coll_start;
    logic                   retx_time;
    logic                   retry_limit;
    logic                   recv_timeout;
    logic                   ack_coalesce;
    logic                   desc_src_lo;
    logic                   desc_src_hi;
    logic                   desc_dst_lo;
    logic                   desc_dst_hi;
    logic                   desc_count;
    logic                   desc_ctrl;
    logic                   doorbell;
    logic                   completion;
    logic                   irq_status;
    logic                   irq_enable;
    logic [NumCounters-1:0] counter;
  } select_t;

  // The field of a written word, raised to the minimum
  function automatic logic [ApbDataWidth-1:0] at_least(
      input logic [ApbDataWidth-1:0] data, input int unsigned width, input int unsigned minimum);
    logic [ApbDataWidth-1:0] field;
    field = data & ApbDataWidth'((64'd1 << width) - 1);
    return (field < ApbDataWidth'(minimum)) ? ApbDataWidth'(minimum) : field;
  endfunction

  // APB decode
  logic access;
  logic write;
  logic read;
  logic mapped;
  logic read_only;
  logic decode_load;
  select_t select;
  select_t select_q;
  logic refused_q;
  logic refused;
  logic pready;
  logic write_done;
  logic read_done;
  logic [ApbDataWidth-1:0] wdata;
  logic [ApbDataWidth-1:0] rdata;

  // Control, settings and descriptor staging
  logic ready_q;
  kz_ar_settings_t settings_q;
  kz_ar_settings_t settings_next;
  kz_ar_desc_t desc_q;
  logic abort_q;
  logic halt_clear_q;
  logic coll_start_valid_q;
  coll_t coll_start_q;
  logic desc_valid_q;
  logic compl_pop_q;

  // Counters and interrupt
  logic [NumCounters-1:0][0:0] events;
  logic [NumCounters-1:0] clear;
  logic [NumCounters-1:0][CounterWidth-1:0] count;
  logic [NumIrqCauses-1:0] irq_status_q;
  logic [NumIrqCauses-1:0] irq_clear;
  logic [NumIrqCauses-1:0] irq_enable_q;
  logic irq_q;

  assign access = apb_req_i.psel && apb_req_i.penable;
  assign write  = access && apb_req_i.pwrite;
  assign read   = access && !apb_req_i.pwrite;
  assign wdata  = apb_req_i.pwdata;

  // Address decode
  always_comb begin
    select              = '0;
    select.ctrl         = apb_req_i.paddr == ArRegCtrl;
    select.node         = apb_req_i.paddr == ArRegNode;
    select.comm         = apb_req_i.paddr == ArRegComm;
    select.coll_start   = apb_req_i.paddr == ArRegCollStart;
    select.retx_time    = apb_req_i.paddr == ArRegRetxTime;
    select.retry_limit  = apb_req_i.paddr == ArRegRetryLimit;
    select.recv_timeout = apb_req_i.paddr == ArRegRecvTimeout;
    select.ack_coalesce = apb_req_i.paddr == ArRegAckCoalesce;
    select.desc_src_lo  = apb_req_i.paddr == ArRegDescSrcLo;
    select.desc_src_hi  = apb_req_i.paddr == ArRegDescSrcHi;
    select.desc_dst_lo  = apb_req_i.paddr == ArRegDescDstLo;
    select.desc_dst_hi  = apb_req_i.paddr == ArRegDescDstHi;
    select.desc_count   = apb_req_i.paddr == ArRegDescCount;
    select.desc_ctrl    = apb_req_i.paddr == ArRegDescCtrl;
    select.doorbell     = apb_req_i.paddr == ArRegDoorbell;
    select.completion   = apb_req_i.paddr == ArRegCompl;
    select.irq_status   = apb_req_i.paddr == ArRegIrqStatus;
    select.irq_enable   = apb_req_i.paddr == ArRegIrqEnable;
    foreach (select.nbr[d]) begin
      select.nbr[d] = apb_req_i.paddr == ArRegNbrX + ApbAddrWidth'(4 * d);
    end
    foreach (select.counter[c]) begin
      select.counter[c] = apb_req_i.paddr == ArRegCounterBase + ApbAddrWidth'(4 * c);
    end
  end

  assign read_only = apb_req_i.paddr inside {ArRegId, ArRegStatus, ArRegCompl, ArRegErrInfo, ArRegErrPeer};
  assign mapped = (|select) || read_only;

  // APB holds the address, direction and data from the setup phase to the end of
  // the access. The first cycle after reset also loads, which covers an access
  // whose setup phase fell in the reset.
  assign decode_load = !ready_q || (apb_req_i.psel && !apb_req_i.penable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q  <= '0;
      refused_q <= 1'b0;
    end else if (decode_load) begin
      select_q  <= select;
      refused_q <= !mapped || (apb_req_i.pwrite && read_only);
    end
  end

  // A doorbell and a new collective number are refused on the scheduler's
  // state in the access cycle
  assign refused = refused_q || write && select_q.doorbell && !desc_ready_i ||
      write && select_q.coll_start && busy_i;

  assign pready = ready_q;
  assign write_done = write && ready_q && !refused;
  assign read_done = read && ready_q && !refused;

  // Read data
  always_comb begin
    rdata = '0;
    unique case (apb_req_i.paddr)
      ArRegId:          rdata = EngineId;
      ArRegCtrl:        rdata[EnableBit] = settings_q.enable;
      ArRegStatus: begin
        rdata[EnableBit]                       = settings_q.enable;
        rdata[HaltedBit]                       = halted_i;
        rdata[RunningBit]                      = running_i;
        rdata[PhaseLsb+:$bits(phase_e)]        = status_phase_i;
        rdata[StepLsb+:StepWidth]              = status_step_i;
        rdata[QueueLsb+:StatusFieldWidth]      = StatusFieldWidth'(queue_count_i);
        rdata[ComplCountLsb+:StatusFieldWidth] = StatusFieldWidth'(compl_count_i);
        rdata[CollLsb+:CollWidth]              = status_coll_i;
      end
      ArRegNode:        rdata[NodeWidth-1:0] = settings_q.comm.self;
      ArRegComm: begin
        for (int unsigned d = 0; d < NumDims; d++) begin
          rdata[SizeStride*d+:RingWidth]         = settings_q.comm.size[d];
          rdata[RankLsb+RankStride*d+:RankWidth] = settings_q.comm.rank[d];
        end
      end
      ArRegCollStart:   rdata[CollWidth-1:0] = next_coll_i;
      ArRegRetxTime:    rdata[TimeWidth-1:0] = settings_q.retx_time;
      ArRegRetryLimit:  rdata[LimitWidth-1:0] = settings_q.retry_limit;
      ArRegRecvTimeout: rdata[TimeWidth-1:0] = settings_q.recv_timeout;
      ArRegAckCoalesce: rdata[CoalesceWidth-1:0] = settings_q.ack_coalesce;
      ArRegDescSrcLo:   rdata = desc_q.src[ApbDataWidth-1:0];
      ArRegDescSrcHi:   rdata[AddrHiWidth-1:0] = desc_q.src[AxiAddrWidth-1:ApbDataWidth];
      ArRegDescDstLo:   rdata = desc_q.dst[ApbDataWidth-1:0];
      ArRegDescDstHi:   rdata[AddrHiWidth-1:0] = desc_q.dst[AxiAddrWidth-1:ApbDataWidth];
      ArRegDescCount:   rdata[CountWidth-1:0] = desc_q.count;
      ArRegDescCtrl: begin
        rdata[TypeLsb+:$bits(dtype_e)] = desc_q.dtype;
        rdata[OpLsb+:$bits(op_e)]      = desc_q.op;
        rdata[TagLsb+:TagWidth]        = desc_q.tag;
      end
      ArRegCompl: begin
        if (compl_valid_i) begin
          rdata[ComplValidBit]             = 1'b1;
          rdata[ComplCauseLsb+:CauseWidth] = compl_i.cause;
          rdata[TagLsb+:TagWidth]          = compl_i.tag;
          rdata[CollLsb+:CollWidth]        = compl_i.coll;
        end
      end
      ArRegErrInfo: begin
        rdata[CollWidth-1:0]               = err_coll_i;
        rdata[ErrPhaseLsb+:$bits(phase_e)] = err_phase_i;
        rdata[ErrStepLsb+:StepWidth]       = err_step_i;
        rdata[ErrCauseLsb+:CauseWidth]     = err_cause_i;
        rdata[ErrRemoteLsb+:CauseWidth]    = err_remote_cause_i;
        rdata[ErrValidBit]                 = err_valid_i;
      end
      ArRegErrPeer: begin
        rdata[NodeWidth-1:0]        = err_peer_i;
        rdata[OriginLsb+:NodeWidth] = err_origin_i;
      end
      ArRegIrqStatus:   rdata[NumIrqCauses-1:0] = irq_status_q;
      ArRegIrqEnable:   rdata[NumIrqCauses-1:0] = irq_enable_q;
      default: begin
        foreach (select.counter[c]) begin
          if (select.counter[c]) begin
            rdata = count[c];
          end
        end
        for (int unsigned d = 0; d < NumDims; d++) begin
          if (select.nbr[d]) begin
            rdata[NodeWidth-1:0]      = settings_q.comm.succ[d];
            rdata[PredLsb+:NodeWidth] = settings_q.comm.pred[d];
          end
        end
      end
    endcase
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready;
    apb_rsp_o.prdata  = refused ? '0 : rdata;
    apb_rsp_o.pslverr = access && ready_q && refused;
  end

  // Settings
  always_comb begin
    settings_next = settings_q;
    if (write_done) begin
      if (select_q.ctrl) begin
        settings_next.enable = wdata[EnableBit];
      end
      if (select_q.node) begin
        settings_next.comm.self = wdata[NodeWidth-1:0];
      end
      if (select_q.comm) begin
        for (int unsigned d = 0; d < NumDims; d++) begin
          settings_next.comm.size[d] = wdata[SizeStride*d+:RingWidth];
          settings_next.comm.rank[d] = wdata[RankLsb+RankStride*d+:RankWidth];
        end
      end
      for (int unsigned d = 0; d < NumDims; d++) begin
        if (select_q.nbr[d]) begin
          settings_next.comm.succ[d] = wdata[NodeWidth-1:0];
          settings_next.comm.pred[d] = wdata[PredLsb+:NodeWidth];
        end
      end
      if (select_q.retx_time) begin
        settings_next.retx_time = TimeWidth'(at_least(wdata, TimeWidth, MinRetxTime));
      end
      if (select_q.retry_limit) begin
        settings_next.retry_limit = LimitWidth'(at_least(wdata, LimitWidth, MinRetryLimit));
      end
      if (select_q.recv_timeout) begin
        settings_next.recv_timeout = TimeWidth'(at_least(wdata, TimeWidth, MinRecvTimeout));
      end
      if (select_q.ack_coalesce) begin
        settings_next.ack_coalesce = wdata[CoalesceWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      settings_q <= '{
          enable: 1'b0,
          comm: CommReset,
          retx_time: time_t'(ResetRetxTime),
          retry_limit: limit_t'(ResetRetryLimit),
          recv_timeout: time_t'(ResetRecvTimeout),
          ack_coalesce: CoalesceWidth'(ResetAckCoalesce)
      };
    end else begin
      ready_q    <= 1'b1;
      settings_q <= settings_next;
    end
  end

  assign settings_o = settings_q;

  // Descriptor staging
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= '0;
    end else if (write_done) begin
      if (select_q.desc_src_lo) begin
        desc_q.src[ApbDataWidth-1:0] <= wdata;
      end
      if (select_q.desc_src_hi) begin
        desc_q.src[AxiAddrWidth-1:ApbDataWidth] <= wdata[AddrHiWidth-1:0];
      end
      if (select_q.desc_dst_lo) begin
        desc_q.dst[ApbDataWidth-1:0] <= wdata;
      end
      if (select_q.desc_dst_hi) begin
        desc_q.dst[AxiAddrWidth-1:ApbDataWidth] <= wdata[AddrHiWidth-1:0];
      end
      if (select_q.desc_count) begin
        desc_q.count <= wdata[CountWidth-1:0];
      end
      if (select_q.desc_ctrl) begin
        desc_q.dtype <= dtype_e'(wdata[TypeLsb+:$bits(dtype_e)]);
        desc_q.op    <= op_e'(wdata[OpLsb+:$bits(op_e)]);
        desc_q.tag   <= wdata[TagLsb+:TagWidth];
      end
    end
  end

  // Scheduler commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q            <= 1'b0;
      halt_clear_q       <= 1'b0;
      coll_start_valid_q <= 1'b0;
      coll_start_q       <= '0;
      desc_valid_q       <= 1'b0;
      compl_pop_q        <= 1'b0;
    end else begin
      abort_q            <= write_done && select_q.ctrl && wdata[AbortBit];
      halt_clear_q       <= write_done && select_q.ctrl && wdata[HaltClearBit];
      coll_start_valid_q <= write_done && select_q.coll_start;
      desc_valid_q       <= write_done && select_q.doorbell;
      compl_pop_q        <= read_done && select_q.completion && compl_valid_i;
      if (write_done && select_q.coll_start) begin
        coll_start_q <= wdata[CollWidth-1:0];
      end
    end
  end

  assign abort_o            = abort_q;
  assign halt_clear_o       = halt_clear_q;
  assign coll_start_o       = coll_start_q;
  assign coll_start_valid_o = coll_start_valid_q;
  assign desc_o             = desc_q;
  assign desc_valid_o       = desc_valid_q;
  assign compl_pop_o        = compl_pop_q;

  // Counters, counter i counting bit i of the events
  always_comb begin
    foreach (clear[c]) begin
      events[c][0] = events_i[c];
      clear[c]     = write_done && select_q.counter[c];
    end
  end

  kz_ar_counters #(
    .NumCounters(NumCounters),
    .NumSources (1)
  ) u_counters (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .events_i(events),
    .clear_i (clear),
    .count_o (count)
  );

  // Interrupt. A new cause wins over its clear in the same cycle.
  assign irq_clear = (write_done && select_q.irq_status) ? wdata[NumIrqCauses-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_events_i | (irq_status_q & ~irq_clear);
      if (write_done && select_q.irq_enable) begin
        irq_enable_q <= wdata[NumIrqCauses-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  a_ready_low_in_reset : assert property (@(posedge clk_i)
    !rst_ni |-> apb_rsp_o.pready !== 1'b1);
  a_apb_enable_selected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.penable |-> apb_req_i.psel);
  a_apb_setup_then_access : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);
  a_apb_held_while_waiting : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && !pready |=> access && $stable(apb_req_i.paddr) && $stable(apb_req_i.pwrite) &&
      $stable(apb_req_i.pwdata));
  a_apb_access_ends : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && pready |=> !apb_req_i.penable);
  a_no_wait_after_reset : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ready_q |=> pready);
  a_apb_error_on_completion : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pslverr |-> access && apb_rsp_o.pready);
  a_error_reads_zero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pslverr |-> apb_rsp_o.prdata == '0);
  a_decode_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && ready_q |-> select_q == select &&
      refused_q == (!mapped || (apb_req_i.pwrite && read_only)));
  a_one_select : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(select_q));
  a_doorbell_accepted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_o |-> $past(desc_ready_i));
  a_coll_start_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    coll_start_valid_o |-> $past(!busy_i));
  a_pop_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    compl_pop_o |-> compl_valid_i);
  a_command_pulses : assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_o || halt_clear_o || desc_valid_o || compl_pop_o || coll_start_valid_o |=>
      !(abort_o || halt_clear_o || desc_valid_o || compl_pop_o || coll_start_valid_o));
  a_settings_minimum : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(settings_q.retx_time) >= MinRetxTime && 32'(settings_q.retry_limit) >= MinRetryLimit &&
      32'(settings_q.recv_timeout) >= MinRecvTimeout);
  a_settings_written_only : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !write_done |=> $stable(settings_q));
  a_irq_set : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> (irq_status_q & $past(irq_events_i)) == $past(irq_events_i));
  a_irq_sticky : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> (irq_status_q & $past(irq_status_q & ~irq_clear)) ==
      $past(irq_status_q & ~irq_clear));
  a_irq_registered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> irq_o == $past(|(irq_status_q & irq_enable_q)));
`endif
  // verilog_format: on

endmodule
