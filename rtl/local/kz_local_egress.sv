// Local egress
//
// Flits from the local output port are buffered per lane, and a packet is
// counted as ready once its tail is in the buffer. A round-robin pick among the
// lanes with a ready packet chooses the next packet, which then streams whole
// through an output register onto AXI4-Stream, so every output bit leaves a flop.
// A packet that carried poison on any flit is popped one flit per cycle without
// entering the register and counted, and a packet cut when port 0 stops is closed
// as such a packet. Each lane returns a credit when one of its flits leaves
// egress, starting with its free slots when the router is enabled. Only the
// adaptive and escape lanes are built, because control-lane flits go to the
// mailbox.
module kz_local_egress
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg            = KzDefaultCfg,
  parameter type     flit_t         = kz_flit_t,
  parameter type     credit_t       = kz_credit_t,
  parameter type     axis_out_req_t = kz_axis_out_req_t,
  parameter type     axis_rsp_t     = kz_axis_rsp_t
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  // Only the enable bit and the node address are needed here
  input  kz_node_cfg_t  node_cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  flit_t         flit_i,
  output credit_t       credit_o,
  output axis_out_req_t req_o,
  input  axis_rsp_t     rsp_i,
  output logic          poison_drop_o
);

  localparam int unsigned LaneWidth = $bits(lane_e);

  typedef struct packed {
    logic                 head;
    logic                 tail;
    logic [DataWidth-1:0] data;
  } egress_flit_t;

  function automatic int unsigned lane_depth(input int unsigned lane);
    return (lane == int'(LaneEscape)) ? Cfg.EgressEscapeDepth : Cfg.EgressAdaptiveDepth;
  endfunction

  logic                         enable;
  logic                         enable_q;
  logic                         enable_rise;

  // Per lane buffers
  // verilator lint_off UNUSEDSIGNAL
  // The control lane has no buffer to pop
  logic         [ NumLanes-1:0] pop;
  logic         [ NumLanes-1:0] dropped;
  logic         [ NumLanes-1:0] delivered;
  // verilator lint_on UNUSEDSIGNAL
  egress_flit_t [ NumLanes-1:0] front;
  logic         [ NumLanes-1:0] front_poisoned;
  logic         [ NumLanes-1:0] ready;
  logic         [ NumLanes-1:0] credit;

  // Packet being sent
  logic         [ NumLanes-1:0] lane_q;
  egress_flit_t                 current;
  logic                         current_poisoned;
  logic                         active;
  logic                         send;
  logic                         take;
  logic                         tail_taken;
  logic                         pick;
  logic         [ NumLanes-1:0] pick_req;
  logic         [ NumLanes-1:0] pick_gnt;

  // User bits held for the body beats
  // verilator lint_off UNUSEDSIGNAL
  // Only the destination and the cause are read from the header
  kz_header_t                   header;
  // verilator lint_on UNUSEDSIGNAL
  logic                         reinject;
  logic                         poison_drop_q;

  // Output register
  logic                         load;
  logic                         out_valid_q;
  logic                         out_taken;
  logic         [ NumLanes-1:0] out_lane_q;
  logic         [DataWidth-1:0] out_data_q;
  logic                         out_last_q;
  logic                         out_first_q;
  logic                         out_reinject_q;
  eject_cause_e                 out_cause_q;

  assign enable      = node_cfg_i.enable;
  assign enable_rise = enable && !enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable;
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    if (l == int'(LaneControl)) begin : g_unused
      assign front[l]          = '0;
      assign front_poisoned[l] = 1'b0;
      assign ready[l]          = 1'b0;
      assign credit[l]         = 1'b0;
    end else begin : g_built
      localparam int unsigned Depth = lane_depth(l);
      localparam int unsigned LaneCountWidth = $clog2(Depth + 1);
      localparam int unsigned PtrWidth = $clog2(Depth);

      // Nothing leaves before its tail, so a lane must hold a whole packet
      if (Depth < MaxPacketFlits) begin : g_too_shallow
        $fatal(1, "egress lane %0d holds %0d flits, less than a packet", l, Depth);
      end

      logic                              push;
      logic                              close;
      logic                              open_q;
      logic                              poison_seen_q;
      egress_flit_t                      wdata;
      logic                              packet_poisoned;
      egress_flit_t [         Depth-1:0] slot_q;
      logic         [      PtrWidth-1:0] write_ptr_q;
      logic         [      PtrWidth-1:0] read_ptr_q;
      logic         [      PtrWidth-1:0] write_next;
      logic         [      PtrWidth-1:0] read_next;
      logic         [      PtrWidth-1:0] last_ptr;
      logic         [LaneCountWidth-1:0] flit_count;
      logic         [LaneCountWidth-1:0] packet_count;
      logic                              packets_empty;
      logic         [LaneCountWidth-1:0] pending_q;
      logic         [LaneCountWidth-1:0] free_next;
      logic         [LaneCountWidth-1:0] freed;

      assign push            = flit_i.valid && (flit_i.lane == lane_e'(l));
      assign wdata.head      = flit_i.head;
      assign wdata.tail      = flit_i.tail;
      assign wdata.data      = flit_i.data;
      assign packet_poisoned = poison_seen_q || flit_i.poison;

      // A packet still open when port 0 stops, in the cycle after enable clears, never gets
      // the rest of its flits, because port 0 drains them. Nothing of it has left, so its last
      // flit is marked as the tail and the packet is dropped as a poisoned one.
      assign close           = !enable_q && open_q;

      // Flit storage, whose fill the credits bound
      assign write_next      = (write_ptr_q == PtrWidth'(Depth - 1)) ? '0 : write_ptr_q + 1'b1;
      assign read_next       = (read_ptr_q == PtrWidth'(Depth - 1)) ? '0 : read_ptr_q + 1'b1;
      assign last_ptr        = (write_ptr_q == '0) ? PtrWidth'(Depth - 1) : write_ptr_q - 1'b1;
      assign front[l]        = slot_q[read_ptr_q];

      always_ff @(posedge clk_i) begin
        if (push) begin
          slot_q[write_ptr_q] <= wdata;
        end else if (close) begin
          slot_q[last_ptr].tail <= 1'b1;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          write_ptr_q <= '0;
          read_ptr_q  <= '0;
          flit_count  <= '0;
        end else begin
          if (push) begin
            write_ptr_q <= write_next;
          end
          if (pop[l]) begin
            read_ptr_q <= read_next;
          end
          flit_count <= flit_count + LaneCountWidth'(push) - freed;
        end
      end

      // One entry per packet whose tail is buffered or that was closed
      /* verilator lint_off PINCONNECTEMPTY */
      kz_fifo #(
        .Depth (Depth),
        .data_t(logic)
      ) u_packets (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i ((push && flit_i.tail) || close),
        .wdata_i(packet_poisoned || close),
        .pop_i  (pop[l] && front[l].tail),
        .rdata_o(front_poisoned[l]),
        .empty_o(packets_empty),
        .full_o (),
        .count_o(packet_count)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      // Open packet
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          open_q        <= 1'b0;
          poison_seen_q <= 1'b0;
        end else if (close) begin
          open_q        <= 1'b0;
          poison_seen_q <= 1'b0;
        end else if (push) begin
          open_q        <= !flit_i.tail;
          poison_seen_q <= packet_poisoned && !flit_i.tail;
        end
      end

      // A lane whose last ready packet leaves in this cycle is not offered again
      assign ready[l]  = (tail_taken && lane_q[l]) ? (int'(packet_count) > 1) : !packets_empty;

      // Pending credits, loaded with the free slots when the router is enabled. Port 0 sends
      // nothing in that cycle, so only a freed slot changes the fill.
      assign freed     = LaneCountWidth'(dropped[l]) + LaneCountWidth'(delivered[l]);
      assign free_next = LaneCountWidth'(Depth) - flit_count + freed;
      assign credit[l] = enable && (pending_q != '0);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          pending_q <= '0;
        end else if (!enable) begin
          pending_q <= '0;
        end else if (enable_rise) begin
          pending_q <= free_next;
        end else begin
          pending_q <= pending_q + freed - LaneCountWidth'(credit[l]);
        end
      end
    end
  end

  // Current packet, lane_q is one-hot or zero
  always_comb begin
    current          = '0;
    current_poisoned = 1'b0;
    foreach (lane_q[l]) begin
      if (lane_q[l]) begin
        current          = current | front[l];
        current_poisoned = current_poisoned | front_poisoned[l];
      end
    end
  end

  assign active     = lane_q != '0;
  assign send       = active && !current_poisoned;
  assign load       = !out_valid_q || rsp_i.tready;
  assign take       = active && (current_poisoned || load);
  assign tail_taken = take && current.tail;
  assign pop        = take ? lane_q : '0;

  // Lane pick
  assign pick       = !active || tail_taken;
  assign pick_req   = pick ? ready : '0;

  // The one-hot grant is used, not its index
  /* verilator lint_off PINCONNECTEMPTY */
  kz_rr_arbiter #(
    .NumReq(NumLanes)
  ) u_pick (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (pick_req),
    .update_i (pick),
    .gnt_o    (pick_gnt),
    .gnt_idx_o(),
    .valid_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
    end else if (pick) begin
      lane_q <= pick_gnt;
    end
  end

  // User bits, taken from the head
  assign header   = header_of(current.data);
  assign reinject = header.dest != node_cfg_i.self;

  // Output register, loaded when empty or taken. A body beat always follows its own
  // head in the register, because a packet streams whole, so reinject and cause are
  // loaded on the head only. The user bits are reset even though they are data,
  // because the all-reduce engine decodes first while TVALID is low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q    <= 1'b0;
      out_lane_q     <= '0;
      out_first_q    <= 1'b0;
      out_reinject_q <= 1'b0;
      out_cause_q    <= EjectNone;
    end else if (load) begin
      out_valid_q <= send;
      if (send) begin
        out_lane_q  <= lane_q;
        out_first_q <= current.head;
      end
      if (send && current.head) begin
        out_reinject_q <= reinject;
        out_cause_q    <= header.eject_cause;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && send) begin
      out_data_q <= current.data;
      out_last_q <= current.tail;
    end
  end

  // A slot is freed when its flit leaves egress, not when it moves into the output
  // register. The lane then never holds more flits than its depth, which is what
  // port 0's output counts. A lane can free two slots in one cycle, a delivered beat
  // and a dropped flit of its next packet.
  assign out_taken = out_valid_q && rsp_i.tready;
  assign dropped   = current_poisoned ? pop : '0;
  assign delivered = out_taken ? out_lane_q : '0;

  always_comb begin
    req_o                = '0;
    req_o.tvalid         = out_valid_q;
    req_o.tdata          = out_data_q;
    req_o.tlast          = out_last_q;
    req_o.tuser.first    = out_first_q;
    req_o.tuser.reinject = out_reinject_q;
    req_o.tuser.cause    = out_cause_q;
    req_o.tuser.control  = 1'b0;
  end

  always_comb begin
    credit_o        = '0;
    credit_o.credit = credit;
  end

  // Poisoned packets, counted as their tail is dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_drop_q <= 1'b0;
    end else begin
      poison_drop_q <= tail_taken && current_poisoned;
    end
  end

  assign poison_drop_o = poison_drop_q;

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  logic check_axis_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_axis_open_q <= 1'b0;
    end else if (req_o.tvalid && rsp_i.tready) begin
      check_axis_open_q <= !req_o.tlast;
    end
  end

  a_lane_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    flit_i.valid |-> flit_i.lane != LaneWidth'(NumLanes));
  a_axis_valid_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.tvalid && !rsp_i.tready |=> req_o.tvalid);
  a_axis_data_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.tvalid && !rsp_i.tready |=>
      $stable(req_o.tdata) && $stable(req_o.tlast) && $stable(req_o.tuser));
  a_packet_whole : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.tvalid && rsp_i.tready && !req_o.tlast |=> req_o.tvalid);
  a_lane_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(lane_q));
  a_first_outside_packet : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.tvalid |-> req_o.tuser.first == !check_axis_open_q);
  a_next_beat_buffered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.tvalid && !req_o.tlast |-> send && !current.head);
  a_out_lane_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.tvalid |-> $onehot(out_lane_q));
  a_held_beat_not_popped : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.tvalid && !rsp_i.tready |-> pop == '0 || current_poisoned);

  a_no_control_flit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    flit_i.valid |-> flit_i.lane != LaneControl);
  a_stopped_no_flit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !enable_q |-> !flit_i.valid);

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_check
    if (l != int'(LaneControl)) begin : g_built
      localparam int unsigned Depth = lane_depth(l);

      // Credits sent and not yet used by a flit, lost with port 0's counters on a disable
      int check_outstanding_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          check_outstanding_q <= 0;
        end else if (!enable) begin
          check_outstanding_q <= 0;
        end else begin
          check_outstanding_q <= check_outstanding_q + int'(credit[l]) -
            int'(g_lane[l].g_built.push);
        end
      end

      a_head_outside_packet : assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_lane[l].g_built.push |-> flit_i.head == !g_lane[l].g_built.open_q);
      a_flit_with_credit : assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_lane[l].g_built.push |-> check_outstanding_q != 0);
      a_credit_conserved : assert property (@(posedge clk_i) disable iff (!rst_ni)
        enable && enable_q |-> int'(g_lane[l].g_built.pending_q) +
          int'(g_lane[l].g_built.flit_count) + check_outstanding_q == int'(Depth));
      a_credit_in_depth : assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(g_lane[l].g_built.pending_q) + int'(g_lane[l].g_built.flit_count) <= int'(Depth));
      a_closed_when_stopped : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !enable_q |=> !g_lane[l].g_built.open_q);
      a_packets_in_flits : assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_lane[l].g_built.packet_count <= g_lane[l].g_built.flit_count);
      a_current_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_q[l] |-> !g_lane[l].g_built.packets_empty);
    end
  end
`endif
  // verilog_format: on

endmodule
