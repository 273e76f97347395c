// Proof harness of the link transmitter, driven and checked at its ports
//
// The partner is abstract. Its acks and a resume name any number from our
// tx_ack up to one past the highest number we have sent, its NAKs are free, and
// the router writes only with one of 27 credits, which come back after the
// flits they paid for are acknowledged. We follow one symbolic flit (a free
// sequence number and payload) from its write until it leaves the window.
module kz_ll_tx_harness
  import kz_pkg::*;
  import kz_ll_pkg::*;
#(
  parameter int unsigned WatchBits   = 1,
  parameter bit          CheckWindow = 1'b1,
  parameter bit          CheckWatch  = 1'b1,
  parameter bit          CheckCredit = 1'b1
) (
  input logic            clk_i,
  input logic            router_valid_i,
  input payload_t        router_payload_i,
  input kz_credit_t      router_credit_i,
  input logic            link_up_i,
  input logic            link_reset_i,
  input logic            active_i,
  input logic            resume_i,
  input seq_t            resume_seq_i,
  input kz_ll_peer_t     peer_i,
  input seq_t            rx_expect_i,
  input kz_ll_nak_t      nak_req_i,
  input logic            flit_take_i,
  input kz_ll_settings_t settings_i,
  input logic            credit_return_i
);

  localparam int unsigned Credits = KzLlDefaultCfg.AdaptiveCredits +
      KzLlDefaultCfg.EscapeCredits + KzLlDefaultCfg.ControlCredits;
  localparam int unsigned OccupancyWidth = $clog2(KzLlDefaultCfg.ReplayDepth + 1);

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Transmitter under proof
  kz_flit_t                    router_flit;
  kz_ll_flit_t                 flit;
  logic                        resume_error;
  logic                        replay_limit;
  logic                        nak_sent;
  logic                        nak_received;
  logic                        replay_nak;
  logic                        replay_timer;
  logic                        flit_sent;
  seq_t                        tx_next;
  seq_t                        tx_ack;
  logic [OccupancyWidth-1:0]   occupancy;

  assign router_flit = kz_flit_t'({router_valid_i, router_payload_i});

  kz_ll_tx u_tx (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .router_flit_i  (router_flit),
    .router_credit_i(router_credit_i),
    .link_up_i      (link_up_i),
    .link_reset_i   (link_reset_i),
    .active_i       (active_i),
    .resume_i       (resume_i),
    .resume_seq_i   (resume_seq_i),
    .peer_i         (peer_i),
    .rx_expect_i    (rx_expect_i),
    .nak_req_i      (nak_req_i),
    .flit_take_i    (flit_take_i),
    .settings_i     (settings_i),
    .flit_o         (flit),
    .resume_error_o (resume_error),
    .replay_limit_o (replay_limit),
    .nak_sent_o     (nak_sent),
    .nak_received_o (nak_received),
    .replay_nak_o   (replay_nak),
    .replay_timer_o (replay_timer),
    .flit_sent_o    (flit_sent),
    .tx_next_o      (tx_next),
    .tx_ack_o       (tx_ack),
    .occupancy_o    (occupancy)
  );

  // Window as the partner and the router see it
  logic     router_write;
  logic     sending;
  seq_t     ack_q;
  seq_t     next_q;
  seq_t     sent_top_q;
  seq_t     ack_d;
  seq_t     acked;

  assign router_write = link_up_i && router_valid_i;
  assign sending = flit_take_i && flit.kind == FlitData;

  always_comb begin
    ack_d = ack_q;
    if (resume_i) begin
      ack_d = resume_seq_i;
    end else if (peer_i.valid) begin
      ack_d = peer_i.ack;
    end
  end

  assign acked = seq_distance(ack_q, ack_d);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      ack_q      <= '0;
      next_q     <= '0;
      sent_top_q <= '0;
    end else begin
      ack_q  <= ack_d;
      next_q <= next_q + seq_t'(router_write);
      if (sending && flit.seq == sent_top_q) begin
        sent_top_q <= sent_top_q + 1'b1;
      end
    end
  end

  // Router credits. A credit is owed back once its flit is acknowledged and
  // returns whenever the far router chooses.
  seq_t credits_q;
  seq_t owed_back_q;
  logic returned;

  assign returned = credit_return_i && owed_back_q != '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      credits_q   <= seq_t'(Credits);
      owed_back_q <= '0;
    end else begin
      credits_q   <= credits_q - seq_t'(router_write) + seq_t'(returned);
      owed_back_q <= owed_back_q + acked - seq_t'(returned);
    end
  end

  // Partner, controller and router rules
  always_comb begin
    if (rst_ni) begin
      assume (!link_reset_i || (!link_up_i && !active_i));
      assume (!flit_take_i || active_i);
      assume (!resume_i || (active_i && !flit_take_i));
      assume (!resume_i || seq_distance(ack_q, resume_seq_i) <= seq_distance(ack_q, sent_top_q));
      assume (!peer_i.valid || link_reset_i ||
              seq_distance(ack_q, peer_i.ack) <= seq_distance(ack_q, sent_top_q));
      assume (!router_write || credits_q != '0);
    end
  end

  // Window: freed only by acks, filled only by the router, new flits in order
  always_comb begin
    if (rst_ni && CheckWindow) begin
      a_ack_from_partner : assert (tx_ack == ack_q);
      a_next_from_router : assert (tx_next == next_q);
      a_occupancy_bound : assert (32'(occupancy) <= Credits);
      a_sent_in_order : assert (!sending || seq_distance(flit.seq, sent_top_q) < seq_t'(Window));
    end
  end

  // Watched flit. A flit freed in the cycle it is loaded, or while it waits in
  // the flit register, still goes out with the next take, so freeing leaves it
  // that one take. The partner drops it as a duplicate.
  seq_t                 watch_seq;
  logic [WatchBits-1:0] watch_payload;
  logic                 held_q;
  logic                 tracked_q;
  logic                 grace_q;
  logic                 watch_write;
  logic                 watch_freed;

  always_ff @(posedge clk_i) begin
    watch_seq     <= watch_seq;
    watch_payload <= watch_payload;
  end

  assign watch_write = router_write && next_q == watch_seq;
  assign watch_freed = held_q && seq_distance(ack_q, watch_seq) < acked;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      held_q    <= 1'b0;
      tracked_q <= 1'b0;
      grace_q   <= 1'b0;
    end else if (watch_write) begin
      held_q    <= 1'b1;
      tracked_q <= router_payload_i[WatchBits-1:0] == watch_payload;
      grace_q   <= 1'b0;
    end else if (watch_freed) begin
      held_q  <= 1'b0;
      grace_q <= !resume_i;
    end else if (flit_take_i) begin
      grace_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni && CheckWatch && sending && flit.seq == watch_seq) begin
      a_watch_held : assert (held_q || grace_q);
      a_watch_payload : assert (!tracked_q || flit.payload[WatchBits-1:0] == watch_payload);
    end
  end

  // Credit running counts: the router pulses taken while the link is up
  kz_ll_credits_t taken_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      taken_q <= '0;
    end else if (link_up_i) begin
      taken_q.adaptive <= taken_q.adaptive + AdaptiveCountWidth'(router_credit_i.credit[LaneAdaptive]);
      taken_q.escape   <= taken_q.escape + EscapeCountWidth'(router_credit_i.credit[LaneEscape]);
      taken_q.control  <= taken_q.control + ControlCountWidth'(router_credit_i.credit[LaneControl]);
    end
  end

  always_comb begin
    if (rst_ni && CheckCredit) begin
      a_counts_taken : assert (flit.credits == taken_q);
    end
  end

endmodule
