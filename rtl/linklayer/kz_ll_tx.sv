// Link layer transmitter: sequence numbers, replay buffer and the flit register
//
// Every router flit taken while link_up is high gets the next sequence number
// and is written into the replay buffer at the slot of its number, and it goes
// straight into the flit register when nothing older waits. Otherwise the flit
// for the next slot is chosen a cycle ahead (the oldest flit marked for replay
// by a NAK or the timer, else the next one in order), so that its buffer read
// is done when the lanes take the current flit. The flit register holds an idle
// flit whenever nothing else is ready, and its header carries our receiver's
// acknowledgment, the pending NAK and the credit running counts of every slot.
module kz_ll_tx
  import kz_pkg::*;
  import kz_ll_pkg::*;
#(
  parameter  kz_ll_cfg_t  Cfg            = KzLlDefaultCfg,
  parameter  type         flit_t         = kz_flit_t,
  parameter  type         credit_t       = kz_credit_t,
  localparam int unsigned OccupancyWidth = $clog2(Cfg.ReplayDepth + 1)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  flit_t                     router_flit_i,
  input  credit_t                   router_credit_i,
  input  logic                      link_up_i,
  input  logic                      link_reset_i,
  input  logic                      active_i,
  input  logic                      resume_i,
  input  seq_t                      resume_seq_i,
  input  kz_ll_peer_t               peer_i,
  input  seq_t                      rx_expect_i,
  input  kz_ll_nak_t                nak_req_i,
  input  logic                      flit_take_i,
  input  logic                      flit_done_i,
  input  kz_ll_settings_t           settings_i,
  output kz_ll_flit_t               flit_o,
  output logic                      resume_error_o,
  output logic                      replay_limit_o,
  output logic                      nak_sent_o,
  output logic                      nak_received_o,
  output logic                      replay_nak_o,
  output logic                      replay_timer_o,
  output logic                      flit_sent_o,
  output seq_t                      tx_next_o,
  output seq_t                      tx_ack_o,
  output logic [OccupancyWidth-1:0] occupancy_o
);

  localparam int unsigned Depth = Cfg.ReplayDepth;
  localparam int unsigned SlotWidth = $clog2(Depth);
  localparam int unsigned MaxOccupancy =
      Cfg.AdaptiveCredits + Cfg.EscapeCredits + Cfg.ControlCredits;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [Depth-1:0] slot_mask_t;
  typedef logic [ReplayTimeoutWidth-1:0] timer_t;
  typedef logic [ReplayLimitWidth-1:0] replay_count_t;

  // Flit chosen for the next load, read from the buffer in the meantime. A
  // forwarded pick is the router flit written in the cycle it was chosen, which
  // the buffer cannot return yet, so it comes from hold_q instead.
  typedef struct packed {
    logic valid;
    logic replay;
    logic forward;
    seq_t seq;
  } pick_t;

  // Data part of the flit register, the header fields have registers of their own
  typedef struct packed {
    logic     data;
    logic     nak_replay;
    seq_t     seq;
    payload_t payload;
  } body_t;

  typedef struct packed {
    logic  found;
    logic  wrap;
    slot_t slot;
  } oldest_t;

  // Oldest marked slot from the acknowledged one on, wrapping once. Marks are
  // cleared as their slots are freed, so every mark lies in the window, and the
  // search needs neither a rotation nor the window's length.
  function automatic oldest_t oldest_marked(input slot_mask_t marks, input slot_t first);
    slot_mask_t upper;
    oldest_t    oldest;
    upper  = marks & ~((slot_mask_t'(1) << first) - 1'b1);
    oldest = '0;
    for (int slot = Depth - 1; slot >= 0; slot--) begin
      if (marks[slot]) begin
        oldest.found = 1'b1;
        oldest.wrap  = 1'b1;
        oldest.slot  = slot_t'(slot);
      end
    end
    for (int slot = Depth - 1; slot >= 0; slot--) begin
      if (upper[slot]) begin
        oldest.wrap = 1'b0;
        oldest.slot = slot_t'(slot);
      end
    end
    return oldest;
  endfunction

  seq_t           tx_ack_q;
  seq_t           tx_send_q;
  seq_t           tx_next_q;
  slot_mask_t     mark_q;
  pick_t          pick_q;
  body_t          body_q;
  payload_t       hold_q;
  seq_t           ack_q;
  kz_ll_nak_t     nak_q;
  kz_ll_credits_t credit_q;
  timer_t         timer_q;
  replay_count_t  replay_count_q;
  logic           timer_mark_q;

  seq_t           tx_ack_d;
  seq_t           tx_send_d;
  seq_t           tx_next_d;
  slot_mask_t     mark_d;
  pick_t          pick_d;
  body_t          body_d;

  payload_t       router_payload;
  logic           router_write;
  seq_t           sent_count;
  seq_t           stored_count;
  slot_t          ack_slot;
  logic           pick_live;
  logic           load;
  logic           load_pick;
  logic           load_replay;
  logic           bypass;
  logic           advance;
  payload_t       ram_rdata;
  payload_t       pick_payload;
  logic           ack_accepted;
  logic           ack_beyond;
  logic           progress;
  logic           resume_in_range;
  logic           resume;
  slot_mask_t     nak_mask;
  slot_mask_t     freed_mask;
  slot_mask_t     pick_onehot;
  oldest_t        oldest_all;
  oldest_t        oldest_other;
  oldest_t        oldest;
  logic           timer_expired;
  logic           timer_mark;
  logic           limit_reached;
  logic           nak_marks_ack;
  logic           replay_for_nak;
  logic           lanes_nak_replay_q;
  logic           lanes_nak_q;
  logic           sending_nak_replay;
  logic           sending_nak;

  logic           resume_error_q;
  logic           replay_limit_q;
  logic           nak_sent_q;
  logic           nak_received_q;
  logic           replay_nak_q;
  logic           replay_timer_q;
  logic           flit_sent_q;

  kz_ll_flit_t         flit_checked;
  logic [CrcWidth-1:0] flit_crc;

  // Router side
  assign router_payload = payload_t'(router_flit_i);
  assign router_write = link_up_i && router_flit_i.valid;

  // Window of the sequence numbers
  assign sent_count = seq_distance(tx_ack_q, tx_send_q);
  assign stored_count = seq_distance(tx_ack_q, tx_next_q);
  assign ack_slot = tx_ack_q[SlotWidth-1:0];

  // Load of the flit register. A replay pick made a cycle ago is dropped when
  // the acknowledgment has passed it since, and an idle flit gives way to any
  // flit that is ready without waiting for a take.
  assign pick_live = pick_q.valid &&
      (!pick_q.replay || seq_distance(tx_ack_q, pick_q.seq) < sent_count);
  assign load = active_i && (flit_take_i || !body_q.data);
  assign load_pick = load && pick_live;
  assign load_replay = load_pick && pick_q.replay;
  assign bypass = load && !pick_q.valid && router_write && tx_send_q == tx_next_q;
  assign advance = (load_pick && !pick_q.replay) || bypass;
  assign pick_payload = pick_q.forward ? hold_q : ram_rdata;

  // Acknowledgment and resume. After a retrain the partner can acknowledge
  // flits that it held before and that we have not sent again yet. Such an ack
  // frees them and moves tx_send past them, because their credits come back in
  // the same flit and the router may fill their slots at once.
  assign ack_accepted = peer_i.valid && seq_distance(tx_ack_q, peer_i.ack) <= stored_count;
  assign ack_beyond = ack_accepted && seq_distance(tx_ack_q, peer_i.ack) > sent_count;
  // Every ack lies in the window (a_ack_in_window), so progress needs only the
  // compare, which keeps the window check off the timer's paths
  assign progress = peer_i.valid && peer_i.ack != tx_ack_q;
  assign resume_in_range = seq_distance(tx_ack_q, resume_seq_i) <= stored_count;
  assign resume = resume_i && resume_in_range;

  always_comb begin
    tx_next_d = tx_next_q + seq_t'(router_write);
    tx_send_d = ack_beyond ? peer_i.ack : tx_send_q + seq_t'(advance);
    tx_ack_d  = ack_accepted ? peer_i.ack : tx_ack_q;
    if (resume) begin
      tx_ack_d  = resume_seq_i;
      tx_send_d = resume_seq_i;
    end
    if (link_reset_i) begin
      tx_next_d = '0;
      tx_send_d = '0;
      tx_ack_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_ack_q  <= '0;
      tx_send_q <= '0;
      tx_next_q <= '0;
    end else begin
      tx_ack_q  <= tx_ack_d;
      tx_send_q <= tx_send_d;
      tx_next_q <= tx_next_d;
    end
  end

  // NAKed numbers still in the window, against the acknowledgment before this
  // cycle's, and the slots that this cycle's acknowledgment frees. The ack is
  // taken first, so a NAK never marks a freed slot.
  always_comb begin
    seq_t nak_start;
    nak_start = seq_distance(tx_ack_q, peer_i.nak.first);
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      slot_t slot_offset;
      seq_t  offset;
      slot_offset = slot_t'(slot) - ack_slot;
      offset = seq_t'(slot_offset);
      freed_mask[slot] = ack_accepted && offset < seq_distance(tx_ack_q, peer_i.ack);
      nak_mask[slot] = peer_i.valid && peer_i.nak.valid && offset < sent_count &&
        seq_distance(nak_start, offset) <= seq_t'(peer_i.nak.count_minus_one);
    end
  end

  // Replay timer
  assign timer_expired = active_i && tx_ack_q != tx_send_q && !progress &&
      ({1'b0, timer_q} + 1'b1) >= {1'b0, settings_i.replay_timeout};
  assign limit_reached = replay_count_q >= settings_i.replay_limit;
  assign timer_mark = timer_expired && !limit_reached;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q        <= '0;
      replay_count_q <= '0;
    end else if (link_reset_i || resume || progress || tx_ack_q == tx_send_q) begin
      timer_q        <= '0;
      replay_count_q <= '0;
    end else if (timer_expired) begin
      timer_q        <= '0;
      replay_count_q <= limit_reached ? '0 : replay_count_q + 1'b1;
    end else if (active_i) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // Replay marks. Loading a replay clears its mark even when a NAK names it in
  // the same cycle, because that load serves the NAK.
  always_comb begin
    mark_d = (mark_q | nak_mask) & ~freed_mask;
    if (timer_mark) begin
      mark_d[ack_slot] = 1'b1;
    end
    if (load_replay) begin
      mark_d[pick_q.seq[SlotWidth-1:0]] = 1'b0;
    end
    if (router_write) begin
      mark_d[tx_next_q[SlotWidth-1:0]] = 1'b0;
    end
    if (link_reset_i || resume) begin
      mark_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else begin
      mark_q <= mark_d;
    end
  end

  // Whether the mark on tx_ack came from the timer alone, for the counters. A
  // NAK that names the flit in the cycle of its load is served by that load.
  assign nak_marks_ack = nak_mask[ack_slot];
  assign replay_for_nak = load_replay &&
      (!(timer_mark_q && pick_q.seq == tx_ack_q) || (nak_marks_ack && !progress));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_mark_q <= 1'b0;
    end else if (link_reset_i || resume || progress || nak_marks_ack) begin
      timer_mark_q <= 1'b0;
    end else if (load_replay && pick_q.seq == tx_ack_q) begin
      timer_mark_q <= 1'b0;
    end else if (timer_mark && !mark_q[ack_slot]) begin
      timer_mark_q <= 1'b1;
    end
  end

  // Next pick. Both searches run on the registered marks, and the take only
  // selects between them, so the lanes' take stays off the search.
  always_comb begin
    pick_onehot = '0;
    pick_onehot[pick_q.seq[SlotWidth-1:0]] = 1'b1;
  end

  assign oldest_all = oldest_marked(mark_q, ack_slot);
  assign oldest_other = oldest_marked(mark_q & ~pick_onehot, ack_slot);
  assign oldest = load_replay ? oldest_other : oldest_all;

  always_comb begin
    pick_d = '0;
    if (oldest.found && !resume) begin
      pick_d.valid  = 1'b1;
      pick_d.replay = 1'b1;
      pick_d.seq    = {tx_ack_q[SeqWidth-1] ^ oldest.wrap, oldest.slot};
    end else if (tx_send_d != tx_next_d) begin
      pick_d.valid   = 1'b1;
      pick_d.forward = tx_send_d == tx_next_q;
      pick_d.seq     = tx_send_d;
    end
    if (link_reset_i) begin
      pick_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
    end else begin
      pick_q <= pick_d;
    end
  end

  // Replay buffer. A pick is read again in every cycle until it is loaded, so
  // the read data always belongs to pick_q. The read and write slots never
  // meet, because the window holds fewer flits than the buffer has slots.
  kz_ram_1r1w #(
    .Words(Depth),
    .Width(PayloadBits)
  ) u_buffer (
    .clk_i  (clk_i),
    .we_i   (router_write),
    .waddr_i(tx_next_q[SlotWidth-1:0]),
    .wdata_i(router_payload),
    .re_i   (pick_d.valid && !pick_d.forward),
    .raddr_i(pick_d.seq[SlotWidth-1:0]),
    .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i) begin
    hold_q <= router_payload;
  end

  // Flit register body. An idle body keeps the number of the next new flit.
  always_comb begin
    body_d = body_q;
    if (link_reset_i || resume) begin
      body_d = '{data: 1'b0, nak_replay: 1'b0, seq: tx_send_d, payload: '0};
    end else if (load_pick) begin
      body_d = '{data: 1'b1, nak_replay: replay_for_nak, seq: pick_q.seq, payload: pick_payload};
    end else if (bypass) begin
      body_d = '{data: 1'b1, nak_replay: 1'b0, seq: tx_next_q, payload: router_payload};
    end else if (load || !body_q.data) begin
      body_d = '{data: 1'b0, nak_replay: 1'b0, seq: tx_send_d, payload: '0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_q <= '0;
    end else begin
      body_q <= body_d;
    end
  end

  // Header registers, refreshed every cycle. A NAK request that finds one
  // still pending replaces it, and the receiver's repeat covers the older range.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= '0;
      nak_q <= '0;
    end else if (link_reset_i) begin
      ack_q <= '0;
      nak_q <= '0;
    end else begin
      ack_q <= rx_expect_i;
      if (nak_req_i.valid) begin
        nak_q <= nak_req_i;
      end else if (flit_take_i) begin
        nak_q <= '0;
      end
    end
  end

  // Credit running counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (link_reset_i) begin
      credit_q <= '0;
    end else if (link_up_i) begin
      credit_q.adaptive <= credit_q.adaptive + AdaptiveCountWidth'(
          router_credit_i.credit[LaneAdaptive]);
      credit_q.escape <= credit_q.escape + EscapeCountWidth'(router_credit_i.credit[LaneEscape]);
      credit_q.control <= credit_q.control + ControlCountWidth'(
          router_credit_i.credit[LaneControl]);
    end
  end

  // Link flit
  always_comb begin
    flit_checked         = '0;
    flit_checked.kind    = body_q.data ? FlitData : FlitIdle;
    flit_checked.seq     = body_q.seq;
    flit_checked.ack     = ack_q;
    flit_checked.nak     = nak_q;
    flit_checked.credits = credit_q;
    flit_checked.payload = body_q.payload;
  end

  kz_ll_crc u_crc (
    .data_i(flit_checked[CheckedBits-1:0]),
    .crc_o (flit_crc)
  );

  always_comb begin
    flit_o     = flit_checked;
    flit_o.crc = flit_crc;
  end

  // Flit on the lanes. At x2 and x1 its last chunk leaves after the take, and
  // only then does it count as sent.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_nak_replay_q <= 1'b0;
      lanes_nak_q        <= 1'b0;
    end else if (flit_take_i) begin
      lanes_nak_replay_q <= body_q.data && body_q.nak_replay;
      lanes_nak_q        <= nak_q.valid;
    end
  end

  assign sending_nak_replay = flit_take_i ? body_q.data && body_q.nak_replay : lanes_nak_replay_q;
  assign sending_nak = flit_take_i ? nak_q.valid : lanes_nak_q;

  // Events and results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_error_q <= 1'b0;
      replay_limit_q <= 1'b0;
      nak_sent_q     <= 1'b0;
      nak_received_q <= 1'b0;
      replay_nak_q   <= 1'b0;
      replay_timer_q <= 1'b0;
      flit_sent_q    <= 1'b0;
    end else begin
      resume_error_q <= resume_i && !resume_in_range && !link_reset_i;
      replay_limit_q <= timer_expired && limit_reached && !link_reset_i;
      nak_sent_q     <= flit_done_i && sending_nak;
      nak_received_q <= peer_i.valid && peer_i.nak.valid;
      replay_nak_q   <= flit_done_i && sending_nak_replay;
      replay_timer_q <= timer_mark;
      flit_sent_q    <= router_write;
    end
  end

  assign resume_error_o = resume_error_q;
  assign replay_limit_o = replay_limit_q;
  // A down set replaces the chunks in the cycle the controller decides to go
  // down, so the link reset that follows withdraws a flit counted in it
  assign nak_sent_o = nak_sent_q && !link_reset_i;
  assign nak_received_o = nak_received_q;
  assign replay_nak_o = replay_nak_q && !link_reset_i;
  assign replay_timer_o = replay_timer_q;
  assign flit_sent_o = flit_sent_q;
  assign tx_next_o = tx_next_q;
  assign tx_ack_o = tx_ack_q;
  assign occupancy_o = OccupancyWidth'(stored_count);

  // Only the replay settings are used here
  /* verilator lint_off UNUSEDSIGNAL */
  kz_ll_settings_t settings_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign settings_unused = settings_i;

  // Assertions
