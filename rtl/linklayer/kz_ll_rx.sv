// Link layer receiver: CRC check, order decision, hold buffer and delivery
//
// Every assembled link flit is checked by CRC while its sequence number is
// compared with our state, and the check only gates the prepared decision at the
// end of the cycle. A data flit that is next in order and finds nothing waiting
// goes straight to the router register, and any other new flit is held at the
// slot of its number until the gap before it is filled. Held flits then leave
// one per cycle through the one-cycle read of the hold RAM. Missing ranges are
// NAKed when first seen and again after NakRepeat cycles without progress.
module kz_ll_rx
  import kz_pkg::*;
  import kz_ll_pkg::*;
#(
  parameter kz_ll_cfg_t Cfg      = KzLlDefaultCfg,
  parameter type        flit_t   = kz_flit_t,
  parameter type        credit_t = kz_credit_t
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  // Assembled link flit from the lanes
  input  kz_ll_flit_t     flit_i,
  input  logic            flit_valid_i,
  // Link state from the controller
  input  logic            active_i,
  input  logic            link_up_i,
  input  logic            link_reset_i,
  // Only the NAK repeat interval is read
  /* verilator lint_off UNUSEDSIGNAL */
  input  kz_ll_settings_t settings_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // Router side
  output flit_t           router_flit_o,
  output credit_t         router_credit_o,
  // To the transmitter
  output kz_ll_peer_t     peer_o,
  output seq_t            rx_expect_o,
  output kz_ll_nak_t      nak_req_o,
  // To the controller and the counters
  output logic            flit_good_o,
  output logic            crc_error_o,
  output logic            slot_o,
  output logic            flit_received_o,
  output logic            duplicate_o
);

  localparam int unsigned HoldDepth = Cfg.HoldDepth;
  localparam int unsigned SlotWidth = $clog2(HoldDepth);
  localparam int unsigned OwedWidth = AdaptiveCountWidth + 1;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [HoldDepth-1:0] hold_mask_t;
  typedef logic [OwedWidth-1:0] owed_t;

  if (HoldDepth != Window) begin : g_bad_depth
    $error("kz_ll_rx: the hold buffer must cover exactly half the sequence space");
  end
  if ($bits(flit_t) != PayloadBits + 1) begin : g_bad_flit
    $error("kz_ll_rx: flit_t must be the valid bit above the link flit payload");
  end

  // The top bit of a number tells the two laps of the hold buffer apart
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t slot_of(input seq_t seq);
    return seq[SlotWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest set bit as a one-hot, through a log-depth prefix OR
  function automatic hold_mask_t lowest_one(input hold_mask_t bits);
    hold_mask_t below;
    below = bits;
    for (int shift = 1; shift < HoldDepth; shift *= 2) begin
      below = below | (below << shift);
    end
    return bits & ~(below << 1);
  endfunction

  function automatic slot_t encode(input hold_mask_t one_hot);
    slot_t index;
    for (int b = 0; b < SlotWidth; b++) begin
      hold_mask_t column;
      for (int i = 0; i < HoldDepth; i++) begin
        column[i] = ((i >> b) & 1) != 0;
      end
      index[b] = |(one_hot & column);
    end
    return index;
  endfunction

  // First number after from_seq whose slot bit is set, searching the slots above
  // its own and then, a lap later, the rest. Gives from_seq + HoldDepth when only
  // its own slot is set.
  function automatic seq_t first_after(input hold_mask_t bits, input seq_t from_seq);
    hold_mask_t above;
    hold_mask_t upper;
    logic       wrap;
    above = hold_mask_t'({HoldDepth{1'b1}} << slot_of(from_seq)) << 1;
    upper = bits & above;
    wrap  = upper == '0;
    return {from_seq[SeqWidth-1] ^ wrap, encode(lowest_one(wrap ? bits : upper))};
  endfunction

  // Receiver state
  seq_t                                rx_expect_q;
  seq_t                                rx_top_q;
  seq_t                                rx_deliver_q;
  hold_mask_t                          present_q;

  // Delivery pipeline
  logic                                read_pending_q;
  logic                                stage_valid_q;
  payload_t                            stage_q;
  logic                                router_valid_q;
  payload_t                            router_payload_q;

  // NAK requests
  kz_ll_nak_t                          nak_req_q;
  logic           [NakRepeatWidth-1:0] nak_timer_q;
  logic                                progress_q;
  seq_t                                first_present_q;
  logic                                any_present_q;

  // Credits
  kz_ll_credits_t                      credits_seen_q;
  owed_t          [      NumLanes-1:0] owed_q;
  lane_mask_t                          router_credit_q;

  // Flit reports
  kz_ll_peer_t                         peer_q;
  logic                                flit_good_q;
  logic                                crc_error_q;
  logic                                slot_q;
  logic                                duplicate_q;

  // CRC check
  logic           [      CrcWidth-1:0] crc_computed;
  logic                                crc_ok;
  logic                                kind_ok;
  logic                                flit_slot;
  logic                                good;
  logic                                good_data;
  logic                                good_idle;

  kz_ll_crc u_crc (
    .data_i(flit_i[CheckedBits-1:0]),
    .crc_o (crc_computed)
  );

  assign crc_ok = crc_computed == flit_i.crc;
  assign kind_ok = (flit_i.kind == FlitData) || (flit_i.kind == FlitIdle);
  assign flit_slot = flit_valid_i && active_i && !link_reset_i;
  assign good = flit_slot && kind_ok && crc_ok;
  assign good_data = good && (flit_i.kind == FlitData);
  assign good_idle = good && (flit_i.kind == FlitIdle);

  // Order decision, from registers and the sequence field only. The CRC result
  // gates it in the last gates before the registers.
  seq_t seq;
  seq_t expect_distance;
  seq_t top_distance;
  seq_t next_deliver;
  logic duplicate_seq;
  logic in_order;
  logic top_ahead;
  logic top_gap;
  logic held;
  logic next_is_expect;
  logic next_present;

  assign seq = flit_i.seq;
  assign expect_distance = seq_distance(rx_expect_q, seq);
  assign top_distance = seq_distance(rx_top_q, seq);
  assign duplicate_seq = expect_distance[SeqWidth-1] || present_q[slot_of(seq)];
  assign in_order = seq == rx_expect_q;
  assign top_ahead = !top_distance[SeqWidth-1];
  assign top_gap = top_ahead && (top_distance != '0);

  // A flit from the stage or the RAM goes to the router in every cycle in which
  // rx_deliver trails rx_expect
  assign held = rx_deliver_q != rx_expect_q;
  assign next_deliver = rx_deliver_q + 1'b1;
  assign next_is_expect = next_deliver == rx_expect_q;
  assign next_present = present_q[slot_of(next_deliver)];

  // Where rx_expect goes when the flit it waits for arrives. Its own slot is
  // never present, so the search always ends.
  seq_t gap_after_expect;

  assign gap_after_expect = first_after(~present_q, rx_expect_q);

  // Outcome
  logic kept;
  logic bypass;
  logic to_stage;
  logic to_hold;
  logic deliver;
  logic pass;
  logic top_move;
  logic nak_new;
  logic expect_move;

  // The next flit in order that arrives while the one before it leaves cannot be
  // read back from the RAM in time, so it waits a cycle in the stage register.
  assign kept = good_data && !duplicate_seq;
  assign bypass = kept && in_order && !held;
  assign to_stage = kept && in_order && held && next_is_expect;
  assign to_hold = kept && !bypass && !to_stage;
  assign deliver = held || bypass;
  assign pass = deliver && link_up_i && !link_reset_i;
  assign top_move = (kept && top_ahead) || (good_idle && top_gap);
  assign nak_new = top_move && top_gap;
  assign expect_move = kept && in_order;

  // Hold buffer. The read of the flit after rx_deliver is issued from registers
  // alone and is only used when a flit leaves this cycle. It never meets the
  // write, because a present slot takes no new flit.
  payload_t hold_rdata;
  logic     read_next;

  assign read_next = deliver && next_present;

  kz_ram_1r1w #(
    .Words(HoldDepth),
    .Width(PayloadBits)
  ) u_hold (
    .clk_i  (clk_i),
    .we_i   (to_hold),
    .waddr_i(slot_of(seq)),
    .wdata_i(flit_i.payload),
    .re_i   (next_present),
    .raddr_i(slot_of(next_deliver)),
    .rdata_o(hold_rdata)
  );

  // Sequence state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_expect_q    <= '0;
      rx_top_q       <= '0;
      rx_deliver_q   <= '0;
      present_q      <= '0;
      read_pending_q <= 1'b0;
      stage_valid_q  <= 1'b0;
    end else if (link_reset_i) begin
      rx_expect_q    <= '0;
      rx_top_q       <= '0;
      rx_deliver_q   <= '0;
      present_q      <= '0;
      read_pending_q <= 1'b0;
      stage_valid_q  <= 1'b0;
    end else begin
      if (expect_move) begin
        rx_expect_q <= gap_after_expect;
      end
      if (top_move) begin
        rx_top_q <= (flit_i.kind == FlitData) ? seq + 1'b1 : seq;
      end
      if (deliver) begin
        rx_deliver_q <= next_deliver;
      end
      if (held && !stage_valid_q) begin
        present_q[slot_of(rx_deliver_q)] <= 1'b0;
      end
      if (to_hold) begin
        present_q[slot_of(seq)] <= 1'b1;
      end
      read_pending_q <= read_next;
      stage_valid_q  <= to_stage;
    end
  end

  // Router flit
  payload_t held_payload;

  assign held_payload = stage_valid_q ? stage_q : hold_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      router_valid_q <= 1'b0;
    end else begin
      router_valid_q <= pass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (to_stage) begin
      stage_q <= flit_i.payload;
    end
    if (pass) begin
      router_payload_q <= held ? held_payload : flit_i.payload;
    end
  end

  assign router_flit_o   = flit_t'({router_valid_q, router_payload_q});
  assign flit_received_o = router_valid_q;

  // NAK requests. A new gap is NAKed at once. A range still missing after
  // NakRepeat cycles without progress is NAKed again up to the first held flit.
  // The search for that flit and the progress that restarts the timer are
  // registered to keep both off the CRC path, which only costs a stale range
  // or a late restart once in a while, and the partner drops the duplicates.
  seq_t                    first_present;
  seq_t                    held_span;
  seq_t                    waiting_span;
  seq_t                    repeat_span;
  logic                    waiting;
  logic                    repeat_due;
  logic [NakRepeatWidth:0] timer_next;

  assign waiting = rx_expect_q != rx_top_q;
  assign first_present = first_after(present_q, rx_expect_q);
  assign held_span = seq_distance(rx_expect_q, first_present_q);
  assign waiting_span = seq_distance(rx_expect_q, rx_top_q);
  always_comb begin
    repeat_span = waiting_span;
    if (any_present_q && held_span < waiting_span) begin
      repeat_span = held_span;
    end
    if (repeat_span > seq_t'(MaxNakCount)) begin
      repeat_span = seq_t'(MaxNakCount);
    end
  end
  assign timer_next = {1'b0, nak_timer_q} + 1'b1;
  assign repeat_due = waiting && active_i && !progress_q &&
                      (timer_next >= {1'b0, settings_i.nak_repeat});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nak_req_q       <= '0;
      nak_timer_q     <= '0;
      progress_q      <= 1'b0;
      first_present_q <= '0;
      any_present_q   <= 1'b0;
    end else if (link_reset_i) begin
      nak_req_q       <= '0;
      nak_timer_q     <= '0;
      progress_q      <= 1'b0;
      first_present_q <= '0;
      any_present_q   <= 1'b0;
    end else begin
      first_present_q <= first_present;
      any_present_q   <= present_q != '0;
      progress_q      <= expect_move || nak_new;
      if (nak_new) begin
        nak_req_q.valid <= 1'b1;
        nak_req_q.first <= rx_top_q;
        nak_req_q.count_minus_one <= top_distance > seq_t'(MaxNakCount) ?
            NakCountWidth'(MaxNakCount - 1) : NakCountWidth'(top_distance - 1'b1);
      end else if (repeat_due) begin
        nak_req_q.valid           <= 1'b1;
        nak_req_q.first           <= rx_expect_q;
        nak_req_q.count_minus_one <= NakCountWidth'(repeat_span - 1'b1);
      end else begin
        nak_req_q.valid <= 1'b0;
      end
      // progress_q is a cycle late, so the timer restarts from 1 to count from
      // the NAK or the advance itself, as it does from a repeat
      if (!waiting || !active_i || repeat_due) begin
        nak_timer_q <= '0;
      end else if (progress_q) begin
        nak_timer_q <= NakRepeatWidth'(1);
      end else if (!timer_next[NakRepeatWidth]) begin
        nak_timer_q <= timer_next[NakRepeatWidth-1:0];
      end
    end
  end

  // Credits. Every good flit carries the partner's running counts, and the
  // difference from the last counts is owed to the router one pulse per lane
  // and cycle. Both sums are formed ahead of the CRC result, which only picks
  // one.
  owed_t      [NumLanes-1:0] credit_step;
  owed_t      [NumLanes-1:0] owed_paid;
  owed_t      [NumLanes-1:0] owed_taken;
  lane_mask_t                credit_pulse;

  assign credit_step[LaneAdaptive] = owed_t'(AdaptiveCountWidth'(flit_i.credits.adaptive -
                                                                 credits_seen_q.adaptive));
  assign credit_step[LaneEscape] = owed_t'(EscapeCountWidth'(flit_i.credits.escape -
                                                             credits_seen_q.escape));
  assign credit_step[LaneControl] = owed_t'(ControlCountWidth'(flit_i.credits.control -
                                                               credits_seen_q.control));

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_credit
    assign credit_pulse[lane] = (owed_q[lane] != '0) && link_up_i && !link_reset_i;
    assign owed_paid[lane] = owed_q[lane] - owed_t'(credit_pulse[lane]);
    assign owed_taken[lane] = owed_paid[lane] + credit_step[lane];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_seen_q  <= '0;
      owed_q          <= '0;
      router_credit_q <= '0;
    end else if (link_reset_i) begin
      credits_seen_q  <= '0;
      owed_q          <= '0;
      router_credit_q <= '0;
    end else begin
      if (good) begin
        credits_seen_q <= flit_i.credits;
      end
      owed_q <= good ? owed_taken : owed_paid;
      router_credit_q <= credit_pulse;
    end
  end

  always_comb begin
    router_credit_o = '0;
    router_credit_o.credit = router_credit_q;
  end

  // Reports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_q      <= '0;
      flit_good_q <= 1'b0;
      crc_error_q <= 1'b0;
      slot_q      <= 1'b0;
      duplicate_q <= 1'b0;
    end else begin
      peer_q.valid <= good;
      if (good) begin
        peer_q.ack <= flit_i.ack;
        peer_q.nak <= flit_i.nak;
      end
      flit_good_q <= good;
      crc_error_q <= flit_slot && !good;
      slot_q      <= flit_slot;
      duplicate_q <= good_data && duplicate_seq;
    end
  end

  assign peer_o = peer_q;
  assign rx_expect_o = rx_expect_q;
  assign nak_req_o = nak_req_q;
  assign flit_good_o = flit_good_q;
  assign crc_error_o = crc_error_q;
  assign slot_o = slot_q;
  assign duplicate_o = duplicate_q;

  // Assertions
`ifndef SYNTHESIS
  // Numbers passed, as a check that none passes twice within half the sequence
  // space. Passing n frees n + Window for its next use.
  logic [SeqSpace-1:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (link_reset_i) begin
      passed_q <= '0;
    end else if (pass) begin
      passed_q[rx_deliver_q] <= 1'b1;
      passed_q[rx_deliver_q+seq_t'(Window)] <= 1'b0;
    end
  end

  // verilog_format: off
  // The router still takes a flit or credit in the cycle in which link_up falls
  a_flit_only_while_up : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !link_up_i |=> !router_flit_o.valid);
  a_credit_only_while_up : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !link_up_i |=> router_credit_q == '0);
  a_pass_is_deliver : assert property (@(posedge clk_i) disable iff (!rst_ni)
    router_valid_q |-> rx_deliver_q == $past(rx_deliver_q) + 1'b1);
  a_deliver_steps_by_one : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !link_reset_i |=> rx_deliver_q == $past(rx_deliver_q) ||
                      rx_deliver_q == $past(rx_deliver_q) + 1'b1);
  a_pass_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass |-> !passed_q[rx_deliver_q]);
  a_deliver_received : assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_distance(rx_deliver_q, rx_expect_q) <= seq_distance(rx_deliver_q, rx_top_q));
  a_hold_in_window : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(seq_distance(rx_deliver_q, rx_top_q)) < HoldDepth);
  a_hold_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'($countones(present_q)) <= 32'(seq_distance(rx_deliver_q, rx_top_q)));
  a_expect_missing : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !present_q[slot_of(rx_expect_q)]);
  a_held_has_source : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held == (read_pending_q || stage_valid_q) && !(read_pending_q && stage_valid_q));
  a_held_next_present : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held && !next_is_expect |-> next_present);
  a_stage_not_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q |-> !present_q[slot_of(rx_deliver_q)]);
  a_read_from_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_pending_q |-> present_q[slot_of(rx_deliver_q)]);
  a_owed_adaptive : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(owed_q[LaneAdaptive]) <= Cfg.AdaptiveCredits);
  a_owed_escape : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(owed_q[LaneEscape]) <= Cfg.EscapeCredits);
  a_owed_control : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(owed_q[LaneControl]) <= Cfg.ControlCredits);
  a_nak_in_window : assert property (@(posedge clk_i) disable iff (!rst_ni)
    nak_req_o.valid |-> seq_distance(nak_req_o.first, rx_top_q) >=
                        seq_t'(nak_req_o.count_minus_one) + 1'b1);
  // verilog_format: on

  // Payload kept for each number, and the credits seen and paid since the last link reset
  payload_t    kept_q[SeqSpace];
  seq_t        passed_seq_q;
  int unsigned seen_total_q[NumLanes];
  int unsigned paid_total_q[NumLanes];

  always_ff @(posedge clk_i) begin
    if (kept) begin
      kept_q[seq] <= flit_i.payload;
    end
    if (pass) begin
      passed_seq_q <= rx_deliver_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_total_q <= '{default: 0};
      paid_total_q <= '{default: 0};
    end else if (link_reset_i) begin
      seen_total_q <= '{default: 0};
      paid_total_q <= '{default: 0};
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (good) begin
          seen_total_q[lane] <= seen_total_q[lane] + int'(credit_step[lane]);
        end
        paid_total_q[lane] <= paid_total_q[lane] + int'(credit_pulse[lane]);
      end
    end
  end

  // verilog_format: off
  a_pass_in_place : assert property (@(posedge clk_i) disable iff (!rst_ni)
    router_valid_q |-> router_payload_q == kept_q[passed_seq_q]);
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_credit_check
    a_credits_conserved : assert property (@(posedge clk_i) disable iff (!rst_ni)
      paid_total_q[lane] + int'(owed_q[lane]) == seen_total_q[lane]);
    a_owed_paid : assert property (@(posedge clk_i) disable iff (!rst_ni)
      owed_q[lane] != '0 && link_up_i && !link_reset_i |=> router_credit_q[lane]);
  end
  // verilog_format: on
`endif

endmodule
