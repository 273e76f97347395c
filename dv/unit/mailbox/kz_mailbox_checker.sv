// Receive FIFO and credit rules of the mailbox, checked at its ports
//
// Bound into the unit testbench and instantiated by the formal harness. Each
// property is one expression, so Yosys can prove it as written. One received flit
// is watched by its index: a free constant in a proof, and in simulation the next
// flit to arrive once the last watched one has been read.
module kz_mailbox_checker
  import kz_pkg::*;
#(
  parameter int unsigned Depth       = 4,
  parameter int unsigned IndexWidth  = 32,
  parameter bit          MovingWatch = 1'b1,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  enable_i,
  input kz_flit_t              rx_flit_i,
  input logic                  rx_credit_i,
  input logic                  pop_i,
  input kz_mbox_status_t       status_i,
  // Credits the mailbox still owes the sender
  input logic [CountWidth-1:0] pending_i,
  input logic [IndexWidth-1:0] watch_index_i
);

  localparam int unsigned StatusCountWidth = $bits(status_i.rx_count);

  logic arrive;
  logic push;
  logic pop;

  assign arrive = rx_flit_i.valid && rx_flit_i.lane == LaneControl;
  assign push = arrive && !rx_flit_i.poison;
  assign pop = pop_i && status_i.rx_valid;

  // Credits held by the sender or spent on a flit still on its way. A flit granted
  // in the last enabled cycle can arrive in the first disabled one.
  logic [CountWidth-1:0] outstanding_q;
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      enable_q <= 1'b0;
    end else begin
      outstanding_q <= enable_i ? outstanding_q + CountWidth'(rx_credit_i) - CountWidth'(arrive)
                                : '0;
      enable_q <= enable_i;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) assume (!arrive || outstanding_q != '0);
  end
`else
  e_arrive_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !arrive || outstanding_q != '0);
`endif

  // Reference fill
  logic [CountWidth-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  a_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_i.rx_count == StatusCountWidth'(count_q) && status_i.rx_valid == (count_q != '0));
  a_fill_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) <= int'(Depth));
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(push && int'(count_q) == int'(Depth) && !pop));
  a_credits_are_free_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(enable_i && enable_q) || int'(count_q) + int'(pending_i) + int'(outstanding_q) == int'(Depth));
  a_no_credit_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_i || !rx_credit_i);

  // Watched flit: the one pushed at the watched index is the one read at it
  logic [IndexWidth-1:0] index;
  logic [IndexWidth-1:0] index_q;
  logic [IndexWidth-1:0] pushed_q;
  logic [IndexWidth-1:0] popped_q;
  logic [DataWidth-1:0] watch_data_q;
  logic watch_in_q;
  logic watch_out_q;
  logic watch_write;
  logic watch_read;

  assign index = MovingWatch ? index_q : watch_index_i;
  assign watch_write = push && pushed_q == index;
  assign watch_read = pop && popped_q == index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      pushed_q <= '0;
      popped_q <= '0;
      watch_data_q <= '0;
      watch_in_q <= 1'b0;
      watch_out_q <= 1'b0;
    end else begin
      if (push && pushed_q != '1) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (pop && popped_q != '1) begin
        popped_q <= popped_q + 1'b1;
      end
      if (watch_write) begin
        watch_in_q <= 1'b1;
        watch_data_q <= rx_flit_i.data;
      end
      if (watch_read) begin
        watch_out_q <= 1'b1;
      end
      if (MovingWatch && watch_read) begin
        index_q <= pushed_q + IndexWidth'(push);
        watch_in_q <= 1'b0;
        watch_out_q <= 1'b0;
      end
    end
  end

  a_watch_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !watch_read || (watch_in_q && !watch_out_q && status_i.rx_data == watch_data_q));
  a_no_extra_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) popped_q <= pushed_q);

endmodule
