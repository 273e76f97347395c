// Mailbox proof harness, receive FIFO of three flits
module mailbox_formal
  import kz_pkg::*;
#(
  localparam kz_cfg_t Cfg = '{
    AdaptiveDepth: 16,
    EscapeDepth: 10,
    ControlDepth: 1,
    EgressAdaptiveDepth: 16,
    EgressEscapeDepth: 10,
    LinkHoldCycles: 32,
    LinkSettleCycles: 16,
    MailboxDepth: 3,
    EventDepth: 16,
    BankEventBits: BankEventWidth,
    DetourTable: 1'b1,
    ControlRelay: 1'b1
  },
  localparam int unsigned Depth = Cfg.MailboxDepth,
  localparam int unsigned IndexWidth = 3
) (
  input logic         clk_i,
  input logic         rst_ni,
  input kz_node_cfg_t node_cfg_i,
  input epoch_t       current_epoch_i,
  input net_mask_t    link_live_i,
  input kz_mbox_cmd_t cmd_i,
  input logic         tx_ready_i,
  input kz_flit_t     rx_flit_i
);

  kz_mbox_status_t status;
  kz_flit_t tx_flit;
  logic rx_credit;
  kz_mbox_events_t events;

  kz_mailbox #(
    .Cfg     (Cfg),
    .flit_t  (kz_flit_t),
    .credit_t(kz_credit_t)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .node_cfg_i     (node_cfg_i),
    .current_epoch_i(current_epoch_i),
    .link_live_i    (link_live_i),
    .cmd_i          (cmd_i),
    .status_o       (status),
    .tx_flit_o      (tx_flit),
    .tx_ready_i     (tx_ready_i),
    .rx_flit_i      (rx_flit_i),
    .rx_credit_o    (rx_credit),
    .events_o       (events)
  );

  // Free constant index of the watched flit
  logic [IndexWidth-1:0] watch_index;

  always_ff @(posedge clk_i) watch_index <= watch_index;

  kz_mailbox_checker #(
    .Depth      (Depth),
    .IndexWidth (IndexWidth),
    .MovingWatch(1'b0)
  ) u_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_i     (node_cfg_i.enable),
    .rx_flit_i    (rx_flit_i),
    .rx_credit_i  (rx_credit),
    .pop_i        (cmd_i.pop),
    .status_i     (status),
    .pending_i    (u_dut.pending_q),
    .watch_index_i(watch_index)
  );

  // Reset in the first cycle, port 0 takes a message only when one is held
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (watch_index != '1);
    if (rst_ni) assume (!tx_ready_i || tx_flit.valid);
  end

  // Induction invariants: pointers agree with the fill, and the watched flit sits in
  // the slot its index gives until it is read
  localparam int unsigned PtrWidth = $clog2(Depth);

  logic [PtrWidth:0] write_slot;
  logic [PtrWidth:0] watch_offset;
  logic [PtrWidth:0] watch_slot;

  assign write_slot = u_dut.u_rx.rd_ptr_q + u_dut.u_rx.count_q;
  assign watch_offset = (PtrWidth + 1)'(watch_index - u_checker.popped_q);
  assign watch_slot = u_dut.u_rx.rd_ptr_q + watch_offset;

  h_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(u_dut.u_rx.rd_ptr_q) < int'(Depth) && int'(u_dut.u_rx.wr_ptr_q) < int'(Depth)
      && u_dut.u_rx.wr_ptr_q == PtrWidth'(write_slot >= (PtrWidth + 1)'(Depth)
        ? write_slot - (PtrWidth + 1)'(Depth) : write_slot));
  h_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_checker.pushed_q == '1
      || IndexWidth'(u_checker.count_q) == u_checker.pushed_q - u_checker.popped_q);
  h_watch_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_checker.watch_in_q == (u_checker.pushed_q > watch_index)
      && u_checker.watch_out_q == (u_checker.popped_q > watch_index));
  h_watch_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(u_checker.watch_in_q && !u_checker.watch_out_q)
      || watch_offset < (PtrWidth + 1)'(u_checker.count_q) && u_dut.u_rx.mem_q[PtrWidth'(watch_slot >= (PtrWidth + 1)'(Depth)
        ? watch_slot - (PtrWidth + 1)'(Depth) : watch_slot)] == u_checker.watch_data_q);

endmodule
