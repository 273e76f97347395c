// Combine path: in-order reduction of the open phase, result writes and forwarding
//
// A walker steps through the phase's receive order and, in reduce-scatter,
// reads the operand of every piece up to OperandSlots pieces ahead of the one
// being combined. The piece at the head goes as soon as its packet is stored
// and its operand is in: its flits stream from the receive buffer and the
// operand buffer through the reduction unit into a short result queue, which
// feeds the write beats and, for results the transmitter will send on, its
// forward queue. Credits on the result queue keep the reduction unit, which
// cannot stall, from ever overrunning it.
module kz_ar_combine
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter  kz_ar_cfg_t  Cfg          = KzArDefaultCfg,
  parameter  type         rd_req_t     = kz_ar_rd_req_t,
  parameter  type         rd_data_t    = kz_ar_rd_data_t,
  parameter  type         wr_req_t     = kz_ar_wr_req_t,
  parameter  type         wr_data_t    = kz_ar_wr_data_t,
  localparam int unsigned SlotWidth    = $clog2(Cfg.RecvSlots),
  localparam int unsigned BufAddrWidth = SlotWidth + FlitIdxWidth
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // Only the stream's own fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  kz_ar_phase_t                    phase_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                            start_i,
  input  logic                            stop_i,
  // Receive buffer
  input  logic                            head_stored_i,
  input  logic         [   SlotWidth-1:0] head_slot_i,
  output logic                            consume_o,
  output logic                            buf_re_o,
  output logic         [BufAddrWidth-1:0] buf_raddr_o,
  input  logic         [   DataWidth-1:0] buf_rdata_i,
  // Scheduler
  output step_t                           step_o,
  output logic                            recv_done_o,
  // Transmitter
  output kz_ar_flit_t                     fwd_o,
  output seq_t                            fwd_seq_o,
  output logic                            fwd_valid_o,
  input  logic                            fwd_ready_i,
  input  logic                            fwd_room_i,
  output seq_t                            produced_o,
  // Memory master
  output rd_req_t                         rd_req_o,
  output logic                            rd_req_valid_o,
  input  logic                            rd_req_ready_i,
  // Error beats are reported by the memory master itself
  /* verilator lint_off UNUSEDSIGNAL */
  input  rd_data_t                        rd_data_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                            rd_data_valid_i,
  output logic                            rd_data_ready_o,
  output wr_req_t                         wr_req_o,
  output logic                            wr_req_valid_o,
  input  logic                            wr_req_ready_i,
  output wr_data_t                        wr_data_o,
  output logic                            wr_data_valid_o,
  input  logic                            wr_data_ready_i,
  input  logic                            wr_done_i
);

  localparam int unsigned Operands = Cfg.OperandSlots;
  localparam int unsigned OperandWidth = $clog2(Operands);
  localparam int unsigned OperandWords = Operands * BeatsPerPiece;
  localparam int unsigned OperandAddrWidth = $clog2(OperandWords);
  localparam int unsigned BeatWidth = $clog2(BeatsPerPiece);
  // Issue to pop of one flit takes ReduceLatency + 3 cycles, and one more entry
  // keeps the credit loop at a flit per cycle
  localparam int unsigned ResultDepth = ReduceLatency + 4;
  localparam int unsigned ResultPtrWidth = $clog2(ResultDepth);
  localparam int unsigned CreditCountWidth = $clog2(ResultDepth + 1);

  typedef logic [OperandWidth-1:0] operand_t;
  typedef logic [OperandWidth:0] pending_t;
  typedef logic [FlitIdxWidth-1:0] flit_idx_t;
  typedef logic [FlitIdxWidth:0] flits_t;
  typedef logic [ResultPtrWidth-1:0] result_ptr_t;
  typedef logic [CreditCountWidth-1:0] credit_t;

  if (Operands != (1 << OperandWidth) || OperandWidth != $bits(mem_tag_t)) begin : g_bad_operands
    $error("kz_ar_combine: operand slots must be a power of two and fill the memory tag");
  end

  // The walker's chunk offset takes four index bits, and its register chain
  // settles within the four scale cycles and the low and high states
  if (RankWidth != 4) begin : g_bad_rank
    $error("kz_ar_combine: the chunk offset is built for a four-bit chunk index");
  end

  function automatic result_ptr_t next_ptr(input result_ptr_t ptr);
    return (ptr == result_ptr_t'(ResultDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  typedef enum logic [2:0] {
    WalkIdle,
    WalkScale,
    WalkLow,
    WalkHigh,
    WalkClip,
    WalkPieces,
    WalkDone
  } walk_e;

  typedef struct packed {
    piece_t     piece;
    addr_low_t  addr_low;
    piece_len_t len;
    step_t      step;
  } job_t;

  typedef struct packed {
    piece_t     piece;
    addr_low_t  addr_low;
    piece_len_t len;
    operand_t   tag;
  } read_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic                 first;
    logic                 last;
    logic                 eligible;
    seq_t                 seq;
  } result_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic eligible;
    seq_t seq;
  } side_t;

  // Phase constants
  logic        started_q;
  piece_t      last_piece_q;
  piece_base_t read_base_q;
  piece_base_t write_base_q;
  seq_t        forward_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q       <= 1'b0;
      last_piece_q    <= '0;
      read_base_q     <= '0;
      write_base_q    <= '0;
      forward_limit_q <= '0;
    end else begin
      if (stop_i || !phase_i.valid) begin
        started_q <= 1'b0;
      end else if (start_i) begin
        started_q <= 1'b1;
      end
      if (start_i) begin
        last_piece_q <= phase_i.num_pieces - 1'b1;
        read_base_q <= piece_base(phase_i.first_rs ? phase_i.src : phase_i.dst);
        write_base_q <= piece_base(phase_i.dst);
        forward_limit_q <= phase_i.send_total > phase_i.send_first ?
            phase_i.send_total - phase_i.send_first : '0;
      end
    end
  end

  // Receive order walker. The chunk offset j * chunk, the range and its clip
  // are formed in registers that load in every cycle from the chunk index,
  // which holds still from the start of a step to its pieces. The walk waits
  // in its scale, low and high states until they have settled. Adders whose
  // results are taken only in some states would be shared by synthesis, with
  // the state decode in front of one long ripple.
  walk_e            walk_q;
  step_t            step_q;
  rank_t            chunk_index_q;
  logic       [1:0] scale_bit_q;
  piece_t           partial_low_q;
  piece_t           partial_high_q;
  piece_t           scaled_q;
  piece_t           low_q;
  piece_t           bound_q;
  logic             empty_q;
  logic             over_q;
  piece_t           high_q;
  piece_t           piece_q;
  seq_t             emit_seq_q;
  seq_t             pop_seq_q;
  pending_t         pending_q;
  logic             read_valid_q;
  read_t            read_q;
  logic             rd_valid_q;
  rd_req_t          rd_req_q;
  logic             rd_req_free;

  logic             emit;
  logic             pop;
  operand_t         emit_index;
  operand_t         pop_index;
  piece_len_t       emit_len;
  rank_t            first_chunk;
  rank_t            next_chunk;

  assign emit_index = operand_t'(emit_seq_q);
  assign pop_index = operand_t'(pop_seq_q);
  assign emit_len = piece_q == last_piece_q ? phase_i.last_len : piece_len_t'(PieceBytes);
  assign emit = walk_q == WalkPieces && piece_q != high_q && emit_seq_q != phase_i.recv_total &&
      pending_q != pending_t'(Operands) && (phase_i.gather || !read_valid_q || rd_req_free) &&
      !stop_i;

  always_comb begin
    if (phase_i.gather) begin
      first_chunk = phase_i.rank;
    end else begin
      first_chunk = phase_i.rank == '0 ? rank_t'(phase_i.k - 1'b1) : phase_i.rank - 1'b1;
    end
    next_chunk = chunk_index_q == '0 ? rank_t'(phase_i.k - 1'b1) : chunk_index_q - 1'b1;
  end

  always_ff @(posedge clk_i) begin
    partial_low_q  <= (chunk_index_q[0] ? phase_i.chunk : '0) +
        (chunk_index_q[1] ? phase_i.chunk << 1 : '0);
    partial_high_q <= (chunk_index_q[2] ? phase_i.chunk << 2 : '0) +
        (chunk_index_q[3] ? phase_i.chunk << 3 : '0);
    scaled_q       <= partial_low_q + partial_high_q;
    low_q          <= phase_i.region_base + scaled_q;
    bound_q        <= low_q + phase_i.chunk;
    empty_q        <= low_q >= phase_i.region_end;
    over_q         <= bound_q > phase_i.region_end;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q        <= WalkIdle;
      step_q        <= '0;
      chunk_index_q <= '0;
      scale_bit_q   <= '0;
      high_q        <= '0;
      piece_q       <= '0;
      emit_seq_q    <= '0;
    end else if (stop_i) begin
      walk_q <= WalkIdle;
    end else if (start_i) begin
      step_q        <= '0;
      chunk_index_q <= first_chunk;
      scale_bit_q   <= 2'(RankWidth - 1);
      emit_seq_q    <= '0;
      if (phase_i.k <= ring_t'(1) || phase_i.recv_total == '0) begin
        walk_q <= WalkDone;
      end else begin
        walk_q <= WalkScale;
      end
    end else begin
      unique case (walk_q)
        WalkScale: begin
          if (scale_bit_q == '0) begin
            walk_q <= WalkLow;
          end
          scale_bit_q <= scale_bit_q - 1'b1;
        end
        WalkLow: begin
          walk_q <= WalkHigh;
        end
        WalkHigh: begin
          walk_q <= WalkClip;
        end
        WalkClip: begin
          if (empty_q) begin
            high_q <= low_q;
          end else if (over_q) begin
            high_q <= phase_i.region_end;
          end else begin
            high_q <= bound_q;
          end
          piece_q <= low_q;
          walk_q  <= WalkPieces;
        end
        WalkPieces: begin
          if (emit) begin
            piece_q    <= piece_q + 1'b1;
            emit_seq_q <= emit_seq_q + 1'b1;
          end else if (piece_q == high_q) begin
            if (32'(step_q) + 2 >= 32'(phase_i.k)) begin
              walk_q <= WalkDone;
            end else begin
              step_q        <= step_q + 1'b1;
              chunk_index_q <= next_chunk;
              scale_bit_q   <= 2'(RankWidth - 1);
              walk_q        <= WalkScale;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Operand reads and the job table, one entry per operand slot
  job_t [ Operands-1:0] job_q;
  logic [ Operands-1:0] operand_in_q;
  logic [BeatWidth-1:0] read_beat_q;
  logic                 operand_we;

  assign operand_we = rd_data_valid_i && !stop_i;
  assign rd_data_ready_o = 1'b1;

  always_ff @(posedge clk_i) begin
    if (emit) begin
      job_q[emit_index] <= '{
          piece: piece_q,
          addr_low: piece_addr_low(write_base_q, piece_q),
          len: emit_len,
          step: step_q
      };
    end
  end

  // Read request of the piece, its address finished a cycle later
  assign rd_req_free = !rd_valid_q || rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_q       <= '0;
      rd_valid_q   <= 1'b0;
      rd_req_q     <= '0;
      operand_in_q <= '0;
      read_beat_q  <= '0;
      pending_q    <= '0;
      pop_seq_q    <= '0;
    end else if (stop_i) begin
      read_valid_q <= 1'b0;
      rd_valid_q   <= 1'b0;
      operand_in_q <= '0;
      read_beat_q  <= '0;
      pending_q    <= '0;
      pop_seq_q    <= '0;
    end else begin
      if (emit && !phase_i.gather) begin
        read_valid_q    <= 1'b1;
        read_q.piece    <= piece_q;
        read_q.addr_low <= piece_addr_low(read_base_q, piece_q);
        read_q.len      <= emit_len;
        read_q.tag      <= emit_index;
      end else if (rd_req_free) begin
        read_valid_q <= 1'b0;
      end
      if (read_valid_q && rd_req_free) begin
        rd_valid_q    <= 1'b1;
        rd_req_q.addr <= piece_addr(read_base_q, read_q.piece, read_q.addr_low);
        rd_req_q.len  <= read_q.len;
        rd_req_q.tag  <= read_q.tag;
      end else if (rd_req_ready_i) begin
        rd_valid_q <= 1'b0;
      end

      if (operand_we) begin
        read_beat_q <= rd_data_i.last ? '0 : read_beat_q + 1'b1;
      end
      if (pop) begin
        operand_in_q[pop_index] <= 1'b0;
      end
      if (operand_we && rd_data_i.last) begin
        operand_in_q[rd_data_i.tag] <= 1'b1;
      end
      if (emit && phase_i.gather) begin
        operand_in_q[emit_index] <= 1'b1;
      end

      if (emit && !pop) begin
        pending_q <= pending_q + 1'b1;
      end else if (pop && !emit) begin
        pending_q <= pending_q - 1'b1;
      end
      if (pop) begin
        pop_seq_q <= pop_seq_q + 1'b1;
      end

      if (start_i) begin
        operand_in_q <= '0;
        pending_q    <= '0;
        pop_seq_q    <= '0;
      end
    end
  end

  assign rd_req_o = rd_req_q;
  assign rd_req_valid_o = rd_valid_q;

  // Flit issue
  job_t       head_job;
  flits_t     head_flits;
  flit_idx_t  flit_q;
  logic       active_q;
  logic       last_flit;
  logic       piece_ready;
  logic       issue;
  credit_t    credit_q;
  logic       credit_ok;
  logic       stage_valid_q;
  piece_t     stage_piece_q;
  addr_low_t  stage_low_q;
  piece_len_t stage_len_q;
  logic       stage_free;
  logic       wr_req_valid_q;
  wr_req_t    wr_req_q;
  logic       wr_req_free;

  assign head_job = job_q[pop_index];
  assign head_flits = body_flits(head_job.len);
  assign last_flit = flits_t'(flit_q) + 1'b1 == head_flits;
  assign credit_ok = credit_q != credit_t'(ResultDepth);
  assign wr_req_free = !wr_req_valid_q || wr_req_ready_i;
  assign stage_free = !stage_valid_q || wr_req_free;
  assign piece_ready = started_q && pending_q != '0 && head_stored_i && operand_in_q[pop_index] &&
      stage_free;
  assign issue = !stop_i && credit_ok && (active_q || piece_ready);
  assign pop = issue && last_flit;

  assign consume_o = pop;
  assign buf_re_o = issue;
  assign buf_raddr_o = {head_slot_i, flit_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_q         <= '0;
      active_q       <= 1'b0;
      stage_valid_q  <= 1'b0;
      stage_piece_q  <= '0;
      stage_low_q    <= '0;
      stage_len_q    <= '0;
      wr_req_valid_q <= 1'b0;
      wr_req_q       <= '0;
    end else if (stop_i) begin
      flit_q         <= '0;
      active_q       <= 1'b0;
      stage_valid_q  <= 1'b0;
      wr_req_valid_q <= 1'b0;
    end else begin
      if (issue) begin
        flit_q   <= last_flit ? '0 : flit_q + 1'b1;
        active_q <= !last_flit;
      end

      // Write request of the piece, its address finished a cycle later
      if (issue && !active_q) begin
        stage_valid_q <= 1'b1;
        stage_piece_q <= head_job.piece;
        stage_low_q   <= head_job.addr_low;
        stage_len_q   <= head_job.len;
      end else if (wr_req_free) begin
        stage_valid_q <= 1'b0;
      end
      if (stage_valid_q && wr_req_free) begin
        wr_req_valid_q <= 1'b1;
        wr_req_q.addr  <= piece_addr(write_base_q, stage_piece_q, stage_low_q);
        wr_req_q.len   <= stage_len_q;
      end else if (wr_req_ready_i) begin
        wr_req_valid_q <= 1'b0;
      end
    end
  end

  assign wr_req_o = wr_req_q;
  assign wr_req_valid_o = wr_req_valid_q;

  // Operand buffer
  logic [OperandAddrWidth-1:0] operand_waddr;
  logic [OperandAddrWidth-1:0] operand_raddr;
  logic [    AxiDataWidth-1:0] operand_rdata;

  assign operand_waddr = {rd_data_i.tag, read_beat_q};
  assign operand_raddr = {pop_index, flit_q[FlitIdxWidth-1:FlitIdxWidth-BeatWidth]};

  kz_ram_1r1w #(
    .Words(OperandWords),
    .Width(AxiDataWidth)
  ) u_operands (
    .clk_i  (clk_i),
    .we_i   (operand_we),
    .waddr_i(operand_waddr),
    .wdata_i(rd_data_i.data),
    .re_i   (issue && !phase_i.gather),
    .raddr_i(operand_raddr),
    .rdata_o(operand_rdata)
  );

  // Reduction. Flit tags wait in a queue beside the reduction unit and leave
  // with its valid_o, so the queue does not depend on the unit's latency. A stop
  // marks the tags dead instead of emptying the queue, because the unit still
  // returns the flits it holds.
  side_t                         issued_q;
  logic                          half_q;
  logic        [  DataWidth-1:0] operand_flit;
  logic                          reduce_valid;
  logic        [  DataWidth-1:0] reduce_result;
  side_t       [ResultDepth-1:0] side_q;
  result_ptr_t                   side_wr_q;
  result_ptr_t                   side_rd_q;
  side_t                         side_head;

  assign operand_flit = phase_i.gather ? '0 :
      half_q ? operand_rdata[AxiDataWidth-1:DataWidth] : operand_rdata[DataWidth-1:0];
  assign side_head = side_q[side_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q  <= '0;
      half_q    <= 1'b0;
      side_q    <= '0;
      side_wr_q <= '0;
      side_rd_q <= '0;
    end else begin
      issued_q <= '{
          valid: issue,
          first: !active_q,
          last: last_flit,
          eligible: pop_seq_q < forward_limit_q,
          seq: pop_seq_q
      };
      half_q <= flit_q[0];
      if (issued_q.valid) begin
        side_q[side_wr_q] <= issued_q;
        side_wr_q <= next_ptr(side_wr_q);
      end
      if (reduce_valid) begin
        side_rd_q <= next_ptr(side_rd_q);
      end
      if (stop_i) begin
        for (int i = 0; i < ResultDepth; i++) begin
          side_q[i].valid <= 1'b0;
        end
      end
    end
  end

  kz_ar_reduce #(
    .Cfg(Cfg)
  ) u_reduce (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (issued_q.valid),
    .dtype_i (phase_i.dtype),
    .op_i    (phase_i.op),
    .pass_i  (phase_i.gather),
    .a_i     (buf_rdata_i),
    .b_i     (operand_flit),
    .valid_o (reduce_valid),
    .result_o(reduce_result)
  );

  // Result queue
  result_t     [ResultDepth-1:0] result_q;
  result_ptr_t                   result_wr_q;
  result_ptr_t                   result_rd_q;
  credit_t                       result_count_q;
  logic                          result_push;
  result_t                       result_head;
  logic                          result_valid;

  assign result_push  = reduce_valid && side_head.valid && !stop_i;
  assign result_head  = result_q[result_rd_q];
  assign result_valid = result_count_q != '0;

  always_ff @(posedge clk_i) begin
    if (result_push) begin
      result_q[result_wr_q] <= '{
          data: reduce_result,
          first: side_head.first,
          last: side_head.last,
          eligible: side_head.eligible,
          seq: side_head.seq
      };
    end
  end

  // Write beats and forwarding. A result leaves the queue once both the write
  // path and, if it is forwarded, the transmitter have taken it. Whether a
  // piece is forwarded is decided when its first flit reaches the head of the
  // queue, because the transmitter's room only counts what it was handed.
  logic                     result_pop;
  logic                     head_forward;
  logic                     fwd_decided_q;
  logic                     fwd_piece_q;
  logic                     beat_half_q;
  logic     [DataWidth-1:0] beat_low_q;
  logic                     wr_taken_q;
  logic                     fwd_sent_q;
  logic                     wr_out_valid_q;
  wr_data_t                 wr_out_q;
  logic                     beat_full;
  logic                     wr_out_free;
  logic                     wr_take;
  logic                     fwd_take;

  assign beat_full = beat_half_q || result_head.last;
  assign wr_out_free = !wr_out_valid_q || wr_data_ready_i;
  assign wr_take = result_valid && !wr_taken_q && (!beat_full || wr_out_free);
  assign head_forward = result_head.first && !fwd_decided_q ?
      result_head.eligible && fwd_room_i : fwd_piece_q;
  assign fwd_valid_o = result_valid && head_forward && !fwd_sent_q;
  assign fwd_take = fwd_valid_o && fwd_ready_i;
  assign result_pop = result_valid && (wr_taken_q || wr_take) &&
      (!head_forward || fwd_sent_q || fwd_take);

  assign fwd_o = '{data: result_head.data, last: result_head.last};
  assign fwd_seq_o = result_head.seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_wr_q    <= '0;
      result_rd_q    <= '0;
      result_count_q <= '0;
      credit_q       <= '0;
      beat_half_q    <= 1'b0;
      beat_low_q     <= '0;
      wr_taken_q     <= 1'b0;
      fwd_sent_q     <= 1'b0;
      fwd_decided_q  <= 1'b0;
      fwd_piece_q    <= 1'b0;
      wr_out_valid_q <= 1'b0;
      wr_out_q       <= '0;
    end else if (stop_i) begin
      result_wr_q    <= '0;
      result_rd_q    <= '0;
      result_count_q <= '0;
      credit_q       <= '0;
      beat_half_q    <= 1'b0;
      wr_taken_q     <= 1'b0;
      fwd_sent_q     <= 1'b0;
      fwd_decided_q  <= 1'b0;
      wr_out_valid_q <= 1'b0;
    end else begin
      if (result_push) begin
        result_wr_q <= next_ptr(result_wr_q);
      end
      if (result_pop) begin
        result_rd_q <= next_ptr(result_rd_q);
      end
      if (result_push && !result_pop) begin
        result_count_q <= result_count_q + 1'b1;
      end else if (result_pop && !result_push) begin
        result_count_q <= result_count_q - 1'b1;
      end
      if (issue && !result_pop) begin
        credit_q <= credit_q + 1'b1;
      end else if (result_pop && !issue) begin
        credit_q <= credit_q - 1'b1;
      end

      if (result_valid && result_head.first && !fwd_decided_q) begin
        fwd_piece_q <= head_forward;
      end
      if (result_pop) begin
        wr_taken_q    <= 1'b0;
        fwd_sent_q    <= 1'b0;
        fwd_decided_q <= 1'b0;
      end else begin
        fwd_decided_q <= fwd_decided_q || (result_valid && result_head.first);
        wr_taken_q <= wr_taken_q || wr_take;
        fwd_sent_q <= fwd_sent_q || fwd_take;
      end

      if (wr_take && beat_full) begin
        wr_out_valid_q <= 1'b1;
        wr_out_q.data  <= beat_half_q ? {result_head.data, beat_low_q} :
            {{(AxiDataWidth - DataWidth) {1'b0}}, result_head.data};
        wr_out_q.last <= result_head.last;
        beat_half_q <= 1'b0;
      end else begin
        if (wr_data_ready_i) begin
          wr_out_valid_q <= 1'b0;
        end
        if (wr_take) begin
          beat_low_q  <= result_head.data;
          beat_half_q <= 1'b1;
        end
      end
    end
  end

  assign wr_data_o = wr_out_q;
  assign wr_data_valid_o = wr_out_valid_q;

  // Progress of the phase. A piece counts as produced for the transmitter's
  // read-back only once its write is requested and its forward decision is
  // made. Counting the write request alone let the transmitter read back a
  // piece a few cycles before it entered the forward queue.
  seq_t  requested_q;
  seq_t  decided_q;
  seq_t  produced;
  seq_t  written_q;
  logic  recv_done_q;
  step_t step_out_q;
  logic  fwd_decide;

  assign fwd_decide = result_valid && result_head.first && !fwd_decided_q;
  assign produced = requested_q < decided_q ? requested_q : decided_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= '0;
      decided_q   <= '0;
      written_q   <= '0;
      recv_done_q <= 1'b0;
      step_out_q  <= '0;
    end else begin
      if (!phase_i.valid || start_i || stop_i) begin
        requested_q <= '0;
        decided_q   <= '0;
        written_q   <= '0;
      end else begin
        if (wr_req_valid_q && wr_req_ready_i) begin
          requested_q <= requested_q + 1'b1;
        end
        if (fwd_decide) begin
          decided_q <= decided_q + 1'b1;
        end
        if (wr_done_i) begin
          written_q <= written_q + 1'b1;
        end
      end
      recv_done_q <= started_q && phase_i.valid && !stop_i && written_q == phase_i.recv_total;
      step_out_q  <= pending_q != '0 ? head_job.step : step_q;
    end
  end

  assign produced_o = produced;
  assign recv_done_o = recv_done_q && phase_i.valid;
  assign step_o = step_out_q;

  // Assertions
`ifndef SYNTHESIS
  seq_t    popped_q;
  credit_t in_reduce_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reduce_q <= '0;
    end else begin
      in_reduce_q <= in_reduce_q + credit_t'(issued_q.valid) - credit_t'(reduce_valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q <= '0;
    end else if (start_i || stop_i) begin
      popped_q <= '0;
    end else if (pop) begin
      popped_q <= popped_q + 1'b1;
    end
  end

  // verilog_format: off
  // A stop withdraws every request at the end of its first cycle
  a_rd_req_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i && !stop_i |=>
    stop_i || rd_req_valid_o && $stable(rd_req_o));
  a_wr_req_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i && !stop_i |=>
    stop_i || wr_req_valid_o && $stable(wr_req_o));
  a_wr_data_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_data_valid_o && !wr_data_ready_i && !stop_i |=>
    stop_i || wr_data_valid_o && $stable(wr_data_o));
  a_fwd_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_valid_o && !fwd_ready_i && !stop_i |=>
    stop_i || fwd_valid_o && $stable(fwd_o) && $stable(fwd_seq_o));
  a_issue_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> head_stored_i && operand_in_q[pop_index]);
  a_pop_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_seq_q == popped_q);
  a_pending_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(pending_q) <= Operands);
  a_pending_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_q != WalkIdle |-> emit_seq_q - pop_seq_q == seq_t'(pending_q));
  a_result_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_push |-> result_count_q != credit_t'(ResultDepth) || result_pop);
  a_credit_cover : assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_count_q <= credit_q);
  a_side_tagged : assert property (@(posedge clk_i) disable iff (!rst_ni)
    reduce_valid |-> in_reduce_q != '0);
  a_side_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(in_reduce_q) <= ResultDepth);
  a_read_has_slot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_data_valid_i && !stop_i |-> !operand_in_q[rd_data_i.tag]);
  a_written_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_i.valid && !stop_i |-> written_q <= produced);
  // verilog_format: on
`endif

endmodule
