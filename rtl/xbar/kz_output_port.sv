// Output register, per-lane credit counters and held-head counts of one port
//
// The output register drives the link while tx_live is high, and a flit
// switched for drain, or while tx_live is low, is discarded there and counted.
// On a network port each escape and control flit sent leaves a marker in its
// lane's queue, and each credit that comes back for it removes the oldest. A
// bound head is held in its bank's count from its switch cycle until its credit
// returns, and rx_live low releases every held head at once.
module kz_output_port
  import kz_pkg::*;
#(
  parameter kz_cfg_t     Cfg       = KzDefaultCfg,
  parameter type         flit_t    = kz_flit_t,
  parameter type         credit_t  = kz_credit_t,
  parameter int unsigned PortIndex = 0
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  flit_t                             flit_i,
  input  kz_xbar_sel_t                      sel_i,
  output flit_t                             flit_o,
  input  credit_t                           credit_i,
  input  logic                              rx_live_i,
  input  logic                              tx_live_i,
  input  logic               [NumLanes-1:0] credit_take_i,
  output kz_credit_state_t                  credit_state_o,
  output kz_resident_delta_t                count_o,
  output kz_out_events_t                    events_o
);

  typedef logic [CreditWidth-1:0] count_t;

  // Buffer depth behind this port per lane, the egress buffers for port 0
  localparam bit IsLocal = PortIndex == PortLocal;
  localparam int unsigned AdaptiveDepth = IsLocal ? Cfg.EgressAdaptiveDepth : Cfg.AdaptiveDepth;
  localparam int unsigned EscapeDepth = IsLocal ? Cfg.EgressEscapeDepth : Cfg.EscapeDepth;
  localparam int unsigned ControlDepth = IsLocal ? Cfg.MailboxDepth : Cfg.ControlDepth;
  localparam count_t [NumLanes-1:0] LaneDepth = {
    count_t'(ControlDepth), count_t'(EscapeDepth), count_t'(AdaptiveDepth)
  };

  // Held heads of the escape and control lanes
  localparam int unsigned NumHeld = EscapeDepth + ControlDepth;
  localparam int unsigned HeldWidth = $clog2(NumHeld + 1);
  localparam int unsigned NumQueues = 2;
  localparam lane_e [NumQueues-1:0] QueueLane = {LaneControl, LaneEscape};
  localparam int unsigned MaxDepth = (EscapeDepth > ControlDepth) ? EscapeDepth : ControlDepth;
  localparam int unsigned PtrWidth = (MaxDepth > 1) ? $clog2(MaxDepth) : 1;

  typedef struct packed {
    logic counted;
    logic bank;
  } marker_t;

  flit_t                 flit_q;
  logic                  discard_q;
  count_t [NumLanes-1:0] count_q;
  flit_t                 flit_d;
  logic                  discard_d;
  logic                  discard;
  count_t [NumLanes-1:0] count_without_take;
  count_t [NumLanes-1:0] count_with_take;
  count_t [NumLanes-1:0] count_d;

  logic   [NumQueues-1:0]                returned_q;
  count_t [NumQueues-1:0]                advertised_q;
  count_t [NumQueues-1:0]                outstanding_q;
  logic   [NumBanks-1:0][HeldWidth-1:0]  held_q;
  logic   [NumQueues-1:0]                push;
  logic   [NumQueues-1:0]                pop;
  logic   [NumBanks-1:0][DeltaWidth-1:0] inc;
  logic   [NumBanks-1:0][DeltaWidth-1:0] dec;

  // The crossbar reads the rewrite fields of the setting, and port 0 reads
  // only the drain flag
  /* verilator lint_off UNUSEDSIGNAL */
  kz_xbar_sel_t sel_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign sel_unused = sel_i;

  // Output register. The valid bit is kept only for a flit that may be sent,
  // and the register is sent only while tx_live is still high.
  always_comb begin
    flit_d = flit_i;
    flit_d.valid = flit_i.valid && !sel_i.drain && tx_live_i;
    discard_d = flit_i.valid && (sel_i.drain || !tx_live_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_q    <= '0;
      discard_q <= 1'b0;
    end else begin
      flit_q    <= flit_d;
      discard_q <= discard_d;
    end
  end

  always_comb begin
    flit_o = flit_q;
    flit_o.valid = flit_q.valid && tx_live_i;
  end

  // Discarded flits, one a cycle at most
  assign discard = discard_q || (flit_q.valid && !tx_live_i);
  assign events_o.drain_flit = discard;
  assign events_o.drain_packet = discard && flit_q.tail;

  // Credit counters, held at zero while the link is down. The take arrives
  // late from the allocator, so both outcomes are formed first and the take
  // only selects between them.
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      count_t stepped_up;
      count_t stepped_down;
      stepped_up = count_q[lane] + 1'b1;
      stepped_down = count_q[lane] - 1'b1;
      count_without_take[lane] = credit_i.credit[lane] ? stepped_up : count_q[lane];
      count_with_take[lane] = credit_i.credit[lane] ? count_q[lane] : stepped_down;
      count_d[lane] = !rx_live_i ? '0 :
          credit_take_i[lane] ? count_with_take[lane] : count_without_take[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign credit_state_o.count = count_q;

  // Held heads. Only the escape and control lanes carry bound heads, and each
  // has a marker queue as deep as the far end's lane.
  if (IsLocal) begin : g_local
    // Ejection is delivery, so port 0 holds nothing
    assign returned_q = '0;
    assign advertised_q = '0;
    assign outstanding_q = '0;
    assign held_q = '0;
    assign push = '0;
    assign pop = '0;
    assign inc = '0;
    assign dec = '0;
  end else begin : g_network
    marker_t [NumQueues-1:0][MaxDepth-1:0] marker_q;
    logic    [NumQueues-1:0][PtrWidth-1:0] write_q;
    logic    [NumQueues-1:0][PtrWidth-1:0] read_q;
    logic                                  head_held;
    marker_t [NumQueues-1:0]               oldest;

    function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr,
                                                     input count_t depth);
      return (ptr == PtrWidth'(depth - 1'b1)) ? '0 : ptr + 1'b1;
    endfunction

    // A flit leaves a marker in the cycle it crosses the switch, so that a
    // head is in its bank's count no later than the input port's -1 for it.
    assign head_held = flit_i.valid && flit_i.head && sel_i.bound && !sel_i.drain &&
        (sel_i.lane == LaneEscape || sel_i.lane == LaneControl) && rx_live_i && tx_live_i;

    // The far end first gives back its whole lane, stale flits included, and
    // only then the credits of flits sent since rx_live rose. The returned
    // credit is registered to keep the link pins off the counts.
    always_comb begin
      for (int unsigned queue = 0; queue < NumQueues; queue++) begin
        push[queue] = flit_i.valid && !sel_i.drain && sel_i.lane == QueueLane[queue] &&
            rx_live_i && tx_live_i;
        pop[queue] = returned_q[queue] && rx_live_i && advertised_q[queue] == '0;
        oldest[queue] = marker_q[queue][read_q[queue]];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        returned_q    <= '0;
        advertised_q  <= '0;
        marker_q      <= '0;
        write_q       <= '0;
        read_q        <= '0;
        outstanding_q <= '0;
      end else begin
        for (int unsigned queue = 0; queue < NumQueues; queue++) begin
          returned_q[queue] <= credit_i.credit[QueueLane[queue]] && rx_live_i;
          if (!rx_live_i) begin
            advertised_q[queue]  <= LaneDepth[QueueLane[queue]];
            write_q[queue]       <= '0;
            read_q[queue]        <= '0;
            outstanding_q[queue] <= '0;
          end else begin
            if (returned_q[queue] && advertised_q[queue] != '0) begin
              advertised_q[queue] <= advertised_q[queue] - 1'b1;
            end
            if (push[queue]) begin
              marker_q[queue][write_q[queue]] <= '{counted: head_held, bank: sel_i.bank};
              write_q[queue] <= next_ptr(write_q[queue], LaneDepth[QueueLane[queue]]);
            end
            if (pop[queue]) begin
              read_q[queue] <= next_ptr(read_q[queue], LaneDepth[QueueLane[queue]]);
            end
            outstanding_q[queue] <= outstanding_q[queue] + count_t'(push[queue]) -
                count_t'(pop[queue]);
          end
        end
      end
    end

    // Count changes. A drop releases all that is held, and nothing is counted
    // or returned while rx_live is low.
    always_comb begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        inc[bank] = DeltaWidth'(head_held && sel_i.bank == bank[0]);
        dec[bank] = '0;
        if (!rx_live_i) begin
          dec[bank] = DeltaWidth'(held_q[bank]);
        end else begin
          for (int unsigned queue = 0; queue < NumQueues; queue++) begin
            dec[bank] += DeltaWidth'(pop[queue] && oldest[queue].counted &&
                oldest[queue].bank == bank[0]);
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= '0;
      end else begin
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          held_q[bank] <= held_q[bank] + HeldWidth'(inc[bank]) - HeldWidth'(dec[bank]);
        end
      end
    end
  end

  assign count_o.inc = inc;
  assign count_o.dec = dec;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned CountLimit = 1 << CreditWidth;
  localparam bit DepthsFit = AdaptiveDepth < CountLimit && EscapeDepth < CountLimit &&
      ControlDepth < CountLimit;

  initial begin
    a_depth_fits :
    assert (DepthsFit)
    else $fatal(1, "lane depth does not fit the credit counter");
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_assert
    a_count_in_depth :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[lane] <= LaneDepth[lane]);
    a_take_with_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_take_i[lane] |-> count_q[lane] != '0);
    a_credit_in_depth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_live_i && credit_i.credit[lane] && !credit_take_i[lane]
      |-> count_q[lane] < LaneDepth[lane]);
    a_dead_link_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rx_live_i |=> count_q[lane] == '0);
  end
  a_send_while_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flit_o.valid |-> tx_live_i);
  a_drain_never_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sel_i.drain && flit_i.valid |=> !flit_o.valid && discard);
  a_drain_selected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_i.drain |-> sel_i.valid);
  a_sent_or_discarded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(flit_o.valid && discard));

  // Held heads
  localparam bit HeldFits = NumHeld < (1 << DeltaWidth);

  initial begin
    a_held_fits :
    assert (HeldFits)
    else $fatal(1, "held heads do not fit the count delta");
  end

  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_assert_queue
    a_queue_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      push[queue] |-> outstanding_q[queue] < LaneDepth[QueueLane[queue]] || pop[queue]);
    a_return_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      returned_q[queue] && rx_live_i && advertised_q[queue] == '0 |-> outstanding_q[queue] != '0);
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_assert_bank
    a_held_not_negative :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      HeldWidth'(dec[bank]) <= held_q[bank] + HeldWidth'(inc[bank]));
    a_held_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q[bank] <= HeldWidth'(NumHeld));
    a_drop_releases :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rx_live_i |=> held_q[bank] == '0);
  end
`endif

endmodule
