// One lane of an input port: flit FIFO, packet records and credit return
//
// Flits go into a flop FIFO, and every head takes a record in a ring of packet
// records that keeps its routing header and, once computed, its route. The front
// register is built a cycle ahead from registered state, with the grant only
// choosing between the prepared outcomes, so the input pins reach nothing but
// the writes. A flit written into a lane with nothing else to show is presented
// the next cycle from a copy of its framing instead. A granted flit leaves the
// FIFO in the next cycle, and a packet routed for discard is dropped one flit per
// cycle instead and never shown.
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
  output logic                         head_accept_o,
  output logic         [ PtrWidth-1:0] head_packet_o,
  output logic                         error_o,
  // Credit return
  input  logic                         tx_live_i,
  output logic                         credit_o,
  // Packet records
  input  logic         [ PtrWidth-1:0] read_packet_i,
  output kz_header_t                   read_header_o,
  output logic                         read_at_self_o,
  output logic                         read_over_budget_o,
  output logic         [ PtrWidth-1:0] front_packet_o,
  output node_t                        front_dest_o,
  input  logic                         compute_valid_i,
  input  logic         [ PtrWidth-1:0] compute_packet_i,
  input  kz_route_t                    compute_route_i,
  input  logic                         response_valid_i,
  input  logic         [ PtrWidth-1:0] response_packet_i,
  input  kz_route_t                    response_route_i,
  input  logic                         recover_i,
  // Allocator and crossbar
  output kz_vc_front_t                 front_o,
  input  logic                         grant_i,
  output logic                         pop_o,
  output logic                         pop_head_o,
  output logic                         pop_tail_o,
  output logic                         pop_poison_o,
  output logic         [DataWidth-1:0] pop_data_o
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
    node_t  dest;
    logic   phase;
    epoch_t epoch;
    logic   at_self;
    logic   over_budget;
  } packet_header_t;

  typedef struct packed {
    logic head;
    logic tail;
  } framing_t;

  function automatic ptr_t next_ptr(input ptr_t ptr);
    return (ptr == ptr_t'(Depth - 1)) ? '0 : ptr + 1'b1;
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
  ptr_t                       write_ptr_q;
  ptr_t                       front_ptr_q;
  count_t                     ungranted_q;

  // Packet records
  packet_header_t [Depth-1:0] header_q;
  kz_route_t      [Depth-1:0] route_q;
  logic           [Depth-1:0] routed_q;
  logic           [Depth-1:0] complete_q;
  ptr_t                       packet_write_q;
  ptr_t                       front_packet_q;
  ptr_t                       last_packet_q;
  count_t                     packet_count_q;
  logic                       open_q;

  // Front and grant
  kz_vc_front_t               front_q;
  logic                       front_complete_q;
  logic                       grant_q;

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

  // Grant and drop
  logic drop;
  logic pop;

  assign drop = !grant_q && (ungranted_q != '0) && front_q.routed && front_q.route.discard;
  assign pop = grant_q || drop;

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
    .pop_i  (pop),
    .rdata_o(pop_slot),
    .empty_o(fifo_empty),
    .full_o (fifo_full),
    .count_o(fifo_count)
  );

  assign pop_o = grant_q;
  assign pop_head_o = pop_slot.head;
  assign pop_tail_o = pop_slot.tail;
  assign pop_poison_o = pop_slot.poison;
  assign pop_data_o = pop_slot.data;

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

  assign front_ptr_advance = next_ptr(front_ptr_q);
  assign front_ptr_idle = drop ? front_ptr_advance : front_ptr_q;
  assign ungranted_up = ungranted_q + 1'b1;
  assign ungranted_down = ungranted_q - 1'b1;
  assign ungranted_hold = accept ? ungranted_up : ungranted_q;
  assign ungranted_advance = accept ? ungranted_q : ungranted_down;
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
      framing_q   <= '0;
      write_ptr_q <= '0;
      front_ptr_q <= '0;
      ungranted_q <= '0;
      grant_q     <= 1'b0;
    end else begin
      if (accept) begin
        framing_q[write_ptr_q] <= '{head: write_head_i, tail: write_tail_i};
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      front_ptr_q <= grant_i ? front_ptr_advance : front_ptr_idle;
      ungranted_q <= grant_i ? ungranted_advance : ungranted_idle;
      grant_q <= grant_i;
    end
  end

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
          over_budget: write_over_budget_i
      };
    end
  end

  // Route state per packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_q    <= '0;
      routed_q   <= '0;
      complete_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (head_accept && packet_write_q == ptr_t'(i)) begin
          routed_q[i]   <= 1'b0;
          complete_q[i] <= write_tail_i;
        end
        if (body_tail_accept && last_packet_q == ptr_t'(i)) begin
          complete_q[i] <= 1'b1;
        end
        if (compute_valid_i && compute_packet_i == ptr_t'(i)) begin
          route_q[i]  <= compute_route_i;
          routed_q[i] <= 1'b1;
        end
        if (response_valid_i && response_packet_i == ptr_t'(i)) begin
          route_q[i]  <= response_route_i;
          routed_q[i] <= 1'b1;
        end
        if (recover_i && front_packet_q == ptr_t'(i)) begin
          routed_q[i] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    read_header_o       = '0;
    read_header_o.dest  = header_q[read_packet_i].dest;
    read_header_o.phase = header_q[read_packet_i].phase;
    read_header_o.epoch = header_q[read_packet_i].epoch;
  end
  assign read_at_self_o = header_q[read_packet_i].at_self;
  assign read_over_budget_o = header_q[read_packet_i].over_budget;
  assign front_packet_o = front_packet_q;
  assign front_dest_o   = header_q[front_packet_q].dest;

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

  // Current packet, with this cycle's route writes
  packet_view_t hold_packet;
  packet_view_t recover_packet;

  always_comb begin
    hold_packet = '{routed: front_q.routed, route: front_q.route, complete: current_complete};
    if (compute_valid_i && compute_packet_i == front_packet_q) begin
      hold_packet.route  = compute_route_i;
      hold_packet.routed = 1'b1;
    end else if (response_valid_i && response_packet_i == front_packet_q) begin
      hold_packet.route  = response_route_i;
      hold_packet.routed = 1'b1;
    end
    recover_packet = hold_packet;
    recover_packet.routed = 1'b0;
  end

  // Following packet, with this cycle's route writes
  packet_view_t following_packet;

  always_comb begin
    following_packet = '{routed: 1'b0, route: front_q.route, complete: 1'b0};
    if (several(packet_count_q)) begin
      following_packet = '{
          routed: routed_q[next_packet],
          route: route_q[next_packet],
          complete: complete_q[next_packet]
      };
      if (compute_valid_i && compute_packet_i == next_packet) begin
        following_packet.route  = compute_route_i;
        following_packet.routed = 1'b1;
      end else if (response_valid_i && response_packet_i == next_packet) begin
        following_packet.route  = response_route_i;
        following_packet.routed = 1'b1;
      end
    end
  end

  // Front without a flit leaving, after a recovery and with a flit leaving.
  // This cycle's write is left out and shown from its copy next cycle.
  logic         hold_present;
  logic         advance_present;
  framing_t     following_framing;
  packet_view_t advance_packet;
  kz_vc_front_t hold_front;
  kz_vc_front_t recover_front;
  kz_vc_front_t advance_front;

  assign hold_present = ungranted_q != '0;
  assign advance_present = several(ungranted_q);
  assign following_framing = framing_q[next_ptr(front_ptr_q)];
  assign advance_packet = current_framing.tail ? following_packet : hold_packet;
  assign hold_front = front_view(hold_present, current_framing, hold_packet);
  assign recover_front = front_view(hold_present, current_framing, recover_packet);
  assign advance_front = front_view(advance_present, following_framing, advance_packet);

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
    logic         complete;
    logic         show_write;
    logic         show_body;
    logic         tail_to_front;
    logic         tail_unblocks;
  } front_state_t;

  front_state_t hold_state;
  front_state_t recover_state;
  front_state_t advance_state;
  front_state_t idle_state;
  front_state_t next_state;

  assign hold_state = '{
          front: hold_front,
          complete: hold_packet.complete,
          show_write: !hold_present,
          show_body: !hold_present && !(hold_packet.routed && hold_packet.route.discard),
          tail_to_front: hold_tail_to_front,
          tail_unblocks: hold_tail_to_front &&
              waits_for_tail(hold_present, current_framing.head, hold_packet)
      };
  assign recover_state = '{
          front: recover_front,
          complete: recover_packet.complete,
          show_write: !hold_present,
          show_body: !hold_present,
          tail_to_front: hold_tail_to_front,
          tail_unblocks: hold_tail_to_front &&
              waits_for_tail(hold_present, current_framing.head, recover_packet)
      };
  assign advance_state = '{
          front: advance_front,
          complete: advance_packet.complete,
          show_write: !advance_present,
          show_body: !advance_present && !(advance_packet.routed && advance_packet.route.discard),
          tail_to_front: advance_tail_to_front,
          tail_unblocks: advance_tail_to_front &&
              waits_for_tail(advance_present, following_framing.head, advance_packet)
      };

  // The grant and the recovery arrive late and only pick between prepared states
  assign idle_state = drop ? advance_state : hold_state;
  assign next_state = grant_i ? advance_state : recover_i ? recover_state : idle_state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q          <= '0;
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
      front_complete_q <= next_state.complete;
      show_write_q     <= next_state.show_write;
      show_body_q      <= next_state.show_body;
      tail_to_front_q  <= next_state.tail_to_front;
      tail_unblocks_q  <= next_state.tail_unblocks;
    end
  end

  // Pending credits
  logic   [CountWidth:0] pending_sum;
  count_t                free_slots;

  assign free_slots = count_t'(Depth) - (fifo_count + count_t'(accept) - count_t'(pop));
  assign pending_sum = {1'b0, pending_q} + (CountWidth + 1)'(pop) +
                       (CountWidth + 1)'(error_credit) - (CountWidth + 1)'(credit_o);
  assign credit_o = tx_live_i && (pending_q != '0);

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
    fifo_count == ungranted_q + count_t'(grant_q));
  a_pop_not_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop |-> !fifo_empty);
  a_packet_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(packet_count_q) <= Depth);
  a_grant_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_i |-> front_o.valid && (!front_o.head || front_o.routed));
  a_drop_not_granted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop |-> !grant_i && !recover_i);
  a_recover_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    recover_i |-> front_o.valid && front_o.head && front_o.routed && !grant_i);
  a_pop_is_granted_flit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_q |-> pop_slot.head == $past(front_o.head) && pop_slot.tail == $past(front_o.tail));
  a_framing_copy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ungranted_q != '0) |-> current_framing == framing_q[front_ptr_q]);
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
  // verilog_format: on
`endif

endmodule
