// Window of the send stream: acknowledgments, waits, resend marks, timer and retry limit
//
// New packets are numbered at issue, up to two windows ahead of the
// acknowledged count so that their reads overlap the window, and leave only
// while fewer than a window are sent and unacknowledged and no wait is pending.
// A packet that leaves is written into a register table, indexed by its number
// modulo the window, for resends. A timer expiry marks the sent packets missing
// from the last bitmap (only the oldest while waiting), and the oldest mark is
// offered for a resend with its table entry, both registered.
module kz_ar_tx_window
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter kz_ar_cfg_t Cfg = KzArDefaultCfg
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         start_i,
  input  logic         active_i,
  input  coll_t        coll_i,
  input  phase_e       phase_i,
  input  node_t        succ_i,
  input  seq_t         send_total_i,
  input  time_t        retx_time_i,
  input  limit_t       retry_limit_i,
  input  kz_ar_reply_t reply_i,
  input  logic         new_i,
  input  logic         sent_i,
  input  seq_t         sent_seq_i,
  input  piece_t       sent_piece_i,
  input  step_t        sent_step_i,
  input  logic         sent_from_src_i,
  input  logic         sent_last_i,
  output logic         pick_valid_o,
  output seq_t         pick_seq_o,
  output piece_t       pick_piece_o,
  output step_t        pick_step_o,
  output logic         pick_from_src_o,
  output logic         pick_last_o,
  input  logic         pick_take_i,
  output seq_t         seq_next_o,
  output logic         issue_open_o,
  output logic         send_open_o,
  output logic         failed_o,
  output seq_t         acked_o,
  output logic         done_o,
  output kz_ar_error_t error_o
);

  localparam int unsigned Window = Cfg.Window;
  localparam int unsigned SlotWidth = $clog2(Window);
  localparam int unsigned DistWidth = SlotWidth + 1;
  localparam int unsigned IssueWidth = SlotWidth + 2;
  localparam int unsigned NearWidth = SlotWidth + 2;
  localparam int unsigned IssueAhead = 2 * Window;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [DistWidth-1:0] dist_t;
  typedef logic [IssueWidth-1:0] issue_dist_t;
  typedef logic [NearWidth-1:0] near_t;
  typedef logic [Window-1:0] slot_mask_t;

  typedef struct packed {
    seq_t   seq;
    piece_t piece;
    step_t  step;
    logic   from_src;
    logic   last;
  } entry_t;

  typedef struct packed {
    logic  valid;
    slot_t slot;
  } pick_t;

  // Reply matched to the stream. Recent means that its count lay between the
  // acknowledged and the sent count when it was checked.
  typedef struct packed {
    logic                      ack;
    logic                      waited;
    logic                      whole;
    logic                      recent;
    seq_t                      count;
    logic [AckBitmapWidth-1:0] bitmap;
  } match_t;

  // count - acked <= sent, where sent is below 2^DistWidth. The low bits of
  // the difference are compared, and its high bits must be zero, which they
  // are when the count's high bits equal the acked count's plus the low
  // borrow. A full-width subtract and compare missed the clock at some seeds.
  function automatic logic ack_recent(input seq_t count, input seq_t acked, input dist_t sent);
    logic [DistWidth:0] low;
    logic               high_zero;
    low = {1'b0, count[DistWidth-1:0]} - {1'b0, acked[DistWidth-1:0]};
    if (low[DistWidth]) begin
      high_zero = count[SeqWidth-1:DistWidth] == acked[SeqWidth-1:DistWidth] + 1'b1;
    end else begin
      high_zero = count[SeqWidth-1:DistWidth] == acked[SeqWidth-1:DistWidth];
    end
    return high_zero && low[DistWidth-1:0] <= sent;
  endfunction

  // Oldest marked slot from the acknowledged one on
  function automatic pick_t oldest_marked(input slot_mask_t marks, input slot_t first);
    slot_mask_t rotated;
    pick_t      pick;
    rotated = (marks >> first) | (marks << (Window - int'(first)));
    pick    = '0;
    for (int offset = Window - 1; offset >= 0; offset--) begin
      if (rotated[offset]) begin
        pick.valid = 1'b1;
        pick.slot  = first + slot_t'(offset);
      end
    end
    return pick;
  endfunction

  entry_t [Window-1:0] table_q;
  seq_t                seq_next_q;
  seq_t                sent_q;
  seq_t                acked_q;
  logic [AckBitmapWidth-1:0] bitmap_q;
  logic                waiting_q;
  logic                failed_q;
  logic                done_q;
  slot_mask_t          mark_q;
  pick_t               pick_q;
  pick_t               offer_q;
  entry_t              offer_entry_q;
  logic [1:0]          renewed_q;
  time_t               timer_q;
  limit_t              retry_q;
  logic                replied_q;
  kz_ar_reply_t        reply_q;
  match_t              match_q;
  kz_ar_error_t        error_q;

  logic                stream_ack;
  logic                stream_wait;
  logic                replied;
  logic                answered;
  near_t               advance;
  logic                progress;
  logic                repeated;
  seq_t                acked_d;
  issue_dist_t         issued;
  dist_t               unacked_sent;
  logic                timer_run;
  logic                expired;
  logic                limit_hit;
  logic                resend;
  logic                resend_q;
  slot_mask_t          freed_mask;
  slot_mask_t          resend_mask;
  slot_mask_t          sent_mask;
  slot_mask_t          mark_d;
  slot_t               ack_slot;

  // Replies. The first stage registers them, the second matches them to the
  // stream and compares the count with the full acknowledged and sent counts,
  // so that the update below works on a few low bits. An ack can be reordered
  // behind a later one, and an older count is ignored.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reply_q <= '0;
      match_q <= '0;
    end else begin
      reply_q        <= reply_i;
      match_q.ack    <= active_i && !start_i && reply_q.valid && reply_q.kind == KindAck &&
          reply_q.coll == coll_i && reply_q.phase == phase_i;
      match_q.waited <= active_i && !start_i && reply_q.valid && reply_q.kind == KindWait &&
          reply_q.src == succ_i;
      match_q.whole  <= reply_q.ack.whole;
      match_q.recent <= ack_recent(reply_q.ack.count, acked_q, unacked_sent);
      match_q.count  <= reply_q.ack.count;
      match_q.bitmap <= reply_q.ack.bitmap;
    end
  end

  // A wait is taken only while sent packets are unacknowledged. With none out
  // it is a late copy about a packet acknowledged since, and holding new sends
  // on it would wait for an ack that never comes, because the timer stands
  // still with nothing out.
  assign stream_ack = active_i && match_q.ack;
  assign stream_wait = active_i && match_q.waited && unacked_sent != '0;
  assign replied = stream_ack || stream_wait;

  // Acknowledged count. A count beyond the packets sent is ignored, and a
  // whole-phase ack ends the stream however far it has got.
  assign ack_slot = acked_q[SlotWidth-1:0];
  assign issued = issue_dist_t'(seq_next_q - acked_q);
  assign unacked_sent = dist_t'(sent_q - acked_q);
  assign advance = near_t'(match_q.count - acked_q);
  assign progress = stream_ack && !match_q.whole && match_q.recent && advance != '0 &&
      !advance[NearWidth-1];
  assign repeated = stream_ack && !match_q.whole && match_q.recent && advance == '0;

  always_comb begin
    acked_d = acked_q;
    if (stream_ack && match_q.whole) begin
      acked_d = send_total_i;
    end else if (progress) begin
      acked_d = match_q.count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acked_q   <= '0;
      bitmap_q  <= '0;
      waiting_q <= 1'b0;
      done_q    <= 1'b0;
    end else if (start_i) begin
      acked_q   <= '0;
      bitmap_q  <= '0;
      waiting_q <= 1'b0;
      done_q    <= send_total_i == '0;
    end else begin
      acked_q <= acked_d;
      done_q  <= active_i && acked_d == send_total_i;
      if (progress) begin
        bitmap_q <= match_q.bitmap;
      end else if (repeated) begin
        bitmap_q <= bitmap_q | match_q.bitmap;
      end
      if (stream_ack) begin
        waiting_q <= 1'b0;
      end else if (stream_wait) begin
        waiting_q <= 1'b1;
      end
    end
  end

  // Sequence numbers and the table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_next_q <= '0;
      sent_q     <= '0;
    end else if (start_i) begin
      seq_next_q <= '0;
      sent_q     <= '0;
    end else begin
      // The take arrives late in the cycle, so it picks the sum and does not
      // enter the increment as its carry
      if (new_i) begin
        seq_next_q <= seq_next_q + 1'b1;
      end
      sent_q <= sent_q + seq_t'(sent_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sent_i) begin
      table_q[sent_q[SlotWidth-1:0]] <= '{
          seq: sent_seq_i,
          piece: sent_piece_i,
          step: sent_step_i,
          from_src: sent_from_src_i,
          last: sent_last_i
      };
    end
  end

  // Retransmission timer. It restarts when the oldest packet is acknowledged
  // and stands still while every sent packet is acknowledged.
  assign timer_run = active_i && !failed_q && !done_q && unacked_sent != '0;
  assign expired = timer_run && !progress && ({1'b0, timer_q} + 1'b1) >= {1'b0, retx_time_i};
  assign limit_hit = (retry_q + 1'b1) >= retry_limit_i;
  assign answered = replied || replied_q;
  assign resend = expired && (answered || !limit_hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (start_i || !timer_run || progress || expired) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // Expiries in a row without an ack or wait of the stream. A reply counts
  // for the next expiry, or for the expiry of its own cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q   <= '0;
      replied_q <= 1'b0;
      failed_q  <= 1'b0;
      error_q   <= '0;
    end else begin
      error_q <= '0;
      if (start_i || expired) begin
        replied_q <= 1'b0;
      end else if (replied) begin
        replied_q <= 1'b1;
      end

      if (start_i) begin
        retry_q  <= '0;
        failed_q <= 1'b0;
      end else if (expired && answered) begin
        retry_q <= '0;
      end else if (expired && limit_hit) begin
        retry_q        <= '0;
        failed_q       <= 1'b1;
        error_q.valid  <= 1'b1;
        error_q.cause  <= CauseRetryLimit;
        error_q.peer   <= succ_i;
        error_q.step   <= table_q[ack_slot].step;
      end else if (expired) begin
        retry_q <= retry_q + 1'b1;
      end
    end
  end

  // The marks of an expiry are set a cycle later, from the state then, to keep
  // the timer compare off the pick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend_q <= 1'b0;
    end else begin
      resend_q <= resend && !start_i;
    end
  end

  // Resend marks. An ack frees the marks below its count, the expiry marks the
  // sent packets missing from the bitmap, or only the oldest while waiting.
  always_comb begin
    for (int unsigned slot = 0; slot < Window; slot++) begin
      dist_t offset;
      offset = dist_t'(slot_t'(slot_t'(slot) - ack_slot));
      freed_mask[slot] = progress && near_t'(offset) < advance;
      sent_mask[slot] = offset < unacked_sent;
      resend_mask[slot] = sent_mask[slot] && (offset == '0 ||
          (!waiting_q && !bitmap_q[offset-1'b1]));
    end
  end

  always_comb begin
    mark_d = resend_q ? resend_mask : mark_q;
    if (pick_take_i) begin
      mark_d[offer_q.slot] = 1'b0;
    end
    mark_d = mark_d & ~freed_mask;
    if (start_i || failed_q || (stream_ack && match_q.whole)) begin
      mark_d = '0;
    end
  end

  // The pick is made from the registered marks, which keeps the ack update,
  // the take and the new marks of an expiry off it, and is offered a cycle
  // later with its table entry read into a register, which keeps the table's
  // read off stage 1 of the transmitter. Marks are only set by an expiry, and
  // the acknowledged count moves forward within the window, so an offer whose
  // mark still stands is the oldest. A marked entry is not rewritten, because
  // only an acknowledged slot takes a new packet. An offer that is taken
  // leaves a two-cycle gap before the next, which costs little, because every
  // resend takes at least two flit cycles at the output. For two cycles after
  // an expiry sets its marks, the offer is of the old marks and is held back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q    <= '0;
      pick_q    <= '0;
      offer_q   <= '0;
      renewed_q <= '0;
    end else begin
      mark_q    <= mark_d;
      pick_q    <= oldest_marked(mark_q, ack_slot);
      offer_q   <= pick_q;
      renewed_q <= {renewed_q[0], resend_q};
    end
  end

  always_ff @(posedge clk_i) begin
    offer_entry_q <= table_q[pick_q.slot];
  end

  // An offer stands while its mark stands, so an ack or a take since the
  // pick was made withdraws it. A failed stream offers none, because its
  // marks are cleared only a cycle after the failure.
  assign pick_valid_o = offer_q.valid && mark_q[offer_q.slot] && renewed_q == '0 && !failed_q;
  assign pick_seq_o = offer_entry_q.seq;
  assign pick_piece_o = offer_entry_q.piece;
  assign pick_step_o = offer_entry_q.step;
  assign pick_from_src_o = offer_entry_q.from_src;
  assign pick_last_o = offer_entry_q.last;

  assign seq_next_o = seq_next_q;
  assign issue_open_o = active_i && !failed_q && !done_q && issued < issue_dist_t'(IssueAhead);
  assign send_open_o = active_i && !failed_q && !waiting_q && unacked_sent < dist_t'(Window);
  assign failed_o = failed_q;
  assign acked_o = acked_q;
  assign done_o = done_q;
  assign error_o = error_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    a_window_power_of_two :
    assert (Window == (1 << SlotWidth) && Window < AckBitmapWidth)
    else $fatal(1, "window must be a power of two below the ack bitmap");
  end

  a_window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !done_q |-> unacked_sent <= dist_t'(Window));
  a_issue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_i |-> issued < issue_dist_t'(IssueAhead));
  a_sent_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sent_i |-> sent_seq_i == sent_q && sent_q != seq_next_q);
  a_wait_with_packets_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    waiting_q && !done_q && active_i |-> unacked_sent != '0);
  a_pick_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_take_i |-> pick_valid_o);
  a_pick_unacked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_valid_o |-> dist_t'(pick_seq_o - acked_q) < unacked_sent);
  a_marks_unacked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !done_q |-> (mark_q & ~sent_mask) == '0);
  a_error_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_q.valid |=> !error_q.valid);
  a_pick_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_valid_o |-> oldest_marked(mark_q, ack_slot) == offer_q);
  a_offer_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_valid_o |-> offer_entry_q == table_q[offer_q.slot]);
  a_expiries_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resend_q |=> !resend_q);
  a_no_sends_while_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) failed_q |-> !new_i && !pick_take_i);
  a_limit_after_silence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    error_q.valid |-> $past(expired && !answered));
`endif

endmodule
