// Store-and-forward packet buffer
//
// Beats go into a flop FIFO, and the output shows a packet only once its end beat
// is in. The writer marks the end, so it decides what a packet is.
module kz_ar_pkt_buf
  import kz_pkg::*;
#(
  parameter int unsigned Packets = 2,
  parameter type         beat_t  = logic [DataWidth:0]
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  in_valid_i,
  input  beat_t in_beat_i,
  input  logic  in_end_i,
  output logic  in_ready_o,
  output logic  out_valid_o,
  output beat_t out_beat_o,
  output logic  out_last_o,
  input  logic  out_ready_i
);

  localparam int unsigned Depth = Packets * MaxPacketFlits;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef struct packed {
    beat_t beat;
    logic  last;
  } entry_t;

  entry_t head;
  logic empty;
  logic full;
  logic push;
  logic pop;
  logic pop_end;
  logic [CountWidth-1:0] ends_in_q;
  logic [CountWidth-1:0] ends_out_q;
  logic whole;

  assign push = in_valid_i && in_ready_o;
  assign in_ready_o = !full;

  /* verilator lint_off PINCONNECTEMPTY */
  kz_fifo #(
    .Depth (Depth),
    .data_t(entry_t)
  ) u_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push),
    .wdata_i('{beat: in_beat_i, last: in_end_i}),
    .pop_i  (pop),
    .rdata_o(head),
    .empty_o(empty),
    .full_o (full),
    .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Whole packets held, as end beats written and read. The reader's ready
  // arrives late, so it only enables a count of its own instead of choosing
  // between an increment and a decrement.
  assign pop = out_valid_o && out_ready_i;
  assign pop_end = pop && head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ends_in_q  <= '0;
      ends_out_q <= '0;
    end else begin
      if (push && in_end_i) begin
        ends_in_q <= ends_in_q + 1'b1;
      end
      if (pop_end) begin
        ends_out_q <= ends_out_q + 1'b1;
      end
    end
  end

  assign whole = ends_in_q != ends_out_q;
  assign out_valid_o = whole && !empty;
  assign out_beat_o = head.beat;
  assign out_last_o = head.last;

  // Assertions
`ifndef SYNTHESIS
  a_whole_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(CountWidth'(ends_in_q - ends_out_q)) <= Depth);
  a_whole_not_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    whole |-> !empty);
  a_out_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_beat_o));
`endif

endmodule
