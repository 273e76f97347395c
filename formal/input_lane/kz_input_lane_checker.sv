// Order and credit checker of an input lane, bound into every lane by the unit testbench
//
// We keep the lane's owed flits in a reference queue in arrival order, with
// the poisoned tail that a close marks or adds, and compare each popped flit
// with the oldest one granted. The sender is modelled at zero link latency to
// tell how many credits it can hold at most. Flits of a packet routed for
// discard leave without a grant, so they are purged when the front moves on,
// and the credit checks pause while any of them is still owed.
module kz_input_lane_checker
  import kz_pkg::*;
#(
  parameter  int unsigned Depth       = 16,
  parameter  bit          WaitForTail = 1'b0,
  localparam int unsigned PtrWidth    = (Depth > 1) ? $clog2(Depth) : 1
) (
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic                        write_i,
  input logic                        write_head_i,
  input logic                        write_tail_i,
  input logic                        write_poison_i,
  input logic        [DataWidth-1:0] write_data_i,
  input logic                        head_accept_o,
  input logic         [PtrWidth-1:0] head_packet_o,
  input logic                        error_o,
  input logic                        close_i,
  input logic                        tx_live_i,
  input logic                        credit_o,
  input logic         [PtrWidth-1:0] front_packet_o,
  input logic                        compute_valid_i,
  input logic         [PtrWidth-1:0] compute_packet_i,
  input kz_route_t                   compute_route_i,
  input logic                        response_valid_i,
  input logic         [PtrWidth-1:0] response_packet_i,
  input kz_route_t                   response_route_i,
  input kz_vc_front_t                front_o,
  input logic                        grant_i,
  input logic                        pop_o,
  input logic                        pop_head_o,
  input logic                        pop_tail_o,
  input logic                        pop_poison_o,
  input logic        [DataWidth-1:0] pop_data_o
);

`ifndef SYNTHESIS
  typedef struct {
    logic                 head;
    logic                 tail;
    logic                 poison;
    logic [DataWidth-1:0] data;
    int unsigned          packet;
    logic                 synthesized;
  } item_t;

  item_t       owed[$];
  item_t       granted_q;
  logic        granted_valid_q;
  logic        open_q;
  int unsigned last_packet_q;
  int unsigned next_packet_q;
  int unsigned packet_of[Depth];
  bit          discarded[int unsigned];
  int unsigned open_items_q;
  int unsigned sender_credits_q;
  logic        sender_broke_q;
  logic        credit_short_q;
  int unsigned slots_used;
  int unsigned owed_discarded;
  logic        credit_short;

  // Items still owed and buffer slots they hold
  always_comb begin
    slots_used = int'(granted_valid_q && !granted_q.synthesized);
    owed_discarded = 0;
    foreach (owed[i]) begin
      slots_used += int'(!owed[i].synthesized);
      owed_discarded += int'(discarded.exists(owed[i].packet));
    end
  end

  assign credit_short = tx_live_i && !credit_o && sender_credits_q + slots_used < Depth;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed.delete();
      last_packet_q    <= 0;
      next_packet_q    <= 0;
      discarded.delete();
      granted_q        <= '{default: '0};
      granted_valid_q  <= 1'b0;
      open_q           <= 1'b0;
      open_items_q     <= 0;
      sender_credits_q <= 0;
      sender_broke_q   <= 1'b0;
      credit_short_q   <= 1'b0;
    end else begin
      item_t       oldest;
      int unsigned open_after;
      logic        accepted;

      // Packets numbered in arrival order, the lane's record index names the newest
      if (compute_valid_i && compute_route_i.discard) begin
        discarded[packet_of[compute_packet_i]] = 1'b1;
      end
      if (response_valid_i && response_route_i.discard) begin
        discarded[packet_of[response_packet_i]] = 1'b1;
      end

      // Dropped flits of a discarded packet are gone once another packet is at the front
      while (owed.size() != 0 && owed[0].packet != packet_of[front_packet_o] &&
             discarded.exists(owed[0].packet)) begin
        void'(owed.pop_front());
      end

      // Grant takes the oldest owed item
      open_after = open_items_q;
      granted_valid_q <= grant_i;
      if (grant_i && owed.size() != 0) begin
        oldest = owed.pop_front();
        granted_q <= oldest;
        if (open_items_q == owed.size() + 1) begin
          open_after = open_items_q - 1;
        end
      end

      // Close marks the last owed flit of the open packet, or adds a tail
      accepted = write_i && !error_o;
      if (close_i && open_q) begin
        if (open_after != 0) begin
          owed[owed.size()-1].tail = 1'b1;
          owed[owed.size()-1].poison = 1'b1;
        end else begin
          owed.push_back('{head: 1'b0, tail: 1'b1, poison: 1'b1, data: '0,
                           packet: last_packet_q, synthesized: 1'b1});
        end
        open_after = 0;
        open_q <= 1'b0;
      end else if (accepted) begin
        owed.push_back('{head: write_head_i, tail: write_tail_i, poison: write_poison_i,
                         data: write_data_i, packet: write_head_i ? next_packet_q : last_packet_q,
                         synthesized: 1'b0});
        open_q <= !write_tail_i;
        open_after = write_tail_i ? 0 : write_head_i ? 1 : open_after + 1;
      end
      open_items_q <= open_after;
      if (head_accept_o) begin
        packet_of[head_packet_o] = next_packet_q;
        last_packet_q <= next_packet_q;
        next_packet_q <= next_packet_q + 1;
      end

      // Sender at zero latency. A write beyond its credits is the testbench
      // probing the overflow check, and the credit checks rest until the link
      // drops again.
      if (!tx_live_i) begin
        sender_credits_q <= 0;
        sender_broke_q   <= 1'b0;
      end else begin
        if (write_i && sender_credits_q == 0) begin
          sender_broke_q <= 1'b1;
        end
        sender_credits_q <= sender_credits_q + int'(credit_o) -
            int'(write_i && sender_credits_q != 0);
      end
      credit_short_q <= credit_short;
    end
  end

  logic checking_credits;
  logic owed_empty;

  assign checking_credits = !sender_broke_q && owed_discarded == 0;
  assign owed_empty = owed.size() == 0;

  // verilog_format: off
  a_lane_pop_follows_grant : assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_i |=> pop_o);
  a_lane_no_pop_without_grant : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !grant_i |=> !pop_o);
  a_lane_grant_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_i |-> !owed_empty);
  a_lane_pop_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_o && granted_valid_q |-> pop_data_o == granted_q.data && pop_head_o == granted_q.head &&
                                 pop_tail_o == granted_q.tail && pop_poison_o == granted_q.poison);
  a_lane_shown_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    front_o.valid |-> !owed_empty);
  a_lane_owed_shown : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !WaitForTail && !owed_empty && owed_discarded == 0 |-> front_o.valid);
  a_lane_credits_fit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    checking_credits |-> sender_credits_q + slots_used <= Depth);
  a_lane_credit_returned : assert property (@(posedge clk_i) disable iff (!rst_ni)
    checking_credits && credit_short_q |-> !credit_short);
  // verilog_format: on
`endif

endmodule
