// One lane of an input port: flit FIFO, packet records and credit return
//
// Flits go into a flop FIFO, and every head takes a record in a ring of packet
// records that keeps its routing header and, once computed, its route. The front
// register is built a cycle ahead from registered state, with the grant only
// choosing between the prepared outcomes, so the input pins reach nothing but
// the writes. A flit written into a lane with nothing else to show is presented
// the next cycle from a copy of its framing instead. A granted flit leaves the
// FIFO in the next cycle, and a packet routed for discard is dropped one flit per
// cycle instead and never shown. When the sender's side drops, the open packet
// is closed with a poisoned tail: the last buffered flit is marked as one if it
// has not been granted, and otherwise a tail without a slot is shown behind it.
module kz_input_lane
  import kz_pkg::*;
#(
  parameter  int unsigned Depth       = 16,
  parameter  bit          WaitForTail = 1'b0,
  localparam int unsigned PtrWidth    = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // Flits for this lane while the port receives
  input  logic                         write_i,
  input  logic                         write_head_i,
  input  logic                         write_tail_i,
  input  logic                         write_poison_i,
  input  logic         [DataWidth-1:0] write_data_i,
  input  node_t                        write_dest_i,
  input  logic                         write_phase_i,
  input  epoch_t                       write_epoch_i,
  input  logic                         write_at_self_i,
  input  logic                         write_over_budget_i,
  input  logic                         write_neighbour_i,
  input  port_index_t                  write_nbr_port_i,
  output logic                         head_accept_o,
  output logic         [ PtrWidth-1:0] head_packet_o,
  output logic                         error_o,
  // Receive side dropped last cycle
  input  logic                         close_i,
  output logic                         truncate_o,
  // Credit return
  input  logic                         tx_live_i,
  output logic                         credit_o,
  // Packet records
  input  logic         [ PtrWidth-1:0] read_packet_i,
  output kz_header_t                   read_header_o,
  output logic                         read_at_self_o,
  output logic                         read_over_budget_o,
  output logic                         read_bound_o,
  output logic                         read_bank_o,
  output logic         [ PtrWidth-1:0] front_packet_o,
  output kz_header_t                   front_header_o,
  output logic                         front_at_self_o,
  output logic                         front_over_budget_o,
  output logic                         front_bound_o,
  output logic                         front_bank_o,
  input  logic                         bind_valid_i,
  input  logic         [ PtrWidth-1:0] bind_packet_i,
  input  logic                         bind_bound_i,
  input  logic                         bind_bank_i,
  input  logic                         compute_valid_i,
  input  logic         [ PtrWidth-1:0] compute_packet_i,
  input  kz_route_t                    compute_route_i,
  input  logic                         compute_parked_i,
  input  logic                         response_valid_i,
  input  logic         [ PtrWidth-1:0] response_packet_i,
  input  kz_route_t                    response_route_i,
  input  logic                         response_parked_i,
  input  logic                         recover_i,
  input  logic                         reroute_i,
  input  logic                         timeout_i,
  // Allocator and crossbar
  output kz_vc_front_t                 front_o,
  output logic                         front_parked_o,
  input  logic                         grant_i,
  output logic                         pop_o,
  output logic                         pop_head_o,
  output logic                         pop_tail_o,
  output logic                         pop_poison_o,
  output logic         [DataWidth-1:0] pop_data_o,
  // A bound packet's tail leaves
  output logic                         leave_o,
  output logic                         leave_bank_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    logic                 head;
    logic                 tail;
    logic                 poison;
    logic [DataWidth-1:0] data;
  } slot_t;

  // Only the fields that route compute reads are kept, with the port's self and
  // hop budget compares in place of the hop count
  typedef struct packed {
    node_t       dest;
    logic        phase;
    epoch_t      epoch;
    logic        at_self;
    logic        over_budget;
    logic        neighbour;
    port_index_t nbr_port;
  } packet_header_t;

  typedef struct packed {
    logic head;
    logic tail;
  } framing_t;

  function automatic ptr_t next_ptr(input ptr_t ptr);
    return (ptr == ptr_t'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic ptr_t previous_ptr(input ptr_t ptr);
    return (ptr == '0) ? ptr_t'(Depth - 1) : ptr - 1'b1;
  endfunction

  // Widened so that a one-slot lane does not compare against its own range
  function automatic logic several(input count_t count);
    return (CountWidth + 1)'(count) > (CountWidth + 1)'(1);
  endfunction

  // Flit FIFO and its framing copy
  slot_t                      write_slot;
  slot_t                      pop_slot;
  logic                       fifo_empty;
  logic                       fifo_full;
  count_t                     fifo_count;
  framing_t       [Depth-1:0] framing_q;
  logic           [Depth-1:0] cut_q;
  ptr_t                       write_ptr_q;
  ptr_t                       front_ptr_q;
  count_t                     ungranted_q;

  // Packet records
  packet_header_t [Depth-1:0] header_q;
  kz_route_t      [Depth-1:0] route_q;
  logic           [Depth-1:0] routed_q;
  logic           [Depth-1:0] parked_q;
  logic           [Depth-1:0] complete_q;
  logic           [Depth-1:0] bound_q;
  logic           [Depth-1:0] bank_q;
  ptr_t                       packet_write_q;
  ptr_t                       front_packet_q;
  ptr_t                       last_packet_q;
  count_t                     packet_count_q;
  logic                       open_q;

  // Front and grant
  kz_vc_front_t               front_q;
  logic                       front_parked_q;
  logic                       front_complete_q;
  logic                       grant_q;
  logic                       synth_q;
  logic                       grant_synth_q;
  logic                       pop_head_q;
  logic                       pop_tail_q;
  logic                       pop_cut_q;
  logic                       pop_leave_q;
  logic                       pop_bank_q;

  // Last cycle's write, as the front sees it
  logic                       head_written_q;
  logic                       body_written_q;
  logic                       tail_written_q;
  logic                       show_write_q;
  logic                       show_body_q;
  logic                       tail_to_front_q;
  logic                       tail_unblocks_q;

  // Credits
  count_t                     pending_q;
  logic                       tx_live_q;

  // Write checks
  logic                       accept;
  logic                       head_accept;
  logic                       tail_accept;
  logic                       error_credit;

  assign accept = write_i && !fifo_full && (write_head_i ? !open_q : open_q);
  assign head_accept = accept && write_head_i;
  assign tail_accept = accept && write_tail_i;
  assign error_o = write_i && !accept;
  // A full lane means the sender had no credit, so none is returned for it
  assign error_credit = write_i && !fifo_full && !accept;

  assign head_accept_o = head_accept;
  assign head_packet_o = packet_write_q;

  // Front as shown this cycle. When the lane had nothing to show, the front
  // register holds no flit and last cycle's write, if any, takes its place. The
  // route and the routed flag always come from the register: a write never
  // changes the route, and a new head can only be shown from an empty lane,
  // whose register is unrouted.
  logic         shown_write;
  logic         shown_head;
  logic         body_tail_written;
  framing_t     current_framing;
  logic         current_complete;
  kz_vc_front_t current_front;

  assign shown_write = show_write_q && (head_written_q || body_written_q);
  assign shown_head = show_write_q && head_written_q;
  assign body_tail_written = body_written_q && tail_written_q;
  assign current_framing = shown_write ? '{head: head_written_q, tail: tail_written_q} :
      '{head: front_q.head, tail: front_q.tail};
  assign current_complete = shown_head ? tail_written_q :
      front_complete_q || (body_tail_written && tail_to_front_q);

  // A body is shown unless its packet is discarded, which the front state
  // already knows, so the valid flag is a few gates on registers
  always_comb begin
    current_front       = front_q;
    current_front.head  = current_framing.head;
    current_front.tail  = current_framing.tail;
    current_front.valid = front_q.valid ||
        (shown_head && (!WaitForTail || tail_written_q)) || (show_body_q && body_written_q) ||
        (WaitForTail && body_tail_written && tail_unblocks_q);
  end

  assign front_o = current_front;
  assign front_parked_o = front_parked_q;

  // Grant and drop. The synthesized tail has no slot, so it pops nothing.
  logic drop;
  logic fifo_pop;

  assign drop = !grant_q && (synth_q || (ungranted_q != '0)) && front_q.routed &&
                front_q.route.discard;
  assign fifo_pop = (grant_q && !grant_synth_q) || (drop && !synth_q);

  // FIFO
  assign write_slot = '{
          head: write_head_i,
          tail: write_tail_i,
          poison: write_poison_i,
          data: write_data_i
      };

  kz_fifo #(
    .Depth (Depth),
    .data_t(slot_t)
  ) u_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (accept),
    .wdata_i(write_slot),
    .pop_i  (fifo_pop),
    .rdata_o(pop_slot),
    .empty_o(fifo_empty),
    .full_o (fifo_full),
    .count_o(fifo_count)
  );

  // Framing of the popped flit comes from the front it was granted from, so a
  // marked or synthesized tail leaves as a poisoned tail
  assign pop_o = grant_q;
  assign pop_head_o = pop_head_q;
  assign pop_tail_o = pop_tail_q;
  assign pop_poison_o = pop_slot.poison || pop_cut_q;
  assign pop_data_o = grant_synth_q ? '0 : pop_slot.data;

  // Closing the open packet. The last written flit is still buffered unless
  // every flit of the lane has been granted. It is marked as the tail, except
  // when it is the front flit and leaves in this cycle as a body flit, and then
  // a tail is synthesized behind it, as it is for an empty lane.
  logic closing;
  logic front_is_last;
  logic following_is_last;
  logic close_empty;
  logic close_one;
  logic close_mark;
  logic synth_set;
  ptr_t last_ptr;

  assign closing = close_i && open_q;
  assign front_is_last = !synth_q && (ungranted_q == count_t'(1));
  assign following_is_last = synth_q ? (ungranted_q == count_t'(1)) :
      (CountWidth + 1)'(ungranted_q) == (CountWidth + 1)'(2);
  assign close_empty = closing && (ungranted_q == '0);
  assign close_one = closing && front_is_last;
  assign close_mark = closing && (ungranted_q != '0) && !(front_is_last && (grant_i || drop));
  assign synth_set = close_empty || (close_one && (grant_i || drop));
  assign last_ptr = previous_ptr(write_ptr_q);
  assign truncate_o = closing;

  // Pointers and counts with the front flit staying and leaving. A dropped flit
  // leaves early in the cycle, so the grant, which arrives late, only picks
  // between the leaving value and the value without a grant.
  ptr_t   front_ptr_advance;
  ptr_t   front_ptr_idle;
  count_t ungranted_up;
  count_t ungranted_down;
  count_t ungranted_hold;
  count_t ungranted_advance;
  count_t ungranted_idle;
  ptr_t   next_packet;
  ptr_t   front_packet_advance;
  ptr_t   front_packet_idle;
  count_t packets_up;
  count_t packets_down;
  count_t packets_hold;
  count_t packets_advance;
  count_t packets_idle;

  assign front_ptr_advance = synth_q ? front_ptr_q : next_ptr(front_ptr_q);
  assign front_ptr_idle = drop ? front_ptr_advance : front_ptr_q;
  assign ungranted_up = ungranted_q + 1'b1;
  assign ungranted_down = ungranted_q - 1'b1;
  assign ungranted_hold = accept ? ungranted_up : ungranted_q;
  assign ungranted_advance = synth_q ? ungranted_hold : accept ? ungranted_q : ungranted_down;
  assign ungranted_idle = drop ? ungranted_advance : ungranted_hold;

  // A packet leaves with its tail
  assign next_packet = next_ptr(front_packet_q);
  assign front_packet_advance = current_framing.tail ? next_packet : front_packet_q;
  assign front_packet_idle = drop ? front_packet_advance : front_packet_q;
  assign packets_up = packet_count_q + 1'b1;
  assign packets_down = packet_count_q - 1'b1;
  assign packets_hold = head_accept ? packets_up : packet_count_q;
  assign packets_advance = !current_framing.tail ? packets_hold :
      head_accept ? packet_count_q : packets_down;
  assign packets_idle = drop ? packets_advance : packets_hold;

  // Flit pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      framing_q     <= '0;
      cut_q         <= '0;
      write_ptr_q   <= '0;
      front_ptr_q   <= '0;
      ungranted_q   <= '0;
      grant_q       <= 1'b0;
      synth_q       <= 1'b0;
      grant_synth_q <= 1'b0;
      pop_head_q    <= 1'b0;
      pop_tail_q    <= 1'b0;
      pop_cut_q     <= 1'b0;
      pop_leave_q   <= 1'b0;
      pop_bank_q    <= 1'b0;
    end else begin
      if (accept) begin
        framing_q[write_ptr_q] <= '{head: write_head_i, tail: write_tail_i};
        cut_q[write_ptr_q] <= 1'b0;
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (close_mark) begin
        framing_q[last_ptr].tail <= 1'b1;
        cut_q[last_ptr] <= 1'b1;
      end
      front_ptr_q <= grant_i ? front_ptr_advance : front_ptr_idle;
      ungranted_q <= grant_i ? ungranted_advance : ungranted_idle;
      grant_q <= grant_i;
      if (synth_set) begin
        synth_q <= 1'b1;
      end else if (grant_i || drop) begin
        synth_q <= 1'b0;
      end
      grant_synth_q <= grant_i && synth_q;
      if (grant_i) begin
        pop_head_q  <= current_front.head;
        pop_tail_q  <= current_front.tail;
        pop_cut_q   <= synth_q || cut_q[front_ptr_q];
        pop_leave_q <= current_front.tail && front_q.route.bound;
        pop_bank_q  <= front_q.route.bank;
      end
    end
  end

  // Resident count release as a bound packet's tail leaves
  assign leave_o = (grant_q && pop_leave_q) ||
                   (drop && current_framing.tail && front_q.route.bound);
  assign leave_bank_o = grant_q ? pop_bank_q : front_q.route.bank;

  // Packet ring
  logic body_tail_accept;

  assign body_tail_accept = tail_accept && !write_head_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_write_q <= '0;
      front_packet_q <= '0;
      last_packet_q  <= '0;
      packet_count_q <= '0;
      open_q         <= 1'b0;
    end else begin
      if (head_accept) begin
        packet_write_q <= next_ptr(packet_write_q);
        last_packet_q  <= packet_write_q;
      end
      front_packet_q <= grant_i ? front_packet_advance : front_packet_idle;
      packet_count_q <= grant_i ? packets_advance : packets_idle;
      if (accept) begin
        open_q <= !write_tail_i;
      end else if (closing) begin
        open_q <= 1'b0;
      end
    end
  end

  // Routing headers are data and need no reset
  always_ff @(posedge clk_i) begin
    if (head_accept) begin
      header_q[packet_write_q] <= '{
          dest: write_dest_i,
          phase: write_phase_i,
          epoch: write_epoch_i,
          at_self: write_at_self_i,
          over_budget: write_over_budget_i,
          neighbour: write_neighbour_i,
          nbr_port: write_nbr_port_i
      };
    end
  end

  // Route given up for the timeout: ejected to port 0, still counted in its bank
  kz_route_t timeout_route;

  always_comb begin
    timeout_route             = '0;
    timeout_route.ports       = port_mask_t'(1) << PortLocal;
    timeout_route.lane        = front_q.route.lane;
    timeout_route.eject       = 1'b1;
    timeout_route.eject_cause = EjectTimeout;
    timeout_route.to_local    = 1'b1;
    timeout_route.bound       = front_q.route.bound;
    timeout_route.bank        = front_q.route.bank;
  end

  // Route state per packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_q    <= '0;
      routed_q   <= '0;
      parked_q   <= '0;
      complete_q <= '0;
      bound_q    <= '0;
      bank_q     <= '0;
    end else begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (head_accept && packet_write_q == ptr_t'(i)) begin
          routed_q[i]   <= 1'b0;
          complete_q[i] <= write_tail_i;
          bound_q[i]    <= 1'b0;
          bank_q[i]     <= 1'b0;
        end
        if (body_tail_accept && last_packet_q == ptr_t'(i)) begin
          complete_q[i] <= 1'b1;
        end
        if (closing && last_packet_q == ptr_t'(i)) begin
          complete_q[i] <= 1'b1;
        end
        if (bind_valid_i && bind_packet_i == ptr_t'(i)) begin
          bound_q[i] <= bind_bound_i;
          bank_q[i]  <= bind_bank_i;
        end
        if (compute_valid_i && compute_packet_i == ptr_t'(i)) begin
          route_q[i]  <= compute_route_i;
          routed_q[i] <= 1'b1;
          parked_q[i] <= compute_parked_i;
          bound_q[i]  <= compute_route_i.bound;
          bank_q[i]   <= compute_route_i.bank;
        end
        if (response_valid_i && response_packet_i == ptr_t'(i)) begin
          route_q[i]  <= response_route_i;
          routed_q[i] <= 1'b1;
          parked_q[i] <= response_parked_i;
          bound_q[i]  <= response_route_i.bound;
          bank_q[i]   <= response_route_i.bank;
        end
        if ((recover_i || reroute_i) && front_packet_q == ptr_t'(i)) begin
          routed_q[i] <= 1'b0;
        end
        if (timeout_i && front_packet_q == ptr_t'(i)) begin
          route_q[i] <= timeout_route;
        end
      end
    end
  end

  always_comb begin
    read_header_o           = '0;
    read_header_o.dest      = header_q[read_packet_i].dest;
    read_header_o.phase     = header_q[read_packet_i].phase;
    read_header_o.epoch     = header_q[read_packet_i].epoch;
    read_header_o.neighbour = header_q[read_packet_i].neighbour;
    read_header_o.nbr_port  = header_q[read_packet_i].nbr_port;
    front_header_o           = '0;
    front_header_o.dest      = header_q[front_packet_q].dest;
    front_header_o.phase     = header_q[front_packet_q].phase;
    front_header_o.epoch     = header_q[front_packet_q].epoch;
    front_header_o.neighbour = header_q[front_packet_q].neighbour;
    front_header_o.nbr_port  = header_q[front_packet_q].nbr_port;
  end
  assign read_at_self_o = header_q[read_packet_i].at_self;
  assign read_over_budget_o = header_q[read_packet_i].over_budget;
  assign read_bound_o = bound_q[read_packet_i];
  assign read_bank_o = bank_q[read_packet_i];
  assign front_packet_o = front_packet_q;
  assign front_at_self_o = header_q[front_packet_q].at_self;
  assign front_over_budget_o = header_q[front_packet_q].over_budget;
  assign front_bound_o = bound_q[front_packet_q];
  assign front_bank_o = bank_q[front_packet_q];

  // Route state of a packet as the front will see it next cycle
  typedef struct packed {
    logic      routed;
    kz_route_t route;
    logic      complete;
  } packet_view_t;

  function automatic kz_vc_front_t front_view(input logic present, input framing_t framing,
                                              input packet_view_t packet);
    kz_vc_front_t view;
    view.valid = present && !(packet.routed && packet.route.discard);
    if (WaitForTail && framing.head && !packet.complete) begin
      view.valid = 1'b0;
    end
    view.head   = framing.head;
    view.tail   = framing.tail;
    view.routed = packet.routed;
    view.route  = packet.route;
    return view;
  endfunction

  // A head held back only for want of its tail
  function automatic logic waits_for_tail(input logic present, input logic head,
                                          input packet_view_t packet);
    return present && head && !(packet.routed && packet.route.discard) && !packet.complete;
  endfunction

  // Current packet, with this cycle's route writes and close
  packet_view_t hold_packet;
  packet_view_t recover_packet;
  packet_view_t timeout_packet;
  logic         hold_parked;

  always_comb begin
    hold_packet = '{routed: front_q.routed, route: front_q.route, complete: current_complete};
    hold_parked = front_parked_q;
    if (compute_valid_i && compute_packet_i == front_packet_q) begin
      hold_packet.route  = compute_route_i;
      hold_packet.routed = 1'b1;
      hold_parked        = compute_parked_i;
    end else if (response_valid_i && response_packet_i == front_packet_q) begin
      hold_packet.route  = response_route_i;
      hold_packet.routed = 1'b1;
      hold_parked        = response_parked_i;
    end
    if (closing && last_packet_q == front_packet_q) begin
      hold_packet.complete = 1'b1;
    end
    recover_packet = hold_packet;
    recover_packet.routed = 1'b0;
    timeout_packet = hold_packet;
    timeout_packet.route = timeout_route;
  end

  // Following packet, with this cycle's route writes and close
  packet_view_t following_packet;
  logic         following_parked;

  always_comb begin
    following_packet = '{routed: 1'b0, route: front_q.route, complete: 1'b0};
    following_parked = 1'b0;
    if (several(packet_count_q)) begin
      following_packet = '{
          routed: routed_q[next_packet],
          route: route_q[next_packet],
          complete: complete_q[next_packet]
      };
      following_parked = parked_q[next_packet];
      if (compute_valid_i && compute_packet_i == next_packet) begin
        following_packet.route  = compute_route_i;
        following_packet.routed = 1'b1;
        following_parked        = compute_parked_i;
      end else if (response_valid_i && response_packet_i == next_packet) begin
        following_packet.route  = response_route_i;
        following_packet.routed = 1'b1;
        following_parked        = response_parked_i;
      end
      if (closing && last_packet_q == next_packet) begin
        following_packet.complete = 1'b1;
      end
    end
  end

  // Front without a flit leaving, after a recovery and with a flit leaving.
  // This cycle's write is left out and shown from its copy next cycle. Behind a
  // synthesized tail the next flit is the FIFO's front.
  logic         hold_present;
  logic         advance_present;
  framing_t     hold_framing;
  framing_t     following_framing;
  packet_view_t advance_packet;
  kz_vc_front_t hold_front;
  kz_vc_front_t recover_front;
  kz_vc_front_t timeout_front;
  kz_vc_front_t advance_front;
  kz_vc_front_t synth_front;

  assign hold_present = synth_q || (ungranted_q != '0);
  assign advance_present = synth_q ? (ungranted_q != '0) : several(ungranted_q);
  assign hold_framing = '{head: current_framing.head, tail: current_framing.tail || close_one};
  always_comb begin
    following_framing = framing_q[front_ptr_advance];
    if (closing && following_is_last) begin
      following_framing.tail = 1'b1;
    end
  end
  assign advance_packet = current_framing.tail ? following_packet : hold_packet;
  assign hold_front = front_view(hold_present, hold_framing, hold_packet);
  assign recover_front = front_view(hold_present, hold_framing, recover_packet);
  assign timeout_front = front_view(hold_present, hold_framing, timeout_packet);
  assign advance_front = front_view(advance_present, following_framing, advance_packet);
  assign synth_front = front_view(1'b1, '{head: 1'b0, tail: 1'b1}, hold_packet);

  // Where this cycle's write lands: shown as the front flit, or a body tail that
  // completes the front packet
  logic hold_tail_to_front;
  logic advance_tail_to_front;

  assign hold_tail_to_front = last_packet_q == front_packet_q;
  assign advance_tail_to_front = current_framing.tail ?
      several(packet_count_q) && (last_packet_q == next_packet) : hold_tail_to_front;

  // Front state after the cycle, for each outcome
  typedef struct packed {
    kz_vc_front_t front;
    logic         parked;
    logic         complete;
    logic         show_write;
    logic         show_body;
    logic         tail_to_front;
    logic         tail_unblocks;
  } front_state_t;

  front_state_t hold_state;
  front_state_t recover_state;
  front_state_t timeout_state;
  front_state_t advance_state;
  front_state_t synth_state;
  front_state_t leave_state;
  front_state_t idle_state;
  front_state_t next_state;

  assign hold_state = '{
          front: hold_front,
          parked: hold_parked,
          complete: hold_packet.complete,
          show_write: !hold_present,
          show_body: !hold_present && !(hold_packet.routed && hold_packet.route.discard),
          tail_to_front: hold_tail_to_front,
          tail_unblocks: hold_tail_to_front &&
              waits_for_tail(hold_present, current_framing.head, hold_packet)
      };
  assign recover_state = '{
          front: recover_front,
          parked: 1'b0,
          complete: recover_packet.complete,
          show_write: !hold_present,
          show_body: !hold_present,
          tail_to_front: hold_tail_to_front,
          tail_unblocks: hold_tail_to_front &&
              waits_for_tail(hold_present, current_framing.head, recover_packet)
      };
  assign timeout_state = '{
          front: timeout_front,
          parked: 1'b0,
          complete: timeout_packet.complete,
          show_write: !hold_present,
          show_body: !hold_present,
          tail_to_front: hold_tail_to_front,
          tail_unblocks: hold_tail_to_front &&
              waits_for_tail(hold_present, current_framing.head, timeout_packet)
      };
  assign advance_state = '{
          front: advance_front,
          parked: current_framing.tail ? following_parked : hold_parked,
          complete: advance_packet.complete,
          show_write: !advance_present,
          show_body: !advance_present && !(advance_packet.routed && advance_packet.route.discard),
          tail_to_front: advance_tail_to_front,
          tail_unblocks: advance_tail_to_front &&
              waits_for_tail(advance_present, following_framing.head, advance_packet)
      };
  // Writes are blocked in the closing cycle, so the write copies do not matter
  assign synth_state = '{
          front: synth_front,
          parked: hold_parked,
          complete: 1'b1,
          show_write: 1'b0,
          show_body: 1'b0,
          tail_to_front: 1'b0,
          tail_unblocks: 1'b0
      };

  // The grant, recovery, reroute and timeout arrive late and only pick between
  // prepared states
  assign leave_state = close_one ? synth_state : advance_state;
  assign idle_state = drop ? leave_state : close_empty ? synth_state : hold_state;
  assign next_state = grant_i ? leave_state : (recover_i || reroute_i) ? recover_state :
      timeout_i ? timeout_state : idle_state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q          <= '0;
      front_parked_q   <= 1'b0;
      front_complete_q <= 1'b0;
      head_written_q   <= 1'b0;
      body_written_q   <= 1'b0;
      tail_written_q   <= 1'b0;
      show_write_q     <= 1'b0;
      show_body_q      <= 1'b0;
      tail_to_front_q  <= 1'b0;
      tail_unblocks_q  <= 1'b0;
    end else begin
      head_written_q   <= head_accept;
      body_written_q   <= accept && !write_head_i;
      tail_written_q   <= write_tail_i;
      front_q          <= next_state.front;
      front_parked_q   <= next_state.parked;
      front_complete_q <= next_state.complete;
      show_write_q     <= next_state.show_write;
      show_body_q      <= next_state.show_body;
      tail_to_front_q  <= next_state.tail_to_front;
      tail_unblocks_q  <= next_state.tail_unblocks;
    end
  end

  // Pending credits. A popped or dropped flit sends its credit in its own cycle
  // when nothing else is owed, which saves a cycle of the credit loop, and the
  // pop comes from registers only. A refused flit's credit comes from the pins,
  // so it goes through the counter. Nothing is sent in the rise cycle, because
  // the free slots loaded then already count that cycle's pop.
  logic   [CountWidth:0] pending_sum;
  count_t                free_slots;

  assign free_slots = count_t'(Depth) - (fifo_count + count_t'(accept) - count_t'(fifo_pop));
  assign pending_sum = {1'b0, pending_q} + (CountWidth + 1)'(fifo_pop) +
                       (CountWidth + 1)'(error_credit) - (CountWidth + 1)'(credit_o);
  assign credit_o = tx_live_i && tx_live_q && ((pending_q != '0) || fifo_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      tx_live_q <= 1'b0;
    end else begin
      tx_live_q <= tx_live_i;
      if (!tx_live_i) begin
        pending_q <= '0;
      end else if (!tx_live_q) begin
        pending_q <= free_slots;
      end else begin
        pending_q <= count_t'(pending_sum);
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // verilog_format: off
  a_ungranted_in_fifo : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_count == ungranted_q + count_t'(grant_q && !grant_synth_q));
  a_pop_not_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_pop |-> !fifo_empty);
  a_packet_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(packet_count_q) <= Depth);
  a_grant_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_i |-> front_o.valid && (!front_o.head || front_o.routed));
  a_drop_not_granted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop |-> !grant_i && !recover_i && !reroute_i && !timeout_i);
  a_recover_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    recover_i |-> front_o.valid && front_o.head && front_o.routed && !grant_i);
  a_pop_is_granted_flit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_q && !grant_synth_q |-> pop_slot.head == pop_head_q &&
                                  (pop_slot.tail == pop_tail_q || pop_cut_q));
  a_framing_copy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !synth_q && (ungranted_q != '0) |-> current_framing == framing_q[front_ptr_q]);
  a_write_shown_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
    show_write_q |-> !front_q.valid);
  a_new_head_unrouted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    shown_head |-> !front_q.routed);
  a_empty_unrouted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (packet_count_q == '0) |-> !front_q.routed);
  a_compute_unrouted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    compute_valid_i |-> !routed_q[compute_packet_i]);
  a_response_unrouted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    response_valid_i |-> !routed_q[response_packet_i]);
  a_front_routed_copy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (packet_count_q != '0) |-> front_q.routed == routed_q[front_packet_q]);
  a_front_complete_copy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (packet_count_q != '0) |-> current_complete == complete_q[front_packet_q]);
  a_front_route_copy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (packet_count_q != '0) && front_q.routed |-> front_q.route == route_q[front_packet_q]);
  a_front_parked_copy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (packet_count_q != '0) && front_q.routed |-> front_parked_q == parked_q[front_packet_q]);
  a_discard_hidden : assert property (@(posedge clk_i) disable iff (!rst_ni)
    front_o.valid |-> !(front_o.routed && front_o.route.discard));
  // Holds while the sender keeps to its credits
  a_credit_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(pending_q) + 32'(fifo_count) <= Depth);
  a_pending_fits : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_live_i && tx_live_q |-> 32'(pending_sum) <= Depth);
  a_no_credit_while_down : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tx_live_i |-> !credit_o);
  if (WaitForTail) begin : g_wait_for_tail
    a_wait_for_tail : assert property (@(posedge clk_i) disable iff (!rst_ni)
      front_o.valid && front_o.head |-> current_complete);
  end
  // Closing and the synthesized tail
  a_close_no_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_i |-> !write_i);
  a_close_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    truncate_o |=> !open_q && !truncate_o);
  a_one_synth : assert property (@(posedge clk_i) disable iff (!rst_ni)
    synth_set |-> !synth_q);
  a_synth_front : assert property (@(posedge clk_i) disable iff (!rst_ni)
    synth_q |-> front_q.routed && !front_q.head && front_q.tail && !show_write_q);
  a_synth_pop : assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_synth_q |-> pop_tail_q && !pop_head_q && pop_cut_q);
  a_synth_waits_for_nothing : assert property (@(posedge clk_i) disable iff (!rst_ni)
    synth_q |-> !open_q || (ungranted_q != '0));
  // Reroute and timeout of a routed front head
  a_reroute_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    reroute_i |-> front_o.valid && front_o.head && front_o.routed && !grant_i && !recover_i);
  a_timeout_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    timeout_i |-> front_o.valid && front_o.head && front_o.routed && !grant_i && !recover_i &&
                  !reroute_i);
  a_leave_is_tail : assert property (@(posedge clk_i) disable iff (!rst_ni)
    leave_o |-> (grant_q && pop_tail_q) || (drop && current_framing.tail));
  a_bind_unrouted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bind_valid_i |-> !routed_q[bind_packet_i] || compute_valid_i);
  // verilog_format: on
`endif

endmodule
