// Receiver acknowledgments, probes and control packets
//
// The open stream's ack is built from a registered snapshot of the stream state
// and goes out when the snapshot differs from the last ack sent and the
// coalescing time has passed, or at once for a duplicate, the phase's last
// packet or early packets held at phase open. One-shot answers from the packet
// path take the control output register when it is free and are dropped
// otherwise. The receive timeout sends probes to the predecessor and raises the
// probe limit error.
module kz_ar_rx_ack
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter  kz_ar_cfg_t  Cfg       = KzArDefaultCfg,
  localparam int unsigned Slots     = Cfg.RecvSlots,
  localparam int unsigned SlotWidth = $clog2(Slots),
  localparam int unsigned HeldWidth = $clog2(Cfg.Window + 1)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // Only the times and limits are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  kz_ar_settings_t                 settings_i,
  input  kz_ar_phase_t                    phase_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                            start_i,
  input  logic                            open_i,
  input  logic                            stop_i,
  input  step_t                           step_i,
  // Open stream
  input  seq_t                            consumed_i,
  input  logic            [  SlotWidth:0] run_i,
  input  logic            [    Slots-1:0] stored_i,
  input  logic            [HeldWidth-1:0] early_held_i,
  input  logic                            all_stored_i,
  input  logic                            store_i,
  input  logic                            duplicate_i,
  input  logic                            answered_i,
  input  logic                            held_at_open_i,
  input  logic                            early_busy_i,
  input  logic                            early_store_i,
  output seq_t                            advertised_o,
  // One-shot control packets
  input  logic                            oneshot_i,
  input  kz_ar_ctrl_t                     oneshot_ctrl_i,
  // Transmitter and scheduler
  output kz_ar_ctrl_t                     ctrl_o,
  output logic                            ctrl_valid_o,
  input  logic                            ctrl_ready_i,
  output kz_ar_error_t                    error_o
);

  localparam int unsigned Window = Cfg.Window;

  typedef logic [SlotWidth:0] run_t;

  // Offset of the ack count above the consumed count, capped to keep a window
  // of slots free for the open stream
  run_t cap_offset;
  logic capped;
  run_t ack_offset;

  assign cap_offset = run_t'(Window) - run_t'(early_held_i);
  assign capped = run_i > cap_offset;
  assign ack_offset = capped ? cap_offset : run_i;

  // Acknowledgment snapshot, from registers only. Its count is never above the
  // packets stored in order, and it stays true while it ages.
  seq_t                      snap_count_q;
  logic [AckBitmapWidth-1:0] snap_bitmap_q;

  always_ff @(posedge clk_i) begin
    logic [AckBitmapWidth-1:0] rotated;
    logic [     SlotWidth-1:0] base;
    base = SlotWidth'(consumed_i) + SlotWidth'(ack_offset) + 1'b1;
    rotated = AckBitmapWidth'({stored_i, stored_i} >> base);
    snap_count_q  <= consumed_i + seq_t'(ack_offset);
    snap_bitmap_q <= rotated & ~({AckBitmapWidth{1'b1}} << (run_t'(Slots - 1) - ack_offset));
  end

  // Ack state
  seq_t                             advertised_q;
  seq_t                             last_count_q;
  logic        [AckBitmapWidth-1:0] last_bitmap_q;
  logic                             changed;
  logic                             duplicate_q;
  logic                             urgent_q;
  logic                             final_q;
  logic                             final_stored;
  logic        [ CoalesceWidth-1:0] since_q;
  logic                             early_stored_q;
  logic                             opened_q;
  logic                             hold;
  logic                             ack_due;
  logic                             probe_pending_q;
  logic                             probe_due;
  logic                             ctrl_free;
  logic                             load_oneshot;
  logic                             load_ack;
  logic                             load_probe;
  kz_ar_ctrl_t                      ctrl_q;
  logic                             ctrl_valid_q;

  // An ack is due only when it would differ from the last one sent, because an
  // event shows in the snapshot two or three cycles after it happens. A
  // duplicate is the exception, as its sender may have lost the last ack.
  assign changed = snap_count_q != last_count_q || snap_bitmap_q != last_bitmap_q;
  assign final_stored = all_stored_i && !final_q && phase_i.recv_total != '0;

  // The ack count must not move between the early room check and the update of
  // early_held, so acks wait while an early packet is in flight. They also wait
  // for the first snapshot of a new phase.
  assign hold = early_busy_i || early_stored_q || opened_q;
  assign ack_due = open_i && !hold &&
      (duplicate_q || (changed && (urgent_q || final_stored || since_q >= settings_i.ack_coalesce)));
  assign probe_due = open_i && probe_pending_q;
  assign ctrl_free = !ctrl_valid_q || ctrl_ready_i;
  assign load_oneshot = ctrl_free && oneshot_i;
  assign load_ack = ctrl_free && !oneshot_i && ack_due;
  assign load_probe = ctrl_free && !oneshot_i && !ack_due && probe_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advertised_q   <= '0;
      last_count_q   <= '0;
      last_bitmap_q  <= '0;
      duplicate_q    <= 1'b0;
      urgent_q       <= 1'b0;
      final_q        <= 1'b0;
      since_q        <= '0;
      early_stored_q <= 1'b0;
      opened_q       <= 1'b0;
    end else begin
      early_stored_q <= early_store_i;
      opened_q       <= start_i;
      if (stop_i) begin
        duplicate_q <= 1'b0;
        urgent_q    <= 1'b0;
      end else if (start_i) begin
        advertised_q  <= '0;
        last_count_q  <= '0;
        last_bitmap_q <= '0;
        duplicate_q   <= 1'b0;
        urgent_q      <= held_at_open_i;
        final_q       <= 1'b0;
        since_q       <= '0;
      end else begin
        if (load_ack) begin
          last_count_q  <= snap_count_q;
          last_bitmap_q <= snap_bitmap_q;
          duplicate_q   <= 1'b0;
          urgent_q      <= 1'b0;
          since_q       <= '0;
          if (snap_count_q > advertised_q) begin
            advertised_q <= snap_count_q;
          end
        end else begin
          if (since_q != '1) begin
            since_q <= since_q + 1'b1;
          end
          // A last packet that the last ack already shows sends nothing
          if (final_stored && changed) begin
            urgent_q <= 1'b1;
          end
        end
        if (duplicate_i) begin
          duplicate_q <= 1'b1;
        end
        if (final_stored) begin
          final_q <= 1'b1;
        end
      end
    end
  end

  assign advertised_o = advertised_q;

  // Control output
  kz_ar_ctrl_t stream_ctrl;

  always_comb begin
    kz_ar_ack_fields_t ack;
    ack                       = '0;
    ack.count                 = snap_count_q;
    ack.bitmap                = snap_bitmap_q;
    stream_ctrl               = '0;
    stream_ctrl.dest          = phase_i.pred;
    stream_ctrl.head.coll_bit = 1'b1;
    stream_ctrl.head.coll     = phase_i.coll;
    stream_ctrl.head.phase    = phase_i.phase;
    if (load_ack) begin
      stream_ctrl.head.kind   = KindAck;
      stream_ctrl.head.fields = ack;
    end else begin
      stream_ctrl.head.kind = KindProbe;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q       <= '0;
      ctrl_valid_q <= 1'b0;
    end else begin
      if (ctrl_free) begin
        ctrl_valid_q <= oneshot_i || ack_due || probe_due;
      end
      if (load_oneshot) begin
        ctrl_q <= oneshot_ctrl_i;
      end else if (load_ack || load_probe) begin
        ctrl_q <= stream_ctrl;
      end
    end
  end

  assign ctrl_o = ctrl_q;
  assign ctrl_valid_o = ctrl_valid_q;

  // Receive timeout and probe limit. An expiry sends a probe, or, once
  // retry_limit probes in a row went unanswered, raises the error.
  time_t        probe_timer_q;
  limit_t       unanswered_q;
  logic         error_raised_q;
  kz_ar_error_t error_q;
  logic         missing;
  logic         expiry;
  logic         probe_limit;

  assign missing = open_i && !all_stored_i;
  assign expiry = missing && probe_timer_q + 1'b1 >= settings_i.recv_timeout;
  assign probe_limit = expiry && unanswered_q >= settings_i.retry_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_timer_q   <= '0;
      unanswered_q    <= '0;
      probe_pending_q <= 1'b0;
      error_raised_q  <= 1'b0;
    end else if (start_i || !missing) begin
      probe_timer_q   <= '0;
      unanswered_q    <= '0;
      probe_pending_q <= 1'b0;
      if (start_i) begin
        error_raised_q <= 1'b0;
      end
    end else begin
      if (store_i || expiry) begin
        probe_timer_q <= '0;
      end else begin
        probe_timer_q <= probe_timer_q + 1'b1;
      end
      if (store_i || answered_i) begin
        unanswered_q <= '0;
      end else if (expiry && !probe_limit) begin
        unanswered_q <= unanswered_q + 1'b1;
      end
      if (expiry && !probe_limit) begin
        probe_pending_q <= 1'b1;
      end else if (load_probe) begin
        probe_pending_q <= 1'b0;
      end
      if (probe_limit) begin
        error_raised_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      error_q.valid <= probe_limit && !error_raised_q;
      if (probe_limit) begin
        error_q.cause <= CauseProbeLimit;
        error_q.peer  <= phase_i.pred;
        error_q.step  <= step_i;
      end
    end
  end

  assign error_o = error_q;

  // Assertions
`ifndef SYNTHESIS
  // Last stream ack loaded, and whether a duplicate has come since
  logic [SeqWidth+AckBitmapWidth-1:0] last_sent_q;
  logic                               duplicate_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_sent_q      <= '0;
      duplicate_seen_q <= 1'b0;
    end else if (start_i) begin
      last_sent_q      <= '0;
      duplicate_seen_q <= 1'b0;
    end else begin
      if (load_ack) begin
        last_sent_q <= {snap_count_q, snap_bitmap_q};
      end
      duplicate_seen_q <= duplicate_i || (duplicate_seen_q && !load_ack && !stop_i);
    end
  end

  // verilog_format: off
  a_ctrl_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_valid_o && !ctrl_ready_i |=> ctrl_valid_o && $stable(ctrl_o));
  a_ack_below_stored : assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_ack |-> snap_count_q <= consumed_i + seq_t'(run_i));
  a_ack_in_window : assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_ack |-> snap_count_q + seq_t'(early_held_i) <= consumed_i + seq_t'(Window));
  a_ack_changed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_ack && !duplicate_seen_q |-> {snap_count_q, snap_bitmap_q} != last_sent_q);
  a_ctrl_quiet_in_reset : assert property (@(posedge clk_i)
    !rst_ni |-> !ctrl_valid_o);
  a_oneshot_or_stream : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(load_oneshot && (load_ack || load_probe)));
  a_error_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    error_o.valid |=> !error_o.valid);
  // verilog_format: on
`endif

endmodule
