// Event FIFO
//
// Events arrive as one port mask per kind and cycle, into a pending register per
// kind that also keeps the stamp of its oldest waiting event. One entry per cycle
// moves to the FIFO, lowest kind first and lowest port within a kind, and an event
// whose kind and port already wait is merged into that entry. An entry that meets
// a full FIFO is dropped and sets the sticky overflow flag.
module kz_event_fifo
  import kz_pkg::*;
#(
  parameter  int unsigned Depth      = 16,
  parameter  int unsigned NumKinds   = 12,
  parameter  int unsigned NumSlots   = 8,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic [    NumKinds-1:0][NumSlots-1:0] events_i,
  input  logic [            15:0]               time_i,
  input  logic                                  pop_i,
  input  logic                                  overflow_clear_i,
  output logic [ApbDataWidth-1:0]               head_o,
  output logic                                  empty_o,
  output logic [  CountWidth-1:0]               count_o,
  output logic                                  overflow_o,
  output logic                                  overflow_event_o
);

  localparam int unsigned TimeWidth = 16;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned KindWidth = $bits(event_e);
  localparam int unsigned PortLsb = 8;
  localparam int unsigned TimeLsb = 16;

  typedef struct packed {
    logic [TimeWidth-1:0] stamp;
    logic [SlotWidth-1:0] port;
    event_e               kind;
  } entry_t;

  // Pending events per kind
  logic   [NumKinds-1:0][ NumSlots-1:0] pending_q;
  logic   [NumKinds-1:0][TimeWidth-1:0] stamp_q;
  logic   [NumKinds-1:0]                kind_any;
  logic   [NumKinds-1:0][SlotWidth-1:0] kind_port;
  logic   [NumKinds-1:0][ NumSlots-1:0] picked;
  logic   [NumKinds-1:0][ NumSlots-1:0] remaining;

  // Entry toward the FIFO
  logic                                 push;
  entry_t                               entry;
  entry_t                               head;
  logic                                 full;
  logic                                 drop;
  logic                                 overflow_q;
  logic                                 overflow_event_q;

  // Lowest waiting port of each kind
  always_comb begin
    foreach (pending_q[k]) begin
      kind_any[k]  = pending_q[k] != '0;
      kind_port[k] = '0;
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (pending_q[k][s]) begin
          kind_port[k] = SlotWidth'(s);
        end
      end
    end
  end

  // Lowest waiting kind
  always_comb begin
    push   = 1'b0;
    entry  = '0;
    picked = '0;
    for (int k = NumKinds - 1; k >= 0; k--) begin
      if (kind_any[k]) begin
        push                    = 1'b1;
        entry.stamp             = stamp_q[k];
        entry.port              = kind_port[k];
        entry.kind              = event_e'(k + 1);
        picked                  = '0;
        picked[k][kind_port[k]] = 1'b1;
      end
    end
  end

  // A kind with nothing left after the pick takes the stamp of new events
  always_comb begin
    foreach (pending_q[k]) begin
      remaining[k] = pending_q[k] & ~picked[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      stamp_q   <= '0;
    end else begin
      foreach (pending_q[k]) begin
        pending_q[k] <= remaining[k] | events_i[k];
        if (remaining[k] == '0 && events_i[k] != '0) begin
          stamp_q[k] <= time_i;
        end
      end
    end
  end

  // Entries, pushed when a slot is free or one is read in the same cycle
  assign drop = push && full && !pop_i;

  kz_fifo #(
    .Depth (Depth),
    .data_t(entry_t)
  ) u_entries (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push && !drop),
    .wdata_i(entry),
    .pop_i  (pop_i),
    .rdata_o(head),
    .empty_o(empty_o),
    .full_o (full),
    .count_o(count_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q       <= 1'b0;
      overflow_event_q <= 1'b0;
    end else begin
      overflow_q       <= drop || (overflow_q && !overflow_clear_i);
      overflow_event_q <= drop;
    end
  end

  always_comb begin
    head_o = '0;
    if (!empty_o) begin
      head_o[TimeLsb+:TimeWidth] = head.stamp;
      head_o[PortLsb+:SlotWidth] = head.port;
      head_o[KindWidth-1:0]      = head.kind;
    end
  end

  assign overflow_o       = overflow_q;
  assign overflow_event_o = overflow_event_q;

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  a_fifo_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(count_o) <= int'(Depth));
  a_pop_not_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i |-> !empty_o);
  a_one_pick : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(picked));
  a_pick_when_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push == (pending_q != '0));
  a_pending_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> (($past(pending_q) & ~$past(picked)) & ~pending_q) == '0);
  a_drop_flagged : assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop |=> overflow_q);
  a_kind_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> entry.kind != EventNone);
  a_event_waits : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> ($past(events_i) & ~pending_q) == '0);
  a_pick_waiting : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (picked & ~pending_q) == '0);
  a_drop_when_full : assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop == (push && int'(count_o) == int'(Depth) && !pop_i));
  a_count_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> count_o == $past(count_o) + CountWidth'($past(push && !drop))
      - CountWidth'($past(pop_i)));
  a_overflow_sticky : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> overflow_o == ($past(drop) || ($past(overflow_o) && !$past(overflow_clear_i))));
  a_overflow_event : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> overflow_event_o == $past(drop));

  for (genvar k = 0; k < NumKinds; k++) begin : g_stamp_assert
    a_stamp_of_oldest : assert property (@(posedge clk_i) disable iff (!rst_ni)
      remaining[k] == '0 && events_i[k] != '0 |=> stamp_q[k] == $past(time_i));
    a_stamp_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
      remaining[k] != '0 |=> $stable(stamp_q[k]));
  end

  // Watched entry: the next one stored once the last watched one is read, with
  // the entries ahead of it counted down by the reads
  logic watch_busy_q;
  entry_t watch_entry_q;
  logic [CountWidth-1:0] watch_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_busy_q  <= 1'b0;
      watch_entry_q <= '0;
      watch_ahead_q <= '0;
    end else if (!watch_busy_q) begin
      if (push && !drop) begin
        watch_busy_q  <= 1'b1;
        watch_entry_q <= entry;
        watch_ahead_q <= count_o - CountWidth'(pop_i);
      end
    end else if (pop_i) begin
      if (watch_ahead_q == '0) begin
        watch_busy_q <= 1'b0;
      end else begin
        watch_ahead_q <= watch_ahead_q - 1'b1;
      end
    end
  end

  a_entry_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_busy_q && pop_i && watch_ahead_q == '0 |-> head == watch_entry_q);
`endif
  // verilog_format: on

endmodule
