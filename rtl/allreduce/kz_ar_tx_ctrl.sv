// Control packet queue with a push port for the scheduler and one for the receiver
//
// Both requesters can push in the same cycle, the scheduler's request taking
// the lower place. The last entry is kept for the scheduler, so the receiver's
// ready depends on the count alone and is exact: the receiver drops an ack or
// wait that finds it low, and an abort still finds room.
module kz_ar_tx_ctrl
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter  kz_ar_cfg_t  Cfg        = KzArDefaultCfg,
  parameter  type         ctrl_t     = kz_ar_ctrl_t,
  localparam int unsigned Depth      = Cfg.CtrlDepth,
  localparam int unsigned CtrlCountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  ctrl_t                 sched_i,
  input  logic                  sched_valid_i,
  output logic                  sched_ready_o,
  input  ctrl_t                 rx_i,
  input  logic                  rx_valid_i,
  output logic                  rx_ready_o,
  output ctrl_t                 head_o,
  output logic                  valid_o,
  input  logic                  pop_i
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CtrlCountWidth-1:0] count_t;

  function automatic ptr_t next_ptr(input ptr_t ptr);
    return (ptr == ptr_t'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  ctrl_t [Depth-1:0] entry_q;
  ptr_t   write_q;
  ptr_t   read_q;
  count_t count_q;
  logic   sched_push;
  logic   rx_push;
  ptr_t   rx_slot;

  // Room is judged on the count before this cycle's pop
  assign sched_ready_o = count_q < count_t'(Depth);
  assign sched_push = sched_valid_i && sched_ready_o;
  assign rx_ready_o = count_q < count_t'(Depth - 1);
  assign rx_push = rx_valid_i && rx_ready_o;
  assign rx_slot = sched_push ? next_ptr(write_q) : write_q;

  always_ff @(posedge clk_i) begin
    if (sched_push) begin
      entry_q[write_q] <= sched_i;
    end
    if (rx_push) begin
      entry_q[rx_slot] <= rx_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (rx_push) begin
        write_q <= next_ptr(rx_slot);
      end else if (sched_push) begin
        write_q <= next_ptr(write_q);
      end
      if (pop_i) begin
        read_q <= next_ptr(read_q);
      end
      count_q <= count_q + count_t'(sched_push) + count_t'(rx_push) - count_t'(pop_i);
    end
  end

  assign head_o = entry_q[read_q];
  assign valid_o = count_q != '0;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    a_depth :
    assert (Depth >= 2)
    else $fatal(1, "the control queue needs an entry beyond the scheduler's");
  end

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o);
  a_both_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_push |-> count_q + count_t'(sched_push) < count_t'(Depth));
  a_count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Depth));
  a_sched_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_valid_i && !sched_ready_o |=> sched_valid_i);
  a_sched_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_valid_i && !sched_ready_o |=> $stable(sched_i));
`endif

endmodule
