// Proof harness of the link receiver, driven and checked at its ports
//
// The source is a transmitter model. It numbers flits in order, holds at most
// 27 that the router has not been given yet, and sends any number between its
// last ack and its next number, so losses, replays and duplicates come for
// free. We follow one symbolic flit of the source, and for the credits the
// source's running counts with the pulses it may still take.
module kz_ll_rx_harness
  import kz_pkg::*;
  import kz_ll_pkg::*;
#(
  parameter int unsigned WatchBits   = 1,
  parameter bit          CheckOrder  = 1'b1,
  parameter bit          CheckCredit = 1'b1
) (
  input logic                  clk_i,
  input kz_ll_flit_t           flit_i,
  input logic                  flit_valid_i,
  input logic                  active_i,
  input logic                  link_up_i,
  input logic                  link_reset_i,
  input kz_ll_settings_t       settings_i,
  input logic                  source_write_i,
  input logic                  source_ack_i,
  input logic [NumLanes-1:0]   source_credit_i,
  input logic                  watch_i
);

  localparam int unsigned Outstanding = KzLlDefaultCfg.AdaptiveCredits +
      KzLlDefaultCfg.EscapeCredits + KzLlDefaultCfg.ControlCredits;

  typedef logic [AdaptiveCountWidth-1:0] count_t;

  localparam count_t [NumLanes-1:0] LaneDepth = {
    count_t'(KzLlDefaultCfg.ControlCredits),
    count_t'(KzLlDefaultCfg.EscapeCredits),
    count_t'(KzLlDefaultCfg.AdaptiveCredits)
  };

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Receiver under proof
  kz_flit_t    router_flit;
  kz_credit_t  router_credit;
  kz_ll_peer_t peer;
  seq_t        rx_expect;
  kz_ll_nak_t  nak_req;
  logic        flit_good;
  logic        crc_error;
  logic        slot;
  logic        flit_received;
  logic        duplicate;

  kz_ll_rx u_rx (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flit_i         (flit_i),
    .flit_valid_i   (flit_valid_i),
    .active_i       (active_i),
    .link_up_i      (link_up_i),
    .link_reset_i   (link_reset_i),
    .settings_i     (settings_i),
    .router_flit_o  (router_flit),
    .router_credit_o(router_credit),
    .peer_o         (peer),
    .rx_expect_o    (rx_expect),
    .nak_req_o      (nak_req),
    .flit_good_o    (flit_good),
    .crc_error_o    (crc_error),
    .slot_o         (slot),
    .flit_received_o(flit_received),
    .duplicate_o    (duplicate)
  );

  // Flit slot. Only a flit that passes its CRC changes the receiver, so the
  // source rules below hold for every flit without losing a case.
  logic [CrcWidth-1:0] crc;
  logic                arrive;
  logic                good;

  kz_ll_crc u_crc (
    .data_i(flit_i[CheckedBits-1:0]),
    .crc_o (crc)
  );

  assign arrive = flit_valid_i && active_i && !link_reset_i;
  assign good = arrive && crc == flit_i.crc &&
      (flit_i.kind == FlitData || flit_i.kind == FlitIdle);

  // Source numbers and the router's deliveries since the last link reset
  seq_t source_ack_q;
  seq_t source_next_q;
  seq_t delivered_q;
  logic source_write;

  assign source_write = source_write_i &&
      seq_distance(delivered_q, source_next_q) < seq_t'(Outstanding);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      source_ack_q  <= '0;
      source_next_q <= '0;
      delivered_q   <= '0;
    end else begin
      if (source_ack_i) begin
        source_ack_q <= rx_expect;
      end
      source_next_q <= source_next_q + seq_t'(source_write);
      delivered_q   <= delivered_q + seq_t'(router_flit.valid);
    end
  end

  // Watched flit of the source, held from its write until the next lap
  seq_t                 watch_seq;
  logic [WatchBits-1:0] watch_payload;
  logic                 tracked_q;
  logic                 owed_q;

  always_ff @(posedge clk_i) begin
    watch_seq     <= watch_seq;
    watch_payload <= watch_payload;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      tracked_q <= 1'b0;
      owed_q    <= 1'b0;
    end else if (source_write && source_next_q == watch_seq) begin
      tracked_q <= watch_i;
      owed_q    <= watch_i;
    end else if (router_flit.valid && delivered_q == watch_seq) begin
      owed_q <= 1'b0;
    end
  end

  // Link state. Once link_up falls, the link goes Down, so it rises again
  // only after a link reset.
  logic up_q;
  logic up_ended_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      up_q       <= 1'b0;
      up_ended_q <= 1'b0;
    end else begin
      up_q <= link_up_i;
      if (up_q && !link_up_i) begin
        up_ended_q <= 1'b1;
      end
    end
  end

  // Source rules
  always_comb begin
    if (rst_ni) begin
      assume (!link_reset_i || (!link_up_i && !active_i));
      assume (!(up_ended_q && link_up_i));
      assume (!active_i || link_up_i);
      if (arrive && flit_i.kind == FlitData) begin
        assume (seq_distance(source_ack_q, flit_i.seq) < seq_distance(source_ack_q, source_next_q));
        assume (!(tracked_q && flit_i.seq == watch_seq) ||
                flit_i.payload[WatchBits-1:0] == watch_payload);
      end
      if (arrive && flit_i.kind == FlitIdle) begin
        assume (seq_distance(source_ack_q, flit_i.seq) <= seq_distance(source_ack_q, source_next_q));
      end
    end
  end

  // Order: the n-th flit the router gets since the last link reset is flit n
  always_comb begin
    if (rst_ni && CheckOrder && router_flit.valid) begin
      a_delivered_sent : assert (seq_distance(delivered_q, source_next_q) - 1'b1 < seq_t'(Outstanding));
      a_watch_in_place : assert (!(owed_q && delivered_q == watch_seq) ||
                                 router_flit.data[WatchBits-1:0] == watch_payload);
    end
  end

  // Credits per lane: pulses the source took and has not seen paid, and those
  // of them that no good flit has carried yet. A flit carries a count between
  // the last one seen and the source's own.
  count_t [NumLanes-1:0] source_count_q;
  count_t [NumLanes-1:0] unpaid_q;
  count_t [NumLanes-1:0] unseen_q;
  count_t [NumLanes-1:0] flit_count;
  count_t [NumLanes-1:0] flit_behind;
  count_t [NumLanes-1:0] owed;
  logic   [NumLanes-1:0] source_credit;
  logic   [NumLanes-1:0] due_q;

  count_t [NumLanes-1:0] seen_count;

  assign seen_count[LaneAdaptive] = count_t'(u_rx.credits_seen_q.adaptive);
  assign seen_count[LaneEscape] = count_t'(u_rx.credits_seen_q.escape);
  assign seen_count[LaneControl] = count_t'(u_rx.credits_seen_q.control);

  assign flit_count[LaneAdaptive] = count_t'(flit_i.credits.adaptive);
  assign flit_count[LaneEscape] = count_t'(flit_i.credits.escape);
  assign flit_count[LaneControl] = count_t'(flit_i.credits.control);

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    localparam int unsigned Width = lane == LaneAdaptive ? AdaptiveCountWidth :
        lane == LaneEscape ? EscapeCountWidth : ControlCountWidth;

    assign source_credit[lane] = source_credit_i[lane] && unpaid_q[lane] < LaneDepth[lane];
    assign flit_behind[lane] = count_t'(Width'(source_count_q[lane] - flit_count[lane]));
    assign owed[lane] = unpaid_q[lane] - unseen_q[lane];

    always_ff @(posedge clk_i) begin
      if (!rst_ni || link_reset_i) begin
        source_count_q[lane] <= '0;
        unpaid_q[lane]       <= '0;
        unseen_q[lane]       <= '0;
        due_q[lane]          <= 1'b0;
      end else begin
        source_count_q[lane] <= count_t'(Width'(source_count_q[lane] + count_t'(source_credit[lane])));
        unpaid_q[lane] <= unpaid_q[lane] + count_t'(source_credit[lane]) -
            count_t'(router_credit.credit[lane]);
        unseen_q[lane] <= (good ? flit_behind[lane] : unseen_q[lane]) + count_t'(source_credit[lane]);
        due_q[lane] <= link_up_i && owed[lane] != count_t'(router_credit.credit[lane]);
      end
    end

    always_comb begin
      if (rst_ni && arrive) begin
        assume (flit_behind[lane] <= unseen_q[lane]);
      end
      if (rst_ni && CheckCredit) begin
        a_paid_seen : assert (!router_credit.credit[lane] || owed[lane] != '0);
        a_owed_paid : assert (router_credit.credit[lane] == due_q[lane]);

        // Induction invariants
        h_unpaid : assert (unseen_q[lane] <= unpaid_q[lane] && unpaid_q[lane] <= LaneDepth[lane]);
        h_seen : assert (Width'(seen_count[lane]) == Width'(source_count_q[lane] - unseen_q[lane]));
        h_owed : assert (32'(u_rx.owed_q[lane]) + 32'(router_credit.credit[lane]) == 32'(owed[lane]));
      end
    end
  end

endmodule
