// Scheduler of the all-reduce engine
//
// We take descriptors from the doorbell queue one at a time, give each the next
// collective number, check it, and then step through its phase list, planning each
// phase (region, chunk size and stream totals) while no phase is open and holding
// the phase context still while it is. Any error stops every unit, waits for memory
// to go quiet, writes the completion record, flushes the queue, sends the abort
// flood and halts until firmware clears the halt.
module kz_ar_sched
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter  kz_ar_cfg_t  Cfg             = KzArDefaultCfg,
  localparam int unsigned QueueCountWidth = $clog2(Cfg.DescDepth + 1),
  localparam int unsigned ComplCountWidth = $clog2(Cfg.ComplDepth + 1),
  localparam int unsigned NumIrqCauses    = 3
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  // Registers. The times and limits serve the transmitter and receiver only.
  // verilator lint_off UNUSEDSIGNAL
  input  kz_ar_settings_t                       settings_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                  abort_i,
  input  logic                                  halt_clear_i,
  input  coll_t                                 coll_start_i,
  input  logic                                  coll_start_valid_i,
  input  kz_ar_desc_t                           desc_i,
  input  logic                                  desc_valid_i,
  output logic                                  desc_ready_o,
  output kz_ar_compl_t                          compl_o,
  output logic                                  compl_valid_o,
  input  logic                                  compl_pop_i,
  // Phase control
  output kz_ar_phase_t                          phase_o,
  output logic                                  stop_o,
  output kz_ar_copy_t                           copy_o,
  output logic                                  copy_start_o,
  input  logic                                  copy_done_i,
  input  logic                                  send_done_i,
  input  logic                                  recv_done_i,
  input  logic                                  mem_idle_i,
  // Errors and aborts
  input  kz_ar_error_t                          tx_error_i,
  input  kz_ar_error_t                          rx_error_i,
  // verilator lint_off UNUSEDSIGNAL
  // A memory error has no peer, and its step is the transmitter's
  input  kz_ar_error_t                          mem_error_i,
  // verilator lint_on UNUSEDSIGNAL
  input  kz_ar_abort_in_t                       abort_in_i,
  input  step_t                                 step_i,
  output kz_ar_ctrl_t                           ctrl_o,
  output logic                                  ctrl_valid_o,
  input  logic                                  ctrl_ready_i,
  // Classification
  output logic                                  enabled_o,
  output logic                                  running_o,
  output logic                                  halted_o,
  output coll_t                                 halt_coll_o,
  output cause_e                                halt_cause_o,
  output kz_ar_phase_id_t                       cur_o,
  output logic            [      NumPhases-1:0] finished_o,
  output kz_ar_phase_id_t                       early_o,
  output coll_t                                 next_coll_o,
  output kz_ar_phase_id_t                       next_first_o,
  output kz_ar_phase_id_t                       done_last_o,
  output kz_ar_phase_id_t                       done_prev_o,
  output kz_ar_phase_id_t                       answer_o,
  // Status
  output logic                                  busy_o,
  output logic            [QueueCountWidth-1:0] queue_count_o,
  output logic            [ComplCountWidth-1:0] compl_count_o,
  output coll_t                                 status_coll_o,
  output phase_e                                status_phase_o,
  output logic                                  err_valid_o,
  output coll_t                                 err_coll_o,
  output phase_e                                err_phase_o,
  output step_t                                 err_step_o,
  output cause_e                                err_cause_o,
  output cause_e                                err_remote_cause_o,
  output node_t                                 err_peer_o,
  output node_t                                 err_origin_o,
  output logic            [   NumIrqCauses-1:0] irq_events_o,
  output logic                                  ev_abort_relayed_o
);

  localparam int unsigned BytesWidth = CountWidth + 2;
  localparam int unsigned EndWidth = AxiAddrWidth + 1;
  localparam int unsigned EndSplit = BytesWidth / 2;
  localparam int unsigned StopSettle = 4;
  localparam int unsigned SettleWidth = $clog2(StopSettle + 1);
  localparam int unsigned MaxRing = 16;
  localparam int unsigned RelayEntries = 4;
  localparam int unsigned IrqCompl = 0;
  localparam int unsigned IrqHalted = 1;
  localparam int unsigned IrqAbort = 2;

  typedef enum logic [3:0] {
    SchedIdle,
    SchedCheck,
    SchedRange,
    SchedOverlap,
    SchedDecide,
    SchedPlanStart,
    SchedPlan,
    SchedOpen,
    SchedCopy,
    SchedFinish,
    SchedStop,
    SchedFlush,
    SchedHalted
  } sched_state_e;

  typedef logic [NumPhases-1:0] phase_list_t;

  // What ends a collective, and the first-error record
  typedef struct packed {
    logic   valid;
    cause_e cause;
    cause_e remote_cause;
    coll_t  coll;
    step_t  step;
    node_t  peer;
    node_t  origin;
  } failure_t;

  typedef struct packed {
    logic   valid;
    coll_t  coll;
    phase_e phase;
    step_t  step;
    cause_e cause;
    cause_e remote_cause;
    node_t  peer;
    node_t  origin;
  } err_info_t;

  sched_state_e state_q;
  logic running_state;

  // Queues
  kz_ar_desc_t desc_head;
  logic desc_empty;
  logic desc_full;
  logic desc_pop;
  logic [QueueCountWidth-1:0] desc_count;
  kz_ar_compl_t compl_record;
  logic compl_push;
  logic compl_empty;
  logic compl_full;

  // Collective
  logic start;
  coll_t next_coll_q;
  coll_t cur_coll_q;
  phase_e cur_phase_q;
  kz_ar_desc_t desc_q;
  kz_ar_comm_t comm_q;
  logic running_q;
  phase_list_t finished_q;
  phase_list_t phase_list;
  phase_e first_phase;
  phase_e start_phase;
  logic next_exists;
  phase_e next_phase;
  logic [1:0] dim;

  // Descriptor checks
  logic [BytesWidth-1:0] desc_bytes;
  logic [EndSplit:0] src_end_low;
  logic [EndSplit:0] dst_end_low;
  logic [EndWidth-1:EndSplit] src_end_high;
  logic [EndWidth-1:EndSplit] dst_end_high;
  logic [BytesWidth-1:0] bytes_q;
  logic desc_bad_q;
  logic in_place_q;
  logic [EndWidth-1:0] src_end_q;
  logic [EndWidth-1:0] dst_end_q;
  piece_t num_pieces_q;
  piece_len_t last_len_q;
  logic overlap;

  // Phases
  piece_t region_base_q;
  piece_t region_end_q;
  piece_t [NumDims-1:0] saved_base_q;
  piece_t [NumDims-1:0] saved_end_q;
  piece_t plan_base_q;
  piece_t plan_end_q;
  logic plan_start;
  logic plan_busy;
  logic plan_done;
  piece_t plan_chunk;
  seq_t plan_send_total;
  seq_t plan_recv_total;
  seq_t plan_send_first;
  piece_t plan_next_base;
  piece_t plan_next_end;
  kz_ar_phase_t phase_q;
  logic send_done_q;
  logic recv_done_q;
  logic copy_done_q;
  logic copy_start_q;
  kz_ar_copy_t copy_q;
  logic phase_over;
  logic recv_all_done;

  // Errors and halt
  failure_t failure;
  logic abort_live;
  logic abort_later;
  logic abort_hits_running;
  logic halt_request;
  logic halt_cleared;
  logic stop_q;
  logic [SettleWidth-1:0] settle_q;
  cause_e cause_q;
  logic halting_q;
  logic halt_pending_q;
  coll_t halt_coll_q;
  cause_e halt_cause_q;
  err_info_t err_q;

  // Abort flood
  logic own_flood;
  logic relay;
  logic flood_valid;
  coll_t flood_coll;
  cause_e flood_cause;
  node_t flood_origin;
  logic flood_ready;
  logic flood_spare;
  logic [RelayEntries-1:0] relay_valid_q;
  coll_t [RelayEntries-1:0] relay_coll_q;
  logic [RelayEntries-1:0] relay_valid;
  logic [RelayEntries-1:0] relay_seen;
  logic [RelayEntries-1:0] relay_free;
  logic remember;
  coll_t remember_coll;

  // Registered outputs
  kz_ar_phase_id_t early_q;
  kz_ar_phase_id_t next_first_q;
  kz_ar_phase_id_t done_last_q;
  kz_ar_phase_id_t done_prev_q;
  logic [NumIrqCauses-1:0] irq_events_q;
  logic relayed_q;

  // Phases of the list, reduce-scatter of dimension d at d and all-gather at 5 - d
  function automatic phase_list_t list_of(input ring_t [NumDims-1:0] size);
    phase_list_t list;
    for (int unsigned d = 0; d < NumDims; d++) begin
      list[d]             = size[d] > ring_t'(1);
      list[NumPhases-1-d] = size[d] > ring_t'(1);
    end
    return list;
  endfunction

  function automatic phase_e first_of(input phase_list_t list);
    phase_e phase;
    phase = PhaseCopy;
    for (int i = NumPhases - 1; i >= 0; i--) begin
      if (list[i]) begin
        phase = phase_e'(i);
      end
    end
    return phase;
  endfunction

  function automatic phase_list_t above(input phase_e phase);
    return phase_list_t'({NumPhases{1'b1}} << (int'(phase) + 1));
  endfunction

  function automatic piece_t pieces_of(input logic [BytesWidth-1:0] bytes);
    logic [BytesWidth:0] rounded;
    rounded = (BytesWidth + 1)'(bytes) + (BytesWidth + 1)'(PieceBytes - 1);
    return piece_t'(rounded >> PieceShift);
  endfunction

  function automatic logic ring_legal(input ring_t size, input rank_t rank);
    return size != '0 && size <= ring_t'(MaxRing) && ring_t'(rank) < size;
  endfunction

  assign running_state = state_q inside {SchedCheck, SchedRange, SchedOverlap, SchedDecide,
                                         SchedPlanStart, SchedPlan, SchedOpen, SchedCopy,
                                         SchedFinish};

  // Descriptor queue. A doorbell that was accepted on the cycle a halt began
  // still lands and is flushed.
  assign desc_ready_o = !desc_full && !halting_q;

  kz_fifo #(
    .Depth (Cfg.DescDepth),
    .data_t(kz_ar_desc_t)
  ) u_desc_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (desc_valid_i && !desc_full),
    .wdata_i(desc_i),
    .pop_i  (desc_pop),
    .rdata_o(desc_head),
    .empty_o(desc_empty),
    .full_o (desc_full),
    .count_o(desc_count)
  );

  // Completion FIFO
  kz_fifo #(
    .Depth (Cfg.ComplDepth),
    .data_t(kz_ar_compl_t)
  ) u_compl_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (compl_push),
    .wdata_i(compl_record),
    .pop_i  (compl_pop_i && !compl_empty),
    .rdata_o(compl_o),
    .empty_o(compl_empty),
    .full_o (compl_full),
    .count_o(compl_count_o)
  );

  assign compl_valid_o = !compl_empty;

  // Phase list of the latched communicator, and the first phase of the
  // communicator that a start latches
  assign phase_list = list_of(comm_q.size);
  assign first_phase = first_of(phase_list);
  assign start_phase = first_of(list_of(settings_i.comm.size));
  assign next_phase = first_of(phase_list & above(cur_phase_q));
  assign next_exists = (phase_list & above(cur_phase_q)) != '0;
  assign dim = phase_dim(cur_phase_q);

  // An abort that arrives in the same cycle holds the start back, because it
  // may be for the collective we would start
  assign start = state_q == SchedIdle && settings_i.enable && !halting_q && !halt_pending_q &&
      !desc_empty && !compl_full && !abort_i && !abort_live;

  assign desc_bytes = (desc_q.dtype == TypeBf16) ? BytesWidth'(desc_q.count) << 1 :
                                                   BytesWidth'(desc_q.count) << 2;

  // Range ends in two cycles, the low bits and their carry first. The adders
  // stay outside the state machine to keep synthesis from sharing one 49-bit
  // ripple adder between the two states.
  assign src_end_low = (EndSplit + 1)'(desc_q.src[EndSplit-1:0]) +
      (EndSplit + 1)'(desc_bytes[EndSplit-1:0]);
  assign dst_end_low = (EndSplit + 1)'(desc_q.dst[EndSplit-1:0]) +
      (EndSplit + 1)'(desc_bytes[EndSplit-1:0]);
  assign src_end_high = (EndWidth - EndSplit)'(desc_q.src >> EndSplit) +
      (EndWidth - EndSplit)'(bytes_q >> EndSplit) + (EndWidth - EndSplit)'(src_end_q[EndSplit]);
  assign dst_end_high = (EndWidth - EndSplit)'(desc_q.dst >> EndSplit) +
      (EndWidth - EndSplit)'(bytes_q >> EndSplit) + (EndWidth - EndSplit)'(dst_end_q[EndSplit]);

  // Ranges of a descriptor that is not in place must not meet
  assign overlap = !in_place_q &&
      !(src_end_q <= EndWidth'(desc_q.dst) || dst_end_q <= EndWidth'(desc_q.src));

  // Errors of the running collective, own causes first
  assign abort_live = abort_in_i.valid && settings_i.enable;
  assign abort_later = coll_after(abort_in_i.coll, cur_coll_q);
  assign abort_hits_running = abort_live && running_state && !abort_later;

  always_comb begin
    failure        = '0;
    failure.coll   = cur_coll_q;
    failure.step   = step_i;
    failure.origin = comm_q.self;
    if (running_state) begin
      failure.valid = 1'b1;
      if (tx_error_i.valid) begin
        failure.cause = tx_error_i.cause;
        failure.peer  = tx_error_i.peer;
        failure.step  = tx_error_i.step;
      end else if (rx_error_i.valid) begin
        failure.cause = rx_error_i.cause;
        failure.peer  = rx_error_i.peer;
        failure.step  = rx_error_i.step;
      end else if (mem_error_i.valid) begin
        failure.cause = mem_error_i.cause;
      end else if (abort_i) begin
        failure.cause = CauseFirmware;
      end else if (!settings_i.enable) begin
        failure.cause = CauseDisabled;
      end else if (state_q == SchedDecide && desc_bad_q) begin
        failure.cause = CauseDescriptor;
      end else if (abort_hits_running) begin
        failure.cause        = CauseAbortPkt;
        failure.remote_cause = abort_in_i.cause;
        failure.coll         = abort_in_i.coll;
        failure.peer         = abort_in_i.src;
        failure.origin       = abort_in_i.origin;
      end else begin
        failure.valid = 1'b0;
      end
    end
  end

  // A halt that finds nothing running (firmware abort or abort packet), or
  // that waits for the running collective (abort packet for a later one)
  assign halt_request = !failure.valid && !halt_pending_q &&
      (state_q == SchedIdle && (abort_i || abort_live) || running_state && abort_live);

  assign halt_cleared = state_q == SchedHalted && desc_empty && halt_clear_i;

  // Abort flood: own error first, then the first abort of a collective number.
  // The relay memory keeps four numbers and relays nothing new once it is full,
  // because a memory of one number lets aborts of two collectives bounce
  // between neighbours for ever.
  assign own_flood = failure.valid && failure.cause != CauseAbortPkt;

  // An abort in the cycle of a halt clear is decided on the emptied memory
  assign relay_valid = halt_cleared ? '0 : relay_valid_q;

  always_comb begin
    foreach (relay_seen[i]) begin
      relay_seen[i] = relay_valid[i] && relay_coll_q[i] == abort_in_i.coll;
    end
  end

  assign relay_free = ~relay_valid & (relay_valid + 1'b1);
  assign relay = abort_live && !own_flood && flood_spare && relay_seen == '0 && relay_free != '0;
  assign remember = own_flood || relay;
  assign remember_coll = own_flood ? cur_coll_q : abort_in_i.coll;
  assign flood_valid = own_flood || relay;
  assign flood_coll = own_flood ? cur_coll_q : abort_in_i.coll;
  assign flood_cause = own_flood ? failure.cause : abort_in_i.cause;
  assign flood_origin = own_flood ? comm_q.self : abort_in_i.origin;

  kz_ar_sched_flood u_flood (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .size_i      (comm_q.size),
    .succ_i      (comm_q.succ),
    .pred_i      (comm_q.pred),
    .job_valid_i (flood_valid),
    .job_coll_i  (flood_coll),
    .job_cause_i (flood_cause),
    .job_origin_i(flood_origin),
    .job_ready_o (flood_ready),
    .job_spare_o (flood_spare),
    .ctrl_o      (ctrl_o),
    .ctrl_valid_o(ctrl_valid_o),
    .ctrl_ready_i(ctrl_ready_i)
  );

  // Phase planner
  assign plan_start = state_q == SchedPlanStart && !plan_busy && !failure.valid;

  kz_ar_sched_plan u_plan (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (plan_start),
    .region_base_i(plan_base_q),
    .region_end_i (plan_end_q),
    .k_i          (comm_q.size[dim]),
    .rank_i       (comm_q.rank[dim]),
    .gather_i     (cur_phase_q >= PhaseAgZ),
    .busy_o       (plan_busy),
    .done_o       (plan_done),
    .chunk_o      (plan_chunk),
    .send_total_o (plan_send_total),
    .recv_total_o (plan_recv_total),
    .send_first_o (plan_send_first),
    .next_base_o  (plan_next_base),
    .next_end_o   (plan_next_end)
  );

  assign phase_over = (send_done_q || send_done_i) && (recv_done_q || recv_done_i);

  // Records: the running collective's, or a flushed descriptor's
  always_comb begin
    compl_push   = 1'b0;
    desc_pop     = start;
    compl_record = '0;
    unique case (state_q)
      SchedFinish: begin
        compl_push         = mem_idle_i && !compl_full && !failure.valid;
        compl_record.coll  = cur_coll_q;
        compl_record.tag   = desc_q.tag;
        compl_record.cause = CauseNone;
      end
      SchedStop: begin
        compl_push         = settle_q == SettleWidth'(StopSettle) && mem_idle_i && !compl_full;
        compl_record.coll  = cur_coll_q;
        compl_record.tag   = desc_q.tag;
        compl_record.cause = cause_q;
      end
      SchedFlush: begin
        compl_push         = !desc_empty && !compl_full;
        desc_pop           = compl_push;
        compl_record.coll  = next_coll_q;
        compl_record.tag   = desc_head.tag;
        compl_record.cause = CauseFlushed;
      end
      default: ;
    endcase
  end

  // Main sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SchedIdle;
      next_coll_q   <= '0;
      cur_coll_q    <= '1;
      cur_phase_q   <= PhaseRsX;
      desc_q        <= '0;
      comm_q        <= '0;
      running_q     <= 1'b0;
      finished_q    <= '0;
      bytes_q       <= '0;
      desc_bad_q    <= 1'b0;
      in_place_q    <= 1'b0;
      src_end_q     <= '0;
      dst_end_q     <= '0;
      num_pieces_q  <= '0;
      last_len_q    <= '0;
      region_base_q <= '0;
      region_end_q  <= '0;
      saved_base_q  <= '0;
      saved_end_q   <= '0;
      plan_base_q   <= '0;
      plan_end_q    <= '0;
      phase_q       <= '0;
      send_done_q   <= 1'b0;
      recv_done_q   <= 1'b0;
      copy_done_q   <= 1'b0;
      copy_start_q  <= 1'b0;
      copy_q        <= '0;
      stop_q        <= 1'b0;
      settle_q      <= '0;
      cause_q       <= CauseNone;
      done_last_q   <= '0;
      done_prev_q   <= '0;
    end else begin
      copy_start_q <= 1'b0;

      // Communicator as it stands at the start
      if (state_q == SchedIdle) begin
        comm_q <= settings_i.comm;
      end

      // A number written just as an idle halt began is dropped
      if (coll_start_valid_i && !busy_o) begin
        next_coll_q <= coll_start_i;
        cur_coll_q  <= coll_start_i - 1'b1;
        done_last_q <= '0;
        done_prev_q <= '0;
      end

      if (failure.valid) begin
        state_q       <= SchedStop;
        phase_q.valid <= 1'b0;
        stop_q        <= 1'b1;
        settle_q      <= '0;
        cause_q       <= failure.cause;
      end else begin
        unique case (state_q)
          SchedIdle: begin
            if (halt_pending_q) begin
              state_q <= SchedFlush;
            end else if (start) begin
              desc_q      <= desc_head;
              cur_coll_q  <= next_coll_q;
              next_coll_q <= next_coll_q + 1'b1;
              cur_phase_q <= start_phase;
              running_q   <= 1'b1;
              finished_q  <= '0;
              state_q     <= SchedCheck;
            end
          end

          SchedCheck: begin
            bytes_q    <= desc_bytes;
            in_place_q <= desc_q.src == desc_q.dst;
            desc_bad_q <= desc_q.src[PieceShift-1:0] != '0 || desc_q.dst[PieceShift-1:0] != '0 ||
                desc_q.count == '0 || !(desc_q.dtype inside {TypeInt32, TypeFp32, TypeBf16}) ||
                !(desc_q.op inside {OpSum, OpMax, OpMin});
            for (int unsigned d = 0; d < NumDims; d++) begin
              if (!ring_legal(comm_q.size[d], comm_q.rank[d])) begin
                desc_bad_q <= 1'b1;
              end
            end
            src_end_q  <= EndWidth'(src_end_low);
            dst_end_q  <= EndWidth'(dst_end_low);
            state_q    <= SchedRange;
          end

          SchedRange: begin
            src_end_q[EndWidth-1:EndSplit] <= src_end_high;
            dst_end_q[EndWidth-1:EndSplit] <= dst_end_high;
            num_pieces_q <= pieces_of(bytes_q);
            last_len_q <= piece_len_t'(((bytes_q - 1'b1) & BytesWidth'(PieceBytes - 1)) + 1'b1);
            state_q <= SchedOverlap;
          end

          SchedOverlap: begin
            desc_bad_q <= desc_bad_q || overlap;
            state_q    <= SchedDecide;
          end

          SchedDecide: begin
            region_base_q <= '0;
            region_end_q  <= num_pieces_q;
            plan_base_q   <= '0;
            plan_end_q    <= num_pieces_q;
            if (phase_list != '0) begin
              state_q <= SchedPlanStart;
            end else if (in_place_q) begin
              state_q <= SchedFinish;
            end else begin
              copy_q.src        <= desc_q.src;
              copy_q.dst        <= desc_q.dst;
              copy_q.num_pieces <= num_pieces_q;
              copy_q.last_len   <= last_len_q;
              copy_start_q      <= 1'b1;
              copy_done_q       <= 1'b0;
              state_q           <= SchedCopy;
            end
          end

          // A reduce-scatter keeps its region for the all-gather of its dimension
          SchedPlanStart: begin
            if (plan_start) begin
              if (cur_phase_q < PhaseAgZ) begin
                saved_base_q[dim] <= plan_base_q;
                saved_end_q[dim]  <= plan_end_q;
              end
              state_q <= SchedPlan;
            end
          end

          SchedPlan: begin
            if (plan_done) begin
              phase_q.valid       <= 1'b1;
              phase_q.coll        <= cur_coll_q;
              phase_q.phase       <= cur_phase_q;
              phase_q.gather      <= cur_phase_q >= PhaseAgZ;
              phase_q.first_rs    <= cur_phase_q == first_phase;
              phase_q.last        <= !next_exists;
              phase_q.k           <= comm_q.size[dim];
              phase_q.rank        <= comm_q.rank[dim];
              phase_q.succ        <= comm_q.succ[dim];
              phase_q.pred        <= comm_q.pred[dim];
              phase_q.region_base <= plan_base_q;
              phase_q.region_end  <= plan_end_q;
              phase_q.chunk       <= plan_chunk;
              phase_q.num_pieces  <= num_pieces_q;
              phase_q.last_len    <= last_len_q;
              phase_q.send_total  <= plan_send_total;
              phase_q.recv_total  <= plan_recv_total;
              phase_q.send_first  <= plan_send_first;
              phase_q.src         <= desc_q.src;
              phase_q.dst         <= desc_q.dst;
              phase_q.dtype       <= desc_q.dtype;
              phase_q.op          <= desc_q.op;
              if (cur_phase_q < PhaseAgZ) begin
                region_base_q <= plan_next_base;
                region_end_q  <= plan_next_end;
              end
              send_done_q <= 1'b0;
              recv_done_q <= 1'b0;
              state_q     <= SchedOpen;
            end
          end

          SchedOpen: begin
            send_done_q <= send_done_q || send_done_i;
            recv_done_q <= recv_done_q || recv_done_i;
            if (phase_over) begin
              phase_q.valid           <= 1'b0;
              finished_q[cur_phase_q] <= 1'b1;
              if (next_exists) begin
                cur_phase_q <= next_phase;
                if (next_phase < PhaseAgZ) begin
                  plan_base_q <= region_base_q;
                  plan_end_q  <= region_end_q;
                end else begin
                  plan_base_q <= saved_base_q[phase_dim(next_phase)];
                  plan_end_q  <= saved_end_q[phase_dim(next_phase)];
                end
                state_q <= SchedPlanStart;
              end else begin
                state_q <= SchedFinish;
              end
            end
          end

          SchedCopy: begin
            if (copy_done_i || copy_done_q) begin
              state_q <= SchedFinish;
            end
            copy_done_q <= copy_done_q || copy_done_i;
          end

          SchedFinish: begin
            if (compl_push) begin
              running_q   <= 1'b0;
              done_prev_q <= done_last_q;
              done_last_q <= '{valid: 1'b1, coll: cur_coll_q, phase: cur_phase_q};
              state_q     <= SchedIdle;
            end
          end

          // Units get a few cycles to see stop before memory idle counts
          SchedStop: begin
            if (settle_q != SettleWidth'(StopSettle)) begin
              settle_q <= settle_q + 1'b1;
            end
            if (compl_push) begin
              stop_q    <= 1'b0;
              running_q <= 1'b0;
              state_q   <= SchedFlush;
            end
          end

          SchedFlush: begin
            if (compl_push) begin
              next_coll_q <= next_coll_q + 1'b1;
            end else if (desc_empty) begin
              state_q <= SchedHalted;
            end
          end

          SchedHalted: begin
            if (!desc_empty) begin
              state_q <= SchedFlush;
            end else if (halt_cleared) begin
              state_q <= SchedIdle;
            end
          end

          default: state_q <= SchedIdle;
        endcase
      end
    end
  end

  // Halt, first error and abort relay memory
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halting_q      <= 1'b0;
      halt_pending_q <= 1'b0;
      halt_coll_q    <= '0;
      halt_cause_q   <= CauseNone;
      err_q          <= '0;
      relay_valid_q  <= '0;
      relay_coll_q   <= '0;
    end else begin
      if (failure.valid) begin
        halting_q    <= 1'b1;
        halt_coll_q  <= failure.coll;
        halt_cause_q <= failure.cause;
        if (!err_q.valid) begin
          err_q <= '{
              valid: 1'b1,
              coll: failure.coll,
              phase: cur_phase_q,
              step: failure.step,
              cause: failure.cause,
              remote_cause: failure.remote_cause,
              peer: failure.peer,
              origin: failure.origin
          };
        end
      end else if (halt_request) begin
        halting_q      <= 1'b1;
        halt_pending_q <= 1'b1;
        halt_coll_q    <= abort_live ? abort_in_i.coll : next_coll_q;
        halt_cause_q   <= abort_live ? CauseAbortPkt : CauseFirmware;
        if (!err_q.valid) begin
          err_q <= '{
              valid: 1'b1,
              coll: abort_live ? abort_in_i.coll : next_coll_q,
              phase: running_q ? cur_phase_q : PhaseRsX,
              step: running_q ? step_i : '0,
              cause: abort_live ? CauseAbortPkt : CauseFirmware,
              remote_cause: abort_live ? abort_in_i.cause : CauseNone,
              peer: abort_live ? abort_in_i.src : '0,
              origin: abort_live ? abort_in_i.origin : comm_q.self
          };
        end
      end else if (halt_cleared) begin
        halting_q      <= 1'b0;
        halt_pending_q <= 1'b0;
        err_q.valid    <= 1'b0;
        relay_valid_q  <= '0;
      end else if (state_q == SchedFlush) begin
        halt_pending_q <= 1'b0;
      end

      foreach (relay_free[i]) begin
        if (remember && relay_free[i]) begin
          relay_valid_q[i] <= 1'b1;
          relay_coll_q[i]  <= remember_coll;
        end
      end
    end
  end

  // Classification outputs
  assign recv_all_done = state_q inside {SchedCopy, SchedFinish} ||
      state_q == SchedOpen && phase_q.last && recv_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q      <= '0;
      next_first_q <= '0;
      irq_events_q <= '0;
      relayed_q    <= 1'b0;
    end else begin
      early_q.coll <= cur_coll_q;
      if (state_q == SchedOpen) begin
        early_q.valid <= next_exists;
        early_q.phase <= next_phase;
      end else begin
        early_q.valid <= state_q inside {SchedCheck, SchedRange, SchedOverlap, SchedDecide,
                                         SchedPlanStart, SchedPlan} && cur_phase_q != PhaseCopy;
        early_q.phase <= cur_phase_q;
      end

      next_first_q.valid <= settings_i.enable && !halting_q && !desc_empty &&
          (!running_q || recv_all_done);
      next_first_q.coll <= next_coll_q;
      next_first_q.phase <= start_phase;

      irq_events_q[IrqCompl] <= compl_push;
      irq_events_q[IrqHalted] <= state_q == SchedFlush && !compl_push && desc_empty;
      irq_events_q[IrqAbort] <= abort_live;
      relayed_q <= relay;
    end
  end

  // Outputs
  assign phase_o = phase_q;
  assign stop_o = stop_q;
  assign copy_o = copy_q;
  assign copy_start_o = copy_start_q;

  assign enabled_o = settings_i.enable;
  assign running_o = running_q;
  assign halted_o = halting_q && !running_q;
  assign halt_coll_o = halt_coll_q;
  assign halt_cause_o = halt_cause_q;
  assign cur_o = '{valid: running_q, coll: cur_coll_q, phase: cur_phase_q};
  assign finished_o = finished_q;
  assign early_o = early_q;
  assign next_coll_o = next_coll_q;
  assign next_first_o = next_first_q;
  assign done_last_o = done_last_q;
  assign done_prev_o = '{
          valid: done_prev_q.valid && !running_q,
          coll: done_prev_q.coll,
          phase: done_prev_q.phase
      };
  assign answer_o = '{
          valid: settings_i.enable && !halted_o,
          coll: cur_coll_q,
          phase: cur_phase_q
      };

  assign busy_o = !(state_q inside {SchedIdle, SchedHalted}) || !desc_empty;
  assign queue_count_o = desc_count;
  assign status_coll_o = running_q ? cur_coll_q : next_coll_q;
  assign status_phase_o = cur_phase_q;

  assign err_valid_o = err_q.valid;
  assign err_coll_o = err_q.coll;
  assign err_phase_o = err_q.phase;
  assign err_step_o = err_q.step;
  assign err_cause_o = err_q.cause;
  assign err_remote_cause_o = err_q.remote_cause;
  assign err_peer_o = err_q.peer;
  assign err_origin_o = err_q.origin;
  assign irq_events_o = irq_events_q;
  assign ev_abort_relayed_o = relayed_q;

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  a_push_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_i |-> !desc_full);
  a_pop_when_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    compl_pop_i |-> compl_valid_o);
  a_queue_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(desc_count) <= int'(Cfg.DescDepth));
  a_compl_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(compl_count_o) <= int'(Cfg.ComplDepth));
  a_compl_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    compl_push |-> !compl_full);
  a_phase_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_o.valid |=> !phase_o.valid || $stable(phase_o));
  a_phase_gap : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(phase_o.valid) |=> !phase_o.valid);
  a_phase_running : assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_o.valid |-> running_o && !stop_o && phase_o.coll == cur_o.coll);
  a_halt_cleared_by_firmware : assert property (@(posedge clk_i) disable iff (!rst_ni)
    halting_q && !halt_clear_i |=> halting_q);
  a_halt_clear_when_flushed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    halting_q && !halt_cleared |=> halting_q);
  a_halt_refuses : assert property (@(posedge clk_i) disable iff (!rst_ni)
    halting_q |-> !desc_ready_o);
  a_no_start_when_halted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> !halting_q && !compl_full);
  a_ctrl_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_valid_o && !ctrl_ready_i |=> ctrl_valid_o && $stable(ctrl_o));
  a_stop_until_record : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stop_o |-> state_q == SchedStop && running_o);
  a_copy_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy_start_o |-> state_q == SchedCopy);
  a_done_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SchedFinish && compl_push |-> mem_idle_i);
  a_plan_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    plan_start |-> !plan_busy);
  a_flood_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    own_flood |-> flood_ready);
  a_relay_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    relay |-> $onehot(relay_free) && relay_seen == '0);
  a_relay_memory_packed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (relay_valid_q & (relay_valid_q + 1'b1)) == '0);
  a_relay_memory_cleared : assert property (@(posedge clk_i) disable iff (!rst_ni)
    halt_cleared |=> relay_valid_q == RelayEntries'($past(remember)));
  a_start_latches_comm : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |=> comm_q == $past(settings_i.comm) && cur_phase_q == first_phase);
`endif
  // verilog_format: on

endmodule
