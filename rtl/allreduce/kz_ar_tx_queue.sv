// Packet queue of the transmitter, with a stale mark for every entry
//
// A flush marks the queued entries stale (and an entry pushed in the same
// cycle), so that the output frees their slots in order and sends nothing. A
// clear empties the queue at once. Spare means room for two entries.
module kz_ar_tx_queue #(
  parameter  int unsigned Depth      = 16,
  parameter  type         data_t     = logic [7:0],
  localparam int unsigned PtrWidth   = $clog2(Depth),
  localparam int unsigned CountWidth = PtrWidth + 1
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  flush_i,
  input  logic  clear_i,
  input  logic  push_i,
  input  data_t wdata_i,
  output logic  ready_o,
  output logic  spare_o,
  input  logic  pop_i,
  output data_t rdata_o,
  output logic  valid_o,
  output logic  stale_o
);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  data_t [Depth-1:0] entry_q;
  logic [Depth-1:0] stale_q;
  ptr_t   write_q;
  ptr_t   read_q;
  count_t count_q;

  assign ready_o = count_q < count_t'(Depth);
  assign spare_o = count_q < count_t'(Depth - 1);
  assign valid_o = count_q != '0;
  assign rdata_o = entry_q[read_q];
  assign stale_o = stale_q[read_q];

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[write_q] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      stale_q <= '0;
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (flush_i) begin
        stale_q <= '1;
      end else if (push_i) begin
        stale_q[write_q] <= 1'b0;
      end
      write_q <= write_q + ptr_t'(push_i);
      read_q  <= read_q + ptr_t'(pop_i);
      count_q <= count_q + count_t'(push_i) - count_t'(pop_i);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    a_depth_power_of_two :
    assert (Depth == (1 << PtrWidth))
    else $fatal(1, "queue depth must be a power of two");
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && !clear_i |-> ready_o);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i && !clear_i |-> valid_o);
`endif

endmodule
