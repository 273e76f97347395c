// Receiver: classification, receive buffer, acknowledgments and probes
//
// Every engine packet from egress is classified on its head flit and acted on
// at its last flit. Data of the open phase, and early data of the next one,
// are written into a free slot of the receive buffer as they arrive, and the
// slot goes into the open or early map at the last flit once the length,
// duplicate and room checks pass on current state. The combine path reads the
// open map in sequence order, and every slot it frees moves the consumed count
// that caps the acknowledged count.
module kz_ar_rx
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter kz_ar_cfg_t Cfg       = KzArDefaultCfg,
  parameter type        rd_req_t  = kz_ar_rd_req_t,
  parameter type        rd_data_t = kz_ar_rd_data_t,
  parameter type        wr_req_t  = kz_ar_wr_req_t,
  parameter type        wr_data_t = kz_ar_wr_data_t
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // Port
  input  kz_ar_flit_t                     eng_rx_i,
  input  logic                            eng_rx_first_i,
  input  logic                            eng_rx_valid_i,
  output logic                            eng_rx_ready_o,
  // Registers, only part of the communicator and the times are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  kz_ar_settings_t                 settings_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // Scheduler
  input  kz_ar_phase_t                    phase_i,
  input  logic                            stop_i,
  input  logic                            halted_i,
  input  coll_t                           halt_coll_i,
  input  cause_e                          halt_cause_i,
  input  kz_ar_phase_id_t                 early_i,
  input  coll_t                           next_coll_i,
  input  kz_ar_phase_id_t                 next_first_i,
  input  logic            [NumPhases-1:0] finished_i,
  // Only the collective numbers of these are compared, answers need no valid
  /* verilator lint_off UNUSEDSIGNAL */
  input  kz_ar_phase_id_t                 cur_i,
  input  kz_ar_phase_id_t                 done_last_i,
  input  kz_ar_phase_id_t                 done_prev_i,
  input  kz_ar_phase_id_t                 answer_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                            recv_done_o,
  output kz_ar_error_t                    error_o,
  output kz_ar_abort_in_t                 abort_o,
  // Transmitter
  output kz_ar_reply_t                    reply_o,
  output kz_ar_ctrl_t                     ctrl_o,
  output logic                            ctrl_valid_o,
  input  logic                            ctrl_ready_i,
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
  input  rd_data_t                        rd_data_i,
  input  logic                            rd_data_valid_i,
  output logic                            rd_data_ready_o,
  output wr_req_t                         wr_req_o,
  output logic                            wr_req_valid_o,
  input  logic                            wr_req_ready_i,
  output wr_data_t                        wr_data_o,
  output logic                            wr_data_valid_o,
  input  logic                            wr_data_ready_i,
  input  logic                            wr_done_i,
  // Counters
  output kz_ar_events_t                   events_o
);

  localparam int unsigned Slots = Cfg.RecvSlots;
  localparam int unsigned Window = Cfg.Window;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned EarlyWidth = $clog2(Window);
  localparam int unsigned HeldWidth = $clog2(Window + 1);
  localparam int unsigned BufWords = Slots * FlitsPerPiece;
  localparam int unsigned BufAddrWidth = $clog2(BufWords);
  localparam int unsigned BodyWidth = FlitIdxWidth + 2;
  localparam int unsigned SrcLsb = NodeWidth;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [Slots-1:0] slot_mask_t;
  typedef logic [Window-1:0] early_mask_t;
  typedef logic [SlotWidth:0] run_t;
  typedef logic [HeldWidth-1:0] held_t;
  typedef logic [BodyWidth-1:0] body_t;
  typedef logic [EarlyWidth+1:0] ahead_t;

  if (Slots != 2 * Window || Slots != AckBitmapWidth || Slots != 1 << SlotWidth) begin : g_bad_size
    $error("kz_ar_rx: the receive buffer must hold two windows and match the ack bitmap");
  end

  // What the last flit of a packet does
  typedef enum logic [3:0] {
    ActDrop,
    ActOpen,
    ActEarly,
    ActFinished,
    ActWait,
    ActStale,
    ActAbortAnswer,
    ActProbeAnswer,
    ActReply,
    ActAbortIn,
    ActAnswerIn
  } action_e;

  typedef struct packed {
    action_e     action;
    kz_ar_head_t head;
    node_t       src;
    logic        data_kind;
    logic        ctrl_kind;
    logic        dup_hint;
    logic        has_slot;
    slot_t       slot;
    logic        len_known;
    body_t       expect_flits;
    cause_e      abort_cause;
  } packet_t;

  // Slots named by the selected entries of the early map
  function automatic slot_mask_t slots_of(input slot_t [Window-1:0] map, input early_mask_t sel);
    slot_mask_t mask;
    mask = '0;
    for (int i = 0; i < Window; i++) begin
      if (sel[i]) begin
        mask[map[i]] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic slot_t lowest_free(input slot_mask_t free);
    slot_t index;
    index = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (free[i]) begin
        index = slot_t'(i);
      end
    end
    return index;
  endfunction

  // Input register
  logic        in_valid_q;
  logic        in_first_q;
  kz_ar_flit_t in_q;

  assign eng_rx_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
    end else begin
      in_valid_q <= eng_rx_valid_i;
      if (eng_rx_valid_i) begin
        in_first_q <= eng_rx_first_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (eng_rx_valid_i) begin
      in_q <= eng_rx_i;
    end
  end

  // Open stream state
  logic                     open_q;
  logic                     dead_q;
  seq_t                     consumed_q;
  seq_t                     count_q;
  run_t                     run_q;
  seq_t                     advertised;
  slot_mask_t               stored_q;
  slot_t       [ Slots-1:0] map_q;
  logic                     all_stored_q;

  // Early map and slots
  early_mask_t              early_stored_q;
  slot_t       [Window-1:0] early_map_q;
  held_t                    early_held_q;
  coll_t                    early_coll_q;
  phase_e                   early_phase_q;
  slot_mask_t               free_q;
  slot_t                    pick_q;
  logic                     pick_valid_q;
  ahead_t                   ahead_q;
  seq_t                     advertised_ahead;

  assign advertised_ahead = advertised - consumed_q;

  // Packet in flight
  packet_t     pkt_q;
  logic        pkt_live_q;
  logic        pkt_opened_q;
  logic        pkt_stopped_q;
  logic        s2_valid_q;
  logic        s2_first_q;
  kz_ar_flit_t s2_q;
  body_t       body_q;

  logic        start;
  logic        open_active;
  logic        commit;
  step_t       combine_step;

  assign start = phase_i.valid && !open_q && !dead_q && !stop_i;
  assign open_active = open_q && phase_i.valid && !dead_q && !stop_i;

  // Head decode
  kz_ar_head_t              head;
  // The step of a data packet is not checked
  /* verilator lint_off UNUSEDSIGNAL */
  kz_ar_data_fields_t       head_data;
  /* verilator lint_on UNUSEDSIGNAL */
  node_t                    head_src;
  logic               [2:0] head_kind;
  seq_t                     seq_offset;
  logic                     head_valid;
  logic                     halt_hit;
  logic                     open_hit;
  logic                     early_hit;
  logic                     finished_hit;
  logic                     wait_hit;
  logic               [7:0] finished_phases;
  logic                     seq_in_stream;
  logic                     seq_in_window;
  logic                     seq_below;
  logic                     seq_early;

  assign head = head_of(in_q.data);
  assign head_data = kz_ar_data_fields_t'(head.fields);
  assign head_src = node_t'(in_q.data[SrcLsb+:NodeWidth]);
  assign head_kind = 3'(head.kind);
  assign head_valid = in_valid_q && in_first_q;

  assign halt_hit = !coll_after(halt_coll_i, head.coll);
  assign open_hit = open_active && head.coll == phase_i.coll && head.phase == phase_i.phase;
  assign early_hit = (early_i.valid && head.coll == early_i.coll && head.phase == early_i.phase) ||
      (next_first_i.valid && head.coll == next_first_i.coll &&
       head.phase == next_first_i.phase);
  assign finished_phases = 8'(finished_i);
  assign finished_hit = (cur_i.valid && head.coll == cur_i.coll && finished_phases[head.phase]) ||
      (done_last_i.valid && head.coll == done_last_i.coll) ||
      (done_prev_i.valid && head.coll == done_prev_i.coll);
  assign wait_hit = (cur_i.valid && head.coll == cur_i.coll) || head.coll == next_coll_i;

  assign seq_offset = head_data.seq - consumed_q;
  assign seq_below = seq_offset[SeqWidth-1];
  assign seq_in_window = seq_offset < seq_t'(Slots);
  assign seq_in_stream = head_data.seq < phase_i.recv_total;
  assign seq_early = head_data.seq < seq_t'(Window);

  // Classification
  action_e head_action;
  cause_e  head_abort_cause;

  always_comb begin
    head_action = ActDrop;
    head_abort_cause = halt_cause_i;
    if (head_kind > 3'(KindAbort)) begin
      head_action = ActStale;
    end else if (!settings_i.enable) begin
      head_abort_cause = CauseDisabled;
      if (head.kind == KindData || head.kind == KindProbe) begin
        head_action = ActAbortAnswer;
      end
    end else begin
      unique case (head.kind)
        KindData: begin
          if (halted_i || stop_i) begin
            head_action = halt_hit ? ActAbortAnswer : ActStale;
          end else if (open_hit) begin
            head_action = (seq_in_stream && (seq_below || seq_in_window)) ? ActOpen : ActStale;
          end else if (early_hit) begin
            head_action = seq_early ? ActEarly : ActStale;
          end else if (finished_hit) begin
            head_action = ActFinished;
          end else if (wait_hit) begin
            head_action = ActWait;
          end else begin
            head_action = ActStale;
          end
        end
        KindProbe: begin
          if (halted_i) begin
            head_action = halt_hit ? ActAbortAnswer : ActDrop;
          end else begin
            head_action = ActProbeAnswer;
          end
        end
        KindAck, KindWait: head_action = ActReply;
        KindAnswer: head_action = ActAnswerIn;
        KindAbort: head_action = ActAbortIn;
        default: head_action = ActStale;
      endcase
    end
  end

  // A slot is taken for every data packet that may be stored. A one-flit data
  // packet takes none, because the pick register only catches up a cycle later.
  logic    reserve;
  logic    open_held;
  logic    early_held;
  packet_t head_packet;

  assign open_held = stored_q[slot_t'(head_data.seq)];
  assign early_held = early_stored_q[EarlyWidth'(head_data.seq)];

  assign reserve = head_valid && !in_q.last && pick_valid_q &&
      (head_action == ActOpen || head_action == ActEarly);

  always_comb begin
    head_packet = '0;
    head_packet.action = head_action;
    head_packet.head = head;
    head_packet.src = head_src;
    head_packet.data_kind = head.kind == KindData;
    head_packet.ctrl_kind = head_kind != 3'(KindData) && head_kind <= 3'(KindAbort);
    head_packet.dup_hint = head_action == ActOpen ? seq_below || open_held : early_held;
    head_packet.has_slot = reserve;
    head_packet.slot = pick_q;
    head_packet.len_known = phase_i.valid && head.coll == phase_i.coll;
    head_packet.expect_flits =
        body_t'(body_flits(piece_len(head_data.piece, phase_i.num_pieces, phase_i.last_len)));
    head_packet.abort_cause = head_abort_cause;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_q         <= '0;
      pkt_live_q    <= 1'b0;
      pkt_opened_q  <= 1'b0;
      pkt_stopped_q <= 1'b0;
    end else begin
      if (head_valid) begin
        pkt_q         <= head_packet;
        pkt_live_q    <= 1'b1;
        pkt_opened_q  <= start;
        pkt_stopped_q <= stop_i;
      end else begin
        if (commit) begin
          pkt_live_q <= 1'b0;
        end
        if (start) begin
          pkt_opened_q <= 1'b1;
        end
        if (stop_i) begin
          pkt_stopped_q <= 1'b1;
        end
      end
    end
  end

  // Second stage: buffer write and the decision at the last flit
  logic  buf_we;
  body_t body_count;

  assign commit = s2_valid_q && s2_q.last;
  assign buf_we = s2_valid_q && !s2_first_q && pkt_q.has_slot && !body_q[BodyWidth-1] &&
      body_q != body_t'(FlitsPerPiece);
  assign body_count = s2_first_q ? '0 : body_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
      body_q     <= '0;
    end else begin
      s2_valid_q <= in_valid_q;
      if (in_valid_q) begin
        s2_first_q <= in_first_q;
      end
      if (s2_valid_q) begin
        if (s2_first_q) begin
          body_q <= '0;
        end else if (body_q != body_t'(FlitsPerPiece + 1)) begin
          body_q <= body_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      s2_q <= in_q;
    end
  end

  // Checks repeated on current state
  /* verilator lint_off UNUSEDSIGNAL */
  kz_ar_data_fields_t pkt_data;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t              pkt_index;
  logic               len_ok;
  logic               open_now;
  logic               as_open;
  logic               as_early;
  logic               open_duplicate;
  logic               early_duplicate;
  seq_t               consumed_offset;
  logic               early_room;
  logic               early_same;

  assign pkt_data = kz_ar_data_fields_t'(pkt_q.head.fields);
  assign pkt_index = slot_t'(pkt_data.seq);
  assign len_ok = body_count != '0 && body_count <= body_t'(FlitsPerPiece) &&
      (!pkt_q.len_known || body_count == pkt_q.expect_flits);
  assign open_now = open_active && pkt_q.head.coll == phase_i.coll &&
      pkt_q.head.phase == phase_i.phase;

  // An early packet whose phase opened while it arrived joins the open map
  assign as_open = !pkt_stopped_q && ((pkt_q.action == ActOpen && !pkt_opened_q) ||
                                      (pkt_q.action == ActEarly && pkt_opened_q && open_now &&
                                       pkt_data.seq < phase_i.recv_total));
  assign as_early = !pkt_stopped_q && pkt_q.action == ActEarly && !pkt_opened_q;
  // A copy of a packet stored just before its head came, and consumed since,
  // is caught by the comparison with the consumed count
  assign consumed_offset = pkt_data.seq - consumed_q;
  assign open_duplicate = pkt_q.dup_hint || stored_q[pkt_index] || consumed_offset[SeqWidth-1];
  assign early_duplicate = pkt_q.dup_hint || early_stored_q[pkt_index[EarlyWidth-1:0]];
  assign early_same = early_held_q == '0 ||
      (pkt_q.head.coll == early_coll_q && pkt_q.head.phase == early_phase_q);
  assign early_room = 32'(early_held_q) + 32'(ahead_q) + 1 + Window <= Slots;

  // Outcome
  logic store_open;
  logic store_early;
  logic duplicate;
  logic early_dropped;
  logic stale;
  logic release_slot;
  logic send_wait;

  always_comb begin
    store_open    = 1'b0;
    store_early   = 1'b0;
    duplicate     = 1'b0;
    early_dropped = 1'b0;
    stale         = 1'b0;
    send_wait     = 1'b0;
    if (commit) begin
      if (as_open) begin
        // A copy of a stored packet is a duplicate also when it found no free
        // slot, which happens while the ack count is capped below it
        if (len_ok && open_duplicate) begin
          duplicate = 1'b1;
        end else if (!len_ok || !pkt_q.has_slot) begin
          stale = 1'b1;
        end else begin
          store_open = 1'b1;
        end
      end else if (as_early) begin
        if (!len_ok) begin
          stale = 1'b1;
        end else if (early_duplicate && early_same) begin
          // A resent early packet gets a wait, so that its sender does not
          // count our silence towards its retry limit
          duplicate = 1'b1;
          send_wait = 1'b1;
        end else if (pkt_q.has_slot && early_room && early_same) begin
          store_early = 1'b1;
        end else begin
          early_dropped = 1'b1;
          send_wait     = 1'b1;
        end
      end else begin
        stale = pkt_q.action == ActStale || (pkt_q.ctrl_kind && !s2_first_q);
        send_wait = pkt_q.action == ActWait;
      end
    end
  end

  // Control packets are one flit long, a longer one only counts as stale
  logic acting;

  assign acting = commit && (pkt_q.data_kind || s2_first_q);

  // The port delivers whole packets. A head that finds a packet unfinished
  // drops that packet and gives its slot back.
  assign release_slot = pkt_q.has_slot && ((commit && !store_open && !store_early) ||
                                           (head_valid && pkt_live_q && !commit));

  // One-shot control packets
  logic        oneshot;
  kz_ar_ctrl_t oneshot_ctrl;

  always_comb begin
    kz_ar_ack_fields_t   whole_ack;
    kz_ar_abort_fields_t abort_fields;
    whole_ack                  = '0;
    whole_ack.whole            = 1'b1;
    abort_fields               = '0;
    abort_fields.origin        = settings_i.comm.self;
    abort_fields.cause         = pkt_q.abort_cause;
    oneshot_ctrl               = '0;
    oneshot_ctrl.dest          = pkt_q.src;
    oneshot_ctrl.head.coll_bit = 1'b1;
    oneshot_ctrl.head.coll     = answer_i.coll;
    oneshot_ctrl.head.phase    = answer_i.phase;
    oneshot_ctrl.head.kind     = KindWait;
    oneshot                    = send_wait;
    if (acting) begin
      unique case (pkt_q.action)
        ActFinished: begin
          oneshot                  = 1'b1;
          oneshot_ctrl.head.kind   = KindAck;
          oneshot_ctrl.head.coll   = pkt_q.head.coll;
          oneshot_ctrl.head.phase  = pkt_q.head.phase;
          oneshot_ctrl.head.fields = whole_ack;
        end
        ActProbeAnswer: begin
          oneshot                = 1'b1;
          oneshot_ctrl.head.kind = KindAnswer;
        end
        ActAbortAnswer: begin
          oneshot                  = 1'b1;
          oneshot_ctrl.head.kind   = KindAbort;
          oneshot_ctrl.head.coll   = pkt_q.head.coll;
          oneshot_ctrl.head.phase  = pkt_q.head.phase;
          oneshot_ctrl.head.fields = abort_fields;
        end
        default: ;
      endcase
    end
  end

  // Consumption by the combine path
  logic  consume;
  slot_t consume_index;
  logic  walk;

  assign consume_index = slot_t'(consumed_q);
  assign walk = open_q && run_q != run_t'(Slots) && stored_q[slot_t'(count_q)];

  // Early slots that do not join the opening phase go back to the free mask. An
  // early packet kept in the cycle the phase opens joins the open map directly.
  early_mask_t stream_mask;
  early_mask_t converted;
  logic        late_join;

  assign late_join = start && store_early && stream_mask[pkt_index[EarlyWidth-1:0]] &&
      pkt_q.head.coll == phase_i.coll && pkt_q.head.phase == phase_i.phase;

  always_comb begin
    stream_mask = '1;
    if (phase_i.recv_total < seq_t'(Window)) begin
      stream_mask = early_mask_t'((1 << phase_i.recv_total[EarlyWidth-1:0]) - 1);
    end
    converted = '0;
    if (early_held_q != '0 && early_coll_q == phase_i.coll && early_phase_q == phase_i.phase) begin
      converted = early_stored_q & stream_mask;
    end
  end

  // Acknowledgments, probes and control packets
  logic answered;

  assign answered = acting && pkt_q.action == ActAnswerIn && pkt_q.src == phase_i.pred;

  kz_ar_rx_ack #(
    .Cfg(Cfg)
  ) u_ack (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .settings_i    (settings_i),
    .phase_i       (phase_i),
    .start_i       (start),
    .open_i        (open_active),
    .stop_i        (stop_i),
    .step_i        (combine_step),
    .consumed_i    (consumed_q),
    .run_i         (run_q),
    .stored_i      (stored_q),
    .early_held_i  (early_held_q),
    .all_stored_i  (all_stored_q),
    .store_i       (store_open),
    .duplicate_i   (duplicate && as_open),
    .answered_i    (answered),
    .held_at_open_i(converted != '0 || late_join),
    .early_busy_i  (pkt_live_q && pkt_q.action == ActEarly),
    .early_store_i (store_early),
    .advertised_o  (advertised),
    .oneshot_i     (oneshot),
    .oneshot_ctrl_i(oneshot_ctrl),
    .ctrl_o        (ctrl_o),
    .ctrl_valid_o  (ctrl_valid_o),
    .ctrl_ready_i  (ctrl_ready_i),
    .error_o       (error_o)
  );

  // Stream, map and slot state
  slot_mask_t consume_free;
  slot_mask_t discard_free;

  always_comb begin
    consume_free = '0;
    consume_free[map_q[consume_index]] = consume;
    discard_free = '0;
    if (start) begin
      discard_free = slots_of(early_map_q, early_stored_q & ~converted);
      if (store_early && !late_join) begin
        discard_free[pkt_q.slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= 1'b0;
      dead_q         <= 1'b0;
      consumed_q     <= '0;
      count_q        <= '0;
      run_q          <= '0;
      stored_q       <= '0;
      map_q          <= '0;
      all_stored_q   <= 1'b0;
      early_stored_q <= '0;
      early_map_q    <= '0;
      early_held_q   <= '0;
      early_coll_q   <= '0;
      early_phase_q  <= PhaseRsX;
      free_q         <= '1;
      pick_q         <= '0;
      pick_valid_q   <= 1'b0;
      ahead_q        <= '0;
    end else if (stop_i) begin
      open_q         <= 1'b0;
      dead_q         <= phase_i.valid;
      stored_q       <= '0;
      early_stored_q <= '0;
      early_held_q   <= '0;
      free_q         <= '1;
      pick_valid_q   <= 1'b0;
    end else begin
      // Free mask and the next slot to take
      free_q <= (free_q | consume_free | discard_free) & ~(slot_mask_t'(reserve) << pick_q);
      if (release_slot) begin
        free_q[pkt_q.slot] <= 1'b1;
      end
      pick_q       <= lowest_free(free_q);
      pick_valid_q <= free_q != '0;
      if (consumed_q > advertised) begin
        ahead_q <= '0;
      end else if (advertised_ahead > seq_t'(Window)) begin
        ahead_q <= ahead_t'(Window);
      end else begin
        ahead_q <= ahead_t'(advertised_ahead);
      end

      if (!phase_i.valid) begin
        open_q <= 1'b0;
        dead_q <= 1'b0;
      end

      if (start) begin
        // Early map becomes the open map
        open_q     <= 1'b1;
        consumed_q <= '0;
        count_q    <= '0;
        run_q      <= '0;
        stored_q   <= slot_mask_t'(converted);
        for (int i = 0; i < Slots; i++) begin
          map_q[i] <= early_map_q[i%Window];
        end
        if (late_join) begin
          stored_q[pkt_index] <= 1'b1;
          map_q[pkt_index]    <= pkt_q.slot;
        end
        all_stored_q   <= 1'b0;
        early_stored_q <= '0;
        early_held_q   <= '0;
      end else begin
        // Open stream
        if (consume) begin
          consumed_q <= consumed_q + 1'b1;
          stored_q[consume_index] <= 1'b0;
        end
        if (walk) begin
          count_q <= count_q + 1'b1;
        end
        if (walk && !consume) begin
          run_q <= run_q + 1'b1;
        end else if (consume && !walk) begin
          run_q <= run_q - 1'b1;
        end
        if (store_open) begin
          stored_q[pkt_index] <= 1'b1;
          map_q[pkt_index]    <= pkt_q.slot;
        end
        all_stored_q <= open_q && count_q == phase_i.recv_total;

        // Early map
        if (store_early) begin
          early_stored_q[pkt_index[EarlyWidth-1:0]] <= 1'b1;
          early_map_q[pkt_index[EarlyWidth-1:0]]    <= pkt_q.slot;
          early_held_q  <= early_held_q + 1'b1;
          early_coll_q  <= pkt_q.head.coll;
          early_phase_q <= pkt_q.head.phase;
        end
      end
    end
  end

  // Replies, aborts and counters
  kz_ar_reply_t    reply_q;
  kz_ar_abort_in_t abort_q;
  kz_ar_events_t   events_q;
  /* verilator lint_off UNUSEDSIGNAL */
  kz_ar_abort_fields_t pkt_abort;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pkt_abort = kz_ar_abort_fields_t'(pkt_q.head.fields);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reply_q  <= '0;
      abort_q  <= '0;
      events_q <= '0;
    end else begin
      reply_q.valid <= acting && pkt_q.action == ActReply;
      abort_q.valid <= acting && pkt_q.action == ActAbortIn;
      if (commit) begin
        reply_q.src <= pkt_q.src;
        reply_q.coll <= pkt_q.head.coll;
        reply_q.phase <= pkt_q.head.phase;
        reply_q.kind <= pkt_q.head.kind;
        reply_q.ack <= kz_ar_ack_fields_t'(pkt_q.head.fields);
        abort_q.coll <= pkt_q.head.coll;
        abort_q.cause <= pkt_abort.cause;
        abort_q.origin <= pkt_abort.origin;
        abort_q.src <= pkt_q.src;
      end
      events_q                  <= '0;
      events_q[CntDataRecv]     <= commit && pkt_q.data_kind;
      events_q[CntCtrlRecv]     <= commit && pkt_q.ctrl_kind;
      events_q[CntWaitRecv]     <= commit && pkt_q.ctrl_kind && pkt_q.head.kind == KindWait;
      events_q[CntProbeRecv]    <= commit && pkt_q.ctrl_kind && pkt_q.head.kind == KindProbe;
      events_q[CntDuplicate]    <= duplicate;
      events_q[CntEarlyKept]    <= store_early;
      events_q[CntEarlyDropped] <= early_dropped;
      events_q[CntStale]        <= stale;
    end
  end

  assign reply_o  = reply_q;
  assign abort_o  = abort_q;
  assign events_o = events_q;

  // Receive buffer
  logic [BufAddrWidth-1:0] buf_waddr;
  logic                    buf_re;
  logic [BufAddrWidth-1:0] buf_raddr;
  logic [   DataWidth-1:0] buf_rdata;

  assign buf_waddr = {pkt_q.slot, body_q[FlitIdxWidth-1:0]};

  kz_ram_1r1w #(
    .Words(BufWords),
    .Width(DataWidth)
  ) u_buffer (
    .clk_i  (clk_i),
    .we_i   (buf_we),
    .waddr_i(buf_waddr),
    .wdata_i(s2_q.data),
    .re_i   (buf_re),
    .raddr_i(buf_raddr),
    .rdata_o(buf_rdata)
  );

  // Combine path
  logic head_stored;

  assign head_stored = open_active && stored_q[consume_index];

  kz_ar_combine #(
    .Cfg      (Cfg),
    .rd_req_t (rd_req_t),
    .rd_data_t(rd_data_t),
    .wr_req_t (wr_req_t),
    .wr_data_t(wr_data_t)
  ) u_combine (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .phase_i        (phase_i),
    .start_i        (start),
    .stop_i         (stop_i),
    .head_stored_i  (head_stored),
    .head_slot_i    (map_q[consume_index]),
    .consume_o      (consume),
    .buf_re_o       (buf_re),
    .buf_raddr_o    (buf_raddr),
    .buf_rdata_i    (buf_rdata),
    .step_o         (combine_step),
    .recv_done_o    (recv_done_o),
    .fwd_o          (fwd_o),
    .fwd_seq_o      (fwd_seq_o),
    .fwd_valid_o    (fwd_valid_o),
    .fwd_ready_i    (fwd_ready_i),
    .fwd_room_i     (fwd_room_i),
    .produced_o     (produced_o),
    .rd_req_o       (rd_req_o),
    .rd_req_valid_o (rd_req_valid_o),
    .rd_req_ready_i (rd_req_ready_i),
    .rd_data_i      (rd_data_i),
    .rd_data_valid_i(rd_data_valid_i),
    .rd_data_ready_o(rd_data_ready_o),
    .wr_req_o       (wr_req_o),
    .wr_req_valid_o (wr_req_valid_o),
    .wr_req_ready_i (wr_req_ready_i),
    .wr_data_o      (wr_data_o),
    .wr_data_valid_o(wr_data_valid_o),
    .wr_data_ready_i(wr_data_ready_i),
    .wr_done_i      (wr_done_i)
  );

  // Assertions
`ifndef SYNTHESIS
  // Slots holding a packet of either map
  slot_mask_t held_slots;
  slot_mask_t reserved_slot;

  always_comb begin
    held_slots = '0;
    for (int i = 0; i < Slots; i++) begin
      if (stored_q[i]) begin
        held_slots[map_q[i]] = 1'b1;
      end
    end
    held_slots = held_slots | slots_of(early_map_q, early_stored_q);
    reserved_slot = '0;
    if (pkt_live_q && pkt_q.has_slot && !pkt_stopped_q) begin
      reserved_slot[pkt_q.slot] = 1'b1;
    end
  end

  // verilog_format: off
  a_whole_packets : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_q && !in_first_q |-> pkt_live_q);
  a_map_free_disjoint : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_slots & free_q) == '0);
  a_slot_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $countones(~free_q) == $countones(stored_q) + 32'(early_held_q) +
                           $countones(reserved_slot & ~held_slots));
  a_early_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $countones(early_stored_q) == 32'(early_held_q));
  a_reserve_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserve |-> free_q[pick_q]);
  a_read_stored : assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_re |-> head_stored && buf_raddr[BufAddrWidth-1:FlitIdxWidth] == map_q[consume_index]);
  a_write_not_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_we && buf_re |-> buf_waddr[BufAddrWidth-1:FlitIdxWidth] !=
                         buf_raddr[BufAddrWidth-1:FlitIdxWidth]);
  a_consume_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    consume |-> head_stored);
  a_count_ahead : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q - consumed_q == seq_t'(run_q));
  a_run_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(run_q) <= Slots);
  a_advertised_below_stored : assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q |-> advertised <= count_q);
  a_early_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(early_held_q) <= Window);
  a_window_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q && advertised >= consumed_q |->
    32'(early_held_q) + 32'(advertised - consumed_q) + Window <= Slots);
  // verilog_format: on
`endif

endmodule
