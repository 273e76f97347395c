// Proof harness of one input lane, driven and checked at its ports
//
// We keep a count of the items the lane owes the allocator (accepted flits and
// the synthesized tail) and follow one of them, picked by the solver, from its
// write to its pop. A sender model holds the credits it was given, so the lane
// sees only writes that a credit covers, except for the framing errors.
module kz_input_lane_harness
  import kz_pkg::*;
#(
  parameter  int unsigned Depth       = 4,
  parameter  bit          WaitForTail = 1'b0,
  parameter  bit          CheckOrder  = 1'b1,
  parameter  bit          CheckShown  = 1'b1,
  parameter  bit          CheckCredit = 1'b1,
  parameter  int unsigned WatchBits   = 1,
  localparam int unsigned PtrWidth    = (Depth > 1) ? $clog2(Depth) : 1
) (
  input logic                        clk_i,
  // Free stimulus
  input logic                        rx_live_i,
  input logic                        tx_live_i,
  input logic                        send_i,
  input logic                        send_head_i,
  input logic                        send_tail_i,
  input logic                        send_poison_i,
  input logic        [DataWidth-1:0] send_data_i,
  input node_t                       send_dest_i,
  input logic                        send_phase_i,
  input epoch_t                      send_epoch_i,
  input logic                        send_at_self_i,
  input logic                        send_over_budget_i,
  input logic                        send_neighbour_i,
  input port_index_t                 send_nbr_port_i,
  input logic                        grant_i,
  input logic                        compute_valid_i,
  input kz_route_t                   compute_route_i,
  input logic                        response_valid_i,
  input kz_route_t                   response_route_i,
  input logic                        recover_i,
  input logic                        reroute_i,
  input logic                        timeout_i,
  input logic         [PtrWidth-1:0] read_packet_i,
  input logic                        watch_i
);

  localparam int unsigned ItemWidth = $clog2(Depth + 2) + 1;

  typedef logic [ItemWidth-1:0] item_count_t;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Lane under proof
  logic                        head_accept;
  logic         [PtrWidth-1:0] head_packet;
  logic                        error;
  logic                        close;
  logic                        truncate;
  logic                        credit;
  kz_header_t                  read_header;
  logic                        read_at_self;
  logic                        read_over_budget;
  logic                        read_bound;
  logic                        read_bank;
  logic         [PtrWidth-1:0] front_packet;
  kz_header_t                  front_header;
  logic                        front_at_self;
  logic                        front_over_budget;
  logic                        front_bound;
  logic                        front_bank;
  kz_vc_front_t                front;
  logic                        pop;
  logic                        pop_head;
  logic                        pop_tail;
  logic                        pop_poison;
  logic        [DataWidth-1:0] pop_data;
  logic                        leave;
  logic                        leave_bank;
  logic                        write;

  kz_input_lane #(
    .Depth      (Depth),
    .WaitForTail(WaitForTail)
  ) u_lane (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .write_i            (write),
    .write_head_i       (send_head_i),
    .write_tail_i       (send_tail_i),
    .write_poison_i     (send_poison_i),
    .write_data_i       (send_data_i),
    .write_dest_i       (send_dest_i),
    .write_phase_i      (send_phase_i),
    .write_epoch_i      (send_epoch_i),
    .write_at_self_i    (send_at_self_i),
    .write_over_budget_i(send_over_budget_i),
    .write_neighbour_i  (send_neighbour_i),
    .write_nbr_port_i   (send_nbr_port_i),
    .head_accept_o      (head_accept),
    .head_packet_o      (head_packet),
    .error_o            (error),
    .close_i            (close),
    .truncate_o         (truncate),
    .tx_live_i          (tx_live_i),
    .credit_o           (credit),
    .read_packet_i      (read_packet_i),
    .read_header_o      (read_header),
    .read_at_self_o     (read_at_self),
    .read_over_budget_o (read_over_budget),
    .read_bound_o       (read_bound),
    .read_bank_o        (read_bank),
    .front_packet_o     (front_packet),
    .front_header_o     (front_header),
    .front_at_self_o    (front_at_self),
    .front_over_budget_o(front_over_budget),
    .front_bound_o      (front_bound),
    .front_bank_o       (front_bank),
    .bind_valid_i       (1'b0),
    .bind_packet_i      ('0),
    .bind_bound_i       (1'b0),
    .bind_bank_i        (1'b0),
    .compute_valid_i    (compute_valid_i),
    .compute_packet_i   (front_packet),
    .compute_route_i    (compute_route_i),
    .response_valid_i   (response_valid_i),
    .response_packet_i  (front_packet),
    .response_route_i   (response_route_i),
    .response_parked_i  (1'b0),
    .recover_i          (recover_i),
    .reroute_i          (reroute_i),
    .timeout_i          (timeout_i),
    .front_o            (front),
    .grant_i            (grant_i),
    .pop_o              (pop),
    .pop_head_o         (pop_head),
    .pop_tail_o         (pop_tail),
    .pop_poison_o       (pop_poison),
    .pop_data_o         (pop_data),
    .leave_o            (leave),
    .leave_bank_o       (leave_bank)
  );

  // Link sessions. The receive side closes the open packet the cycle after it
  // drops, as the input port does, and takes no write in that cycle.
  logic rx_live_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_live_q <= 1'b0;
    end else begin
      rx_live_q <= rx_live_i;
    end
  end

  assign close = rx_live_q && !rx_live_i;
  assign write = send_i && rx_live_i && !close;

  // Sender credits, zeroed whenever our send side is down
  item_count_t sender_credits_q;
  logic        accepted;

  assign accepted = write && !error;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !tx_live_i) begin
      sender_credits_q <= '0;
    end else begin
      sender_credits_q <= sender_credits_q + item_count_t'(credit) - item_count_t'(write);
    end
  end

  // Items owed to the allocator, in order. A synthesized tail can only be added
  // when every flit before it has been granted, so it is always the oldest item.
  item_count_t items_q;
  item_count_t open_items_q;
  logic        open_q;
  logic        synth_first_q;
  logic        granted_flit_q;
  logic        grant_q;
  logic        synth_add;
  item_count_t items_granted;
  item_count_t open_after_grant;

  assign items_granted = items_q - item_count_t'(grant_i);
  assign open_after_grant = (grant_i && open_items_q == items_q) ? open_items_q - 1'b1 :
      open_items_q;
  assign synth_add = close && open_q && open_after_grant == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      items_q        <= '0;
      open_items_q   <= '0;
      open_q         <= 1'b0;
      synth_first_q  <= 1'b0;
      granted_flit_q <= 1'b0;
      grant_q        <= 1'b0;
    end else begin
      items_q        <= items_granted + item_count_t'(accepted) + item_count_t'(synth_add);
      granted_flit_q <= grant_i && !synth_first_q;
      grant_q        <= grant_i;
      if (close) begin
        open_items_q <= '0;
        open_q       <= 1'b0;
      end else if (accepted) begin
        open_items_q <= send_tail_i ? '0 : send_head_i ? item_count_t'(1) : open_after_grant + 1'b1;
        open_q       <= !send_tail_i;
      end else begin
        open_items_q <= open_after_grant;
      end
      if (synth_add) begin
        synth_first_q <= 1'b1;
      end else if (grant_i) begin
        synth_first_q <= 1'b0;
      end
    end
  end

  // Buffer slots in use: flits not yet granted and the one popped this cycle
  item_count_t slots_used;

  assign slots_used = items_q - item_count_t'(synth_first_q) + item_count_t'(granted_flit_q);

  // Watched item, an accepted flit or a synthesized tail chosen by the solver.
  // Only the low data bits are compared, which keeps the other bits out of the
  // proof, and the lane moves every bit alike.
  logic                 watching_q;
  logic                 watch_done_q;
  logic                 watch_last_q;
  logic                 watch_cut_q;
  logic                 watch_popping_q;
  item_count_t          watch_ahead_q;
  logic                 watch_head_q;
  logic                 watch_tail_q;
  logic                 watch_poison_q;
  logic [WatchBits-1:0] watch_data_q;
  logic                 watch_take;
  logic                 watch_granted;

  assign watch_take = watch_i && !watching_q && !watch_done_q && (accepted || synth_add);
  assign watch_granted = watching_q && grant_i && watch_ahead_q == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watching_q      <= 1'b0;
      watch_done_q    <= 1'b0;
      watch_last_q    <= 1'b0;
      watch_cut_q     <= 1'b0;
      watch_popping_q <= 1'b0;
      watch_ahead_q   <= '0;
      watch_head_q    <= 1'b0;
      watch_tail_q    <= 1'b0;
      watch_poison_q  <= 1'b0;
      watch_data_q    <= '0;
    end else begin
      watch_popping_q <= watch_granted;
      if (watch_take) begin
        watching_q     <= 1'b1;
        watch_last_q   <= accepted;
        watch_ahead_q  <= items_granted;
        watch_head_q   <= accepted && send_head_i;
        watch_tail_q   <= !accepted || send_tail_i;
        watch_poison_q <= !accepted || send_poison_i;
        watch_data_q   <= accepted ? send_data_i[WatchBits-1:0] : '0;
      end else if (watching_q) begin
        if (watch_granted) begin
          watching_q   <= 1'b0;
          watch_done_q <= 1'b1;
        end else if (grant_i) begin
          watch_ahead_q <= watch_ahead_q - 1'b1;
        end
        if (accepted) begin
          watch_last_q <= 1'b0;
        end
        if (close && open_q && watch_last_q && !watch_granted) begin
          watch_cut_q <= 1'b1;
        end
      end
    end
  end

  // Stimulus rules: writes within credits, grants and releases only where the
  // allocator may give them, routes only for the front packet and never a
  // discard, which leaves the lane on purpose
  always_comb begin
    if (rst_ni) begin
      assume (!tx_live_i || rx_live_i);
      assume (!write || sender_credits_q != '0);
      assume (!grant_i || (front.valid && (!front.head || front.routed)));
      assume (!(recover_i || reroute_i || timeout_i) ||
              (front.valid && front.head && front.routed && !grant_i));
      assume (32'(recover_i) + 32'(reroute_i) + 32'(timeout_i) <= 1);
      assume (!compute_valid_i || (front.valid && front.head && !front.routed));
      assume (!response_valid_i || (front.valid && front.head && !front.routed && !compute_valid_i));
      assume (!compute_route_i.discard && !response_route_i.discard);
    end
  end

  // Order, loss and duplication
  always_comb begin
    if (rst_ni && CheckShown) begin
      a_nothing_shown_unowed : assert (!front.valid || items_q != '0);
      a_pop_follows_grant : assert (pop == grant_q);
      if (!WaitForTail) begin
        a_owed_shown : assert (items_q == '0 || front.valid);
      end
    end
    if (rst_ni && CheckOrder && watch_popping_q) begin
      a_watched_data : assert (pop && pop_data[WatchBits-1:0] == watch_data_q);
      a_watched_head : assert (pop_head == watch_head_q);
      a_watched_tail : assert (pop_tail == (watch_tail_q || watch_cut_q));
      a_watched_poison : assert (pop_poison == (watch_poison_q || watch_cut_q));
    end
  end

  // Credits: never more than the free slots, and every missing one comes back
  // in the next cycle while the send side stays up
  logic credit_short_q;
  logic credit_short;

  assign credit_short = tx_live_i && !credit &&
      32'(sender_credits_q) + 32'(slots_used) < Depth;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credit_short_q <= 1'b0;
    end else begin
      credit_short_q <= credit_short;
    end
  end

  always_comb begin
    if (rst_ni && CheckCredit) begin
      a_credits_fit : assert (32'(sender_credits_q) + 32'(slots_used) <= Depth);
      a_credit_returned : assert (!(credit_short && credit_short_q));
      a_no_credit_down : assert (tx_live_i || !credit);
    end
  end

endmodule