`ifndef SYNTHESIS
  localparam bit DepthFits = Depth == (1 << SlotWidth) && Depth == Window &&
      MaxOccupancy < Depth;

  initial begin
    a_depth_fits :
    assert (DepthFits)
    else $fatal(1, "replay depth must be half the sequence space and above the credits");
  end

  a_occupancy_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stored_count <= seq_t'(MaxOccupancy));
  a_window_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sent_count <= stored_count && stored_count <= seq_t'(Depth));
  a_replay_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_replay |-> seq_distance(tx_ack_q, pick_q.seq) < sent_count);
  // Acks come in order over the link, and a resume takes the partner's own number
  a_ack_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    peer_i.valid && !link_reset_i |-> seq_distance(tx_ack_q, peer_i.ack) <= stored_count);
  a_take_while_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flit_take_i |-> active_i);
  a_no_flit_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    router_write |-> stored_count < seq_t'(Depth));
  a_resume_not_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resume_i |-> !flit_take_i);
  a_in_order_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_q.valid && !pick_q.replay |-> pick_q.seq == tx_send_q);
  a_pick_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_pick |-> !$isunknown(pick_payload));
  a_flit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(flit_o));
  a_idle_payload_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !body_q.data |-> body_q.payload == '0);
  a_idle_seq_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !body_q.data |-> body_q.seq == tx_send_q);
  a_nak_replay_is_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) body_q.nak_replay |-> body_q.data);

  // Freed and NAKed slots, found by walking the window's numbers
  slot_mask_t freed_expected;
  slot_mask_t nak_expected;
  slot_mask_t nak_kept;

  always_comb begin
    freed_expected = '0;
    nak_expected   = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      seq_t  number;
      slot_t slot;
      logic  named;
      number = tx_ack_q + seq_t'(index);
      slot   = number[SlotWidth-1:0];
      named  = seq_distance(peer_i.nak.first, number) <= seq_t'(peer_i.nak.count_minus_one);
      freed_expected[slot] = ack_accepted && seq_t'(index) < seq_distance(tx_ack_q, peer_i.ack);
      nak_expected[slot] = peer_i.valid && peer_i.nak.valid && seq_t'(index) < sent_count &&
        !freed_expected[slot] && named;
    end
  end

  always_comb begin
    nak_kept = mark_q;
    if (body_q.data && body_q.nak_replay) begin
      nak_kept[body_q.seq[SlotWidth-1:0]] = 1'b1;
    end
  end

  a_freed_below_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) freed_mask == freed_expected);
  a_nak_marks_named :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (nak_mask & ~freed_mask) == nak_expected);
  // A NAKed flit stays marked unless the flit register took it as a NAK replay
  a_nak_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !link_reset_i && !resume |=> ($past(nak_mask & ~freed_mask) & ~nak_kept) == '0);

  // Window and payloads as the partner and the router see them
  payload_t written_q[SeqSpace];
  seq_t     sent_top_q;
  logic     sending;

  assign sending = flit_take_i && body_q.data;

  // Resends whose last chunk has left the lanes
  logic lanes_resend_q;
  logic resend_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_resend_q <= 1'b0;
    end else if (flit_take_i) begin
      lanes_resend_q <= sending && body_q.seq != sent_top_q;
    end
  end

  assign resend_done = flit_done_i &&
      (flit_take_i ? sending && body_q.seq != sent_top_q : lanes_resend_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_top_q <= '0;
    end else if (link_reset_i) begin
      sent_top_q <= '0;
    end else if (sending && body_q.seq == sent_top_q) begin
      sent_top_q <= sent_top_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (router_write) begin
      written_q[tx_next_q] <= router_payload;
    end
  end

  a_ack_from_partner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !link_reset_i |=> tx_ack_q == $past(resume ? resume_seq_i : peer_i.valid ? peer_i.ack : tx_ack_q));
  a_next_from_router :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !link_reset_i |=> tx_next_q == $past(tx_next_q) + seq_t'($past(router_write)));
  a_load_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (load_pick || bypass) && !link_reset_i && !resume |->
      seq_distance(tx_ack_q, body_d.seq) < seq_distance(tx_ack_q, tx_next_d));
  a_sent_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sending |-> body_q.payload == written_q[body_q.seq]);
  a_sent_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sending |-> seq_distance(body_q.seq, sent_top_q) < seq_t'(Window));
  a_replay_nak_on_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    replay_nak_o |-> $past(resend_done) && !link_reset_i);
  a_counts_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !link_reset_i && link_up_i |=>
      credit_q.adaptive == $past(credit_q.adaptive) + $past(router_credit_i.credit[LaneAdaptive]) &&
      credit_q.escape == $past(credit_q.escape) + $past(router_credit_i.credit[LaneEscape]) &&
      credit_q.control == $past(credit_q.control) + $past(router_credit_i.credit[LaneControl]));
`endif

endmodule
