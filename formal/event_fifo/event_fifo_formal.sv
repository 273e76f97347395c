// Event FIFO proof harness, three entries of three kinds from two ports
module event_fifo_formal
  import kz_pkg::*;
#(
  localparam int unsigned Depth = 3,
  localparam int unsigned NumKinds = 3,
  localparam int unsigned NumSlots = 2
) (
  input logic                               clk_i,
  input logic                               rst_ni,
  input logic [NumKinds-1:0][NumSlots-1:0] events_i,
  input logic [              15:0]          time_i,
  input logic                               pop_i,
  input logic                               overflow_clear_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned KindWidth = $clog2(NumKinds);
  localparam int unsigned IndexWidth = 3;

  logic [ApbDataWidth-1:0] head;
  logic empty;
  logic [CountWidth-1:0] count;
  logic overflow;
  logic overflow_event;

  kz_event_fifo #(
    .Depth   (Depth),
    .NumKinds(NumKinds),
    .NumSlots(NumSlots)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .events_i        (events_i),
    .time_i          (time_i),
    .pop_i           (pop_i),
    .overflow_clear_i(overflow_clear_i),
    .head_o          (head),
    .empty_o         (empty),
    .count_o         (count),
    .overflow_o      (overflow),
    .overflow_event_o(overflow_event)
  );

  // Free constants: registers with no initial value that keep it. Yosys reads
  // no anyconst attribute through read_slang, so we use these instead.
  logic [IndexWidth-1:0] watch_index;
  logic [KindWidth-1:0] watch_kind;

  always_ff @(posedge clk_i) begin
    watch_index <= watch_index;
    watch_kind  <= watch_kind;
  end

  // Reset first, then reads of a non-empty FIFO only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) assume (!pop_i || !empty);
  end

  // Entry as the register shows it
  function automatic logic [ApbDataWidth-1:0] word_of(input logic [15:0] stamp,
                                                      input logic [SlotWidth-1:0] port,
                                                      input logic [3:0] kind);
    logic [ApbDataWidth-1:0] word;
    word = '0;
    word[31:16] = stamp;
    word[8+:SlotWidth] = port;
    word[3:0] = kind;
    return word;
  endfunction

  // Reference count and overflow flag
  logic picked;
  logic meets_full;
  logic stored;
  logic [CountWidth-1:0] model_count_q;
  logic model_overflow_q;
  logic model_drop_q;

  assign picked = u_dut.push;
  assign meets_full = picked && model_count_q == CountWidth'(Depth) && !pop_i;
  assign stored = picked && !meets_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
      model_overflow_q <= 1'b0;
      model_drop_q <= 1'b0;
    end else begin
      model_count_q <= model_count_q + CountWidth'(stored) - CountWidth'(pop_i);
      model_overflow_q <= meets_full || (model_overflow_q && !overflow_clear_i);
      model_drop_q <= meets_full;
    end
  end

  a_count : assert property (@(posedge clk_i) disable iff (!rst_ni) count == model_count_q);
  a_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(model_count_q) <= int'(Depth));
  a_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    empty == (model_count_q == '0));
  a_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    overflow == model_overflow_q);
  a_overflow_event : assert property (@(posedge clk_i) disable iff (!rst_ni)
    overflow_event == model_drop_q);
  a_drop_when_full : assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_dut.drop == meets_full);

  // Watched entry: the one stored at a free index must be the one read at that index
  logic [IndexWidth:0] stored_q;
  logic [IndexWidth:0] popped_q;
  logic [ApbDataWidth-1:0] watch_word_q;
  logic watch_in_q;
  logic watch_out_q;
  logic watch_read;

  assign watch_read = pop_i && popped_q == {1'b0, watch_index};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
      popped_q <= '0;
      watch_word_q <= '0;
      watch_in_q <= 1'b0;
      watch_out_q <= 1'b0;
    end else begin
      if (stored && stored_q != '1) begin
        stored_q <= stored_q + 1'b1;
      end
      if (pop_i && popped_q != '1) begin
        popped_q <= popped_q + 1'b1;
      end
      if (stored && stored_q == {1'b0, watch_index}) begin
        watch_in_q <= 1'b1;
        watch_word_q <= word_of(u_dut.entry.stamp, u_dut.entry.port, u_dut.entry.kind);
      end
      if (watch_read) begin
        watch_out_q <= 1'b1;
      end
    end
  end

  a_watch_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !watch_read || (watch_in_q && !watch_out_q && head == watch_word_q));
  a_no_extra_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
    popped_q <= stored_q);

  // Watched kind: its events wait per port until one entry takes each, and the
  // entry carries the stamp of the oldest event that waited with it
  logic kind_pick;
  logic [NumSlots-1:0] pick_mask;
  logic [NumSlots-1:0] kind_left;
  logic [NumSlots-1:0] kind_waiting_q;
  logic [15:0] oldest_q;

  always_comb assume (int'(watch_kind) < int'(NumKinds));

  assign kind_pick = picked && u_dut.entry.kind == 4'(watch_kind + 1);
  assign pick_mask = kind_pick ? NumSlots'(1) << u_dut.entry.port : '0;
  assign kind_left = kind_waiting_q & ~pick_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_waiting_q <= '0;
      oldest_q <= '0;
    end else begin
      kind_waiting_q <= kind_left | events_i[watch_kind];
      if (kind_left == '0 && events_i[watch_kind] != '0) begin
        oldest_q <= time_i;
      end
    end
  end

  a_events_wait : assert property (@(posedge clk_i) disable iff (!rst_ni)
    kind_waiting_q == u_dut.pending_q[watch_kind]);
  a_pick_waiting : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !kind_pick || kind_waiting_q[u_dut.entry.port]);
  a_kind_stamp : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !kind_pick || u_dut.entry.stamp == oldest_q);

endmodule
