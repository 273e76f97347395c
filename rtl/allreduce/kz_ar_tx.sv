// All-reduce engine transmitter: the send stream of the current phase and the control packets
//
// The walker offers the pieces of the phase in send order, and the window
// numbers them and lets a window of them out unacknowledged. Each new packet or
// resend is issued in two stages: the first picks it and its data source
// (memory for step 0 and resends, otherwise the forward queue when its head
// holds the piece, else a read-back of the produced piece) and adds the low half
// of its read address, the second takes the read-buffer slot, adds the rest of
// the address, sends the read and queues the packet for the output.
// Issue runs up to a window ahead of the sends, so reads hide their latency.
module kz_ar_tx
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter kz_ar_cfg_t Cfg       = KzArDefaultCfg,
  parameter type        rd_req_t  = kz_ar_rd_req_t,
  parameter type        rd_data_t = kz_ar_rd_data_t
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  kz_ar_phase_t  phase_i,
  input  logic          stop_i,
  input  time_t         retx_time_i,
  input  limit_t        retry_limit_i,
  output logic          send_done_o,
  output step_t         step_o,
  output kz_ar_error_t  error_o,
  input  kz_ar_ctrl_t   sched_ctrl_i,
  input  logic          sched_ctrl_valid_i,
  output logic          sched_ctrl_ready_o,
  input  kz_ar_reply_t  reply_i,
  input  kz_ar_ctrl_t   rx_ctrl_i,
  input  logic          rx_ctrl_valid_i,
  output logic          rx_ctrl_ready_o,
  input  kz_ar_flit_t   fwd_i,
  input  seq_t          fwd_seq_i,
  input  logic          fwd_valid_i,
  output logic          fwd_ready_o,
  output logic          fwd_room_o,
  input  seq_t          produced_i,
  output rd_req_t       rd_req_o,
  output logic          rd_req_valid_o,
  input  logic          rd_req_ready_i,
  input  rd_data_t      rd_data_i,
  input  logic          rd_data_valid_i,
  output logic          rd_data_ready_o,
  output kz_ar_flit_t   eng_tx_o,
  output logic          eng_tx_valid_o,
  input  logic          eng_tx_ready_i,
  output kz_ar_events_t events_o
);

  localparam int unsigned ReadSlotWidth = $clog2(Cfg.TxReadSlots);
  localparam int unsigned FwdSlotWidth = $clog2(Cfg.FwdSlots);
  localparam int unsigned SlotWidth =
      (ReadSlotWidth > FwdSlotWidth) ? ReadSlotWidth : FwdSlotWidth;

  typedef logic [FwdSlotWidth-1:0] fwd_slot_t;
  typedef logic [ReadSlotWidth-1:0] read_slot_t;
  typedef logic [SlotWidth-1:0] slot_t;

  // Packet picked for issue
  typedef struct packed {
    logic       valid;
    logic       retx;
    logic       fwd;
    logic       from_src;
    logic       last;
    seq_t       seq;
    seq_t       recv_seq;
    step_t      step;
    piece_t     piece;
    piece_len_t len;
    fwd_slot_t  fwd_slot;
    addr_low_t  addr_low;
  } issue_t;

  // Stream
  logic         running;
  logic         start;
  logic         flush;
  logic         active_q;
  seq_t         produced_q;
  seq_t         recv_seq_q;
  step_t        step_q;

  // Walker and window
  logic         walk_valid;
  piece_t       walk_piece;
  step_t        walk_step;
  logic         walk_last;
  logic         issue_open;
  logic         send_open;
  logic         failed;
  logic         pick_valid;
  seq_t         pick_seq;
  piece_t       pick_piece;
  step_t        pick_step;
  logic         pick_from_src;
  logic         pick_last;
  seq_t         seq_next;
  seq_t         acked;
  logic         window_done;
  logic         sent_new;
  seq_t         sent_seq;
  piece_t       sent_piece;
  step_t        sent_step;
  logic         sent_from_src;
  logic         sent_last;

  // Forward queue
  logic         fwd_head_valid;
  seq_t         fwd_head_seq;
  fwd_slot_t    fwd_head_slot;
  logic         fwd_writing;
  seq_t         fwd_writing_seq;
  logic         fwd_match;
  logic         fwd_behind;
  logic         fwd_coming;
  logic         fwd_take;
  logic         fwd_skip;
  logic         fwd_drop;
  logic         fwd_read;
  fwd_slot_t    fwd_read_slot;
  logic [FlitIdxWidth-1:0] fwd_read_flit;
  logic [DataWidth-1:0] fwd_rdata;
  logic         fwd_free;
  fwd_slot_t    fwd_free_slot;
  logic         fwd_hold;

  // Issue stages
  issue_t       issue_q;
  issue_t       issue_d;
  logic         stage_free;
  logic         first_step;
  logic         produced_ok;
  logic         new_ready;
  logic         take_retx;
  logic         take_new;
  logic         issue_fire;
  logic         retx_written;
  logic         push_retx_ready;
  logic         push_new_ready;
  logic         push_new_spare;
  logic         read_room_retx;
  logic         read_spare;
  logic         new_room;
  read_slot_t   read_slot;
  logic         read_alloc;
  logic         rd_valid_q;
  rd_req_t      rd_req_q;
  piece_base_t  read_base;
  piece_base_t  src_q;
  piece_base_t  dst_q;

  // Control queue
  kz_ar_ctrl_t  ctrl_head;
  logic         ctrl_valid;
  logic         ctrl_pop;

  // Stream tracking. The rise of phase_i.valid starts the stream, and its
  // fall or a stop flushes the queued work. The phase context drops valid
  // between phases, so the phase identity needs no compare here.
  assign running = phase_i.valid && !stop_i;
  assign start = running && !active_q;
  assign flush = !running || start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      produced_q <= '0;
    end else begin
      active_q   <= running;
      produced_q <= produced_i;
    end
  end

  // Base addresses of the stream, so that a read issued in the cycle the
  // phase context goes away still has them, in the parts of the piece address
  always_ff @(posedge clk_i) begin
    if (start) begin
      src_q <= piece_base(phase_i.src);
      dst_q <= piece_base(phase_i.dst);
    end
  end

  kz_ar_tx_walk #(
    .Cfg(Cfg)
  ) u_walk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .phase_i(phase_i),
    .start_i(start),
    .flush_i(flush),
    .take_i (take_new),
    .valid_o(walk_valid),
    .piece_o(walk_piece),
    .step_o (walk_step),
    .last_o (walk_last)
  );

  kz_ar_tx_window #(
    .Cfg(Cfg)
  ) u_window (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start),
    .active_i       (active_q && running),
    .coll_i         (phase_i.coll),
    .phase_i        (phase_i.phase),
    .succ_i         (phase_i.succ),
    .send_total_i   (phase_i.send_total),
    .retx_time_i    (retx_time_i),
    .retry_limit_i  (retry_limit_i),
    .reply_i        (reply_i),
    .new_i          (take_new),
    .sent_i         (sent_new),
    .sent_seq_i     (sent_seq),
    .sent_piece_i   (sent_piece),
    .sent_step_i    (sent_step),
    .sent_from_src_i(sent_from_src),
    .sent_last_i    (sent_last),
    .pick_valid_o   (pick_valid),
    .pick_seq_o     (pick_seq),
    .pick_piece_o   (pick_piece),
    .pick_step_o    (pick_step),
    .pick_from_src_o(pick_from_src),
    .pick_last_o    (pick_last),
    .pick_take_i    (take_retx),
    .seq_next_o     (seq_next),
    .issue_open_o   (issue_open),
    .send_open_o    (send_open),
    .failed_o       (failed),
    .acked_o        (acked),
    .done_o         (window_done),
    .error_o        (error_o)
  );

  assign send_done_o = window_done && active_q && !flush;

  // Data source of the next new packet. Step 0 reads memory. Later steps send
  // receive seq recv_seq_q, from the forward queue when its head holds it,
  // else from memory once it is produced and not about to enter the queue. A
  // head below recv_seq_q was read back already and is skipped.
  assign first_step = walk_step == '0;
  assign fwd_match = fwd_head_valid && fwd_head_seq == recv_seq_q;
  assign fwd_behind = fwd_head_valid && fwd_head_seq < recv_seq_q;
  assign fwd_coming = fwd_writing && fwd_writing_seq == recv_seq_q;
  assign produced_ok = produced_q > recv_seq_q;
  assign new_ready = first_step || fwd_match || (!fwd_behind && !fwd_coming && produced_ok);

  // A new packet is admitted only when the second stage can finish it without
  // waiting for a queue entry or a read slot. A new packet stuck there would
  // keep out the resend that the window is waiting for.
  assign new_room = push_new_spare && ((!first_step && fwd_match) || read_spare);

  // Picks are not gated by the flush. A pick in the flush cycle is dropped with
  // the rest of the stream, which keeps phase_i.valid and stop_i off these paths.
  assign stage_free = !issue_q.valid || issue_fire;
  assign take_retx = active_q && stage_free && pick_valid;
  assign take_new = active_q && stage_free && !pick_valid && walk_valid && issue_open &&
      new_ready && new_room;
  assign fwd_take = take_new && !first_step && fwd_match;
  assign fwd_skip = active_q && fwd_behind;

  always_comb begin
    issue_d = '0;
    if (take_retx) begin
      issue_d.valid    = 1'b1;
      issue_d.retx     = 1'b1;
      issue_d.from_src = pick_from_src;
      issue_d.last     = pick_last;
      issue_d.seq      = pick_seq;
      issue_d.recv_seq = pick_seq - phase_i.send_first;
      issue_d.step     = pick_step;
      issue_d.piece    = pick_piece;
      issue_d.len      = pick_last ? phase_i.last_len : piece_len_t'(PieceBytes);
      issue_d.addr_low = piece_addr_low(pick_from_src ? src_q : dst_q, pick_piece);
    end else begin
      issue_d.valid    = take_new;
      issue_d.fwd      = !first_step && fwd_match;
      issue_d.from_src = first_step && phase_i.first_rs;
      issue_d.last     = walk_last;
      issue_d.seq      = seq_next;
      issue_d.recv_seq = recv_seq_q;
      issue_d.step     = walk_step;
      issue_d.piece    = walk_piece;
      issue_d.len      = walk_last ? phase_i.last_len : piece_len_t'(PieceBytes);
      issue_d.fwd_slot = fwd_head_slot;
      issue_d.addr_low = piece_addr_low(issue_d.from_src ? src_q : dst_q, walk_piece);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else if (flush) begin
      issue_q <= '0;
    end else if (stage_free) begin
      issue_q <= issue_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recv_seq_q <= '0;
      step_q     <= '0;
    end else if (start) begin
      recv_seq_q <= '0;
      step_q     <= '0;
    end else if (take_new) begin
      recv_seq_q <= recv_seq_q + seq_t'(!first_step);
      step_q     <= walk_step;
    end
  end

  assign step_o = step_q;

  // Second stage: slot, read request and packet queue

  // A resend of a later step reads dst, and its first send may have come from
  // the forward queue before the write was taken, so it waits for the write
  assign retx_written = issue_q.step == '0 || produced_q > issue_q.recv_seq;

  // A read is issued only into an empty request register, which keeps the
  // memory master's ready off the issue logic. One read every other cycle is
  // plenty, because every packet takes at least two flit cycles.
  // A packet queued in the flush cycle is marked stale with the others.
  assign issue_fire = issue_q.valid &&
      (issue_q.retx ? push_retx_ready && retx_written : push_new_ready) &&
      (issue_q.fwd || (read_room_retx && !rd_valid_q));
  assign read_alloc = issue_fire && !issue_q.fwd;
  assign read_base = issue_q.from_src ? src_q : dst_q;

  // A forward piece that a flush catches here has no packet yet, so its slot
  // is dropped here
  assign fwd_drop = flush && issue_q.valid && issue_q.fwd && !issue_fire;

  // A stop withdraws a read request not yet taken, because the memory master
  // drops every read of the stopped collective and returns none of its data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else if (stop_i) begin
      rd_valid_q <= 1'b0;
    end else if (read_alloc) begin
      rd_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      rd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_alloc) begin
      rd_req_q.addr <= piece_addr(read_base, issue_q.piece, issue_q.addr_low);
      rd_req_q.len  <= issue_q.len;
      rd_req_q.tag  <= mem_tag_t'(read_slot);
    end
  end

  assign rd_req_o = rd_req_q;
  assign rd_req_valid_o = rd_valid_q;
  assign rd_data_ready_o = 1'b1;

  kz_ar_tx_fwd #(
    .Cfg   (Cfg),
    .flit_t(kz_ar_flit_t)
  ) u_fwd (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .fwd_i        (fwd_i),
    .fwd_seq_i    (fwd_seq_i),
    .fwd_valid_i  (fwd_valid_i),
    .fwd_ready_o  (fwd_ready_o),
    .fwd_room_o   (fwd_room_o),
    .flush_i      (flush),
    .clear_i      (stop_i),
    .hold_i       (fwd_hold),
    .head_valid_o (fwd_head_valid),
    .head_seq_o   (fwd_head_seq),
    .head_slot_o  (fwd_head_slot),
    .writing_o    (fwd_writing),
    .writing_seq_o(fwd_writing_seq),
    .take_i       (fwd_take),
    .skip_i       (fwd_skip),
    .free_i       (fwd_free),
    .free_slot_i  (fwd_free_slot),
    .drop_i       (fwd_drop),
    .drop_slot_i  (issue_q.fwd_slot),
    .read_i       (fwd_read),
    .read_slot_i  (fwd_read_slot),
    .read_flit_i  (fwd_read_flit),
    .rdata_o      (fwd_rdata)
  );

  kz_ar_tx_ctrl #(
    .Cfg   (Cfg),
    .ctrl_t(kz_ar_ctrl_t)
  ) u_ctrl (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sched_i      (sched_ctrl_i),
    .sched_valid_i(sched_ctrl_valid_i),
    .sched_ready_o(sched_ctrl_ready_o),
    .rx_i         (rx_ctrl_i),
    .rx_valid_i   (rx_ctrl_valid_i),
    .rx_ready_o   (rx_ctrl_ready_o),
    .head_o       (ctrl_head),
    .valid_o      (ctrl_valid),
    .pop_i        (ctrl_pop)
  );

  kz_ar_tx_out #(
    .Cfg      (Cfg),
    .rd_data_t(rd_data_t),
    .flit_t   (kz_ar_flit_t),
    .ctrl_t   (kz_ar_ctrl_t)
  ) u_out (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flush_i        (flush),
    .clear_i        (stop_i),
    .coll_i         (phase_i.coll),
    .phase_i        (phase_i.phase),
    .succ_i         (phase_i.succ),
    .acked_i          (acked),
    .send_open_i      (send_open),
    .failed_i         (failed),
    .push_retx_i      (issue_fire && issue_q.retx),
    .push_retx_ready_o(push_retx_ready),
    .push_new_i       (issue_fire && !issue_q.retx),
    .push_new_ready_o (push_new_ready),
    .push_new_spare_o (push_new_spare),
    .push_seq_i       (issue_q.seq),
    .push_step_i      (issue_q.step),
    .push_piece_i     (issue_q.piece),
    .push_len_i       (issue_q.len),
    .push_from_src_i  (issue_q.from_src),
    .push_last_i      (issue_q.last),
    .push_fwd_i       (issue_q.fwd),
    .push_slot_i      (issue_q.fwd ? slot_t'(issue_q.fwd_slot) : slot_t'(read_slot)),
    .read_room_retx_o (read_room_retx),
    .read_spare_o     (read_spare),
    .read_slot_o      (read_slot),
    .read_alloc_i   (read_alloc),
    .rd_data_i      (rd_data_i),
    .rd_data_valid_i(rd_data_valid_i),
    .fwd_read_o     (fwd_read),
    .fwd_read_slot_o(fwd_read_slot),
    .fwd_read_flit_o(fwd_read_flit),
    .fwd_rdata_i    (fwd_rdata),
    .fwd_free_o     (fwd_free),
    .fwd_free_slot_o(fwd_free_slot),
    .fwd_hold_o     (fwd_hold),
    .ctrl_i         (ctrl_head),
    .ctrl_valid_i   (ctrl_valid),
    .ctrl_pop_o     (ctrl_pop),
    .eng_tx_o       (eng_tx_o),
    .eng_tx_valid_o (eng_tx_valid_o),
    .eng_tx_ready_i (eng_tx_ready_i),
    .sent_new_o     (sent_new),
    .sent_seq_o     (sent_seq),
    .sent_piece_o   (sent_piece),
    .sent_step_o    (sent_step),
    .sent_from_src_o(sent_from_src),
    .sent_last_o    (sent_last),
    .events_o       (events_o)
  );

  // The receive side of the phase context is not used here
  /* verilator lint_off UNUSEDSIGNAL */
  kz_ar_phase_t phase_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign phase_unused = phase_i;

  // Assertions
`ifndef SYNTHESIS
  logic [SeqWidth-1:0] window_used;

  assign window_used = seq_next - acked;

  a_issue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q && !window_done |-> window_used <= seq_t'(2 * Cfg.Window));
  a_rd_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i && !stop_i |=> rd_req_valid_o && $stable(rd_req_o));
  a_rd_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> !$isunknown(rd_req_o));
  a_eng_tx_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_tx_valid_o && !eng_tx_ready_i |=> eng_tx_valid_o && $stable(eng_tx_o));
  a_phase_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_i.valid && $past(phase_i.valid) |-> $stable(phase_i));
  a_send_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_new && phase_i.valid |-> seq_next < phase_i.send_total);
  a_step_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_new && !first_step && phase_i.valid |-> seq_next == phase_i.send_first + recv_seq_q);
  a_one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_retx && take_new));
  a_fwd_one_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fwd_take && fwd_skip));
`endif

endmodule
