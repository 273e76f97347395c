// Control-message mailbox between the registers and port 0's control lane
//
// One holding register sends one-flit control messages into port 0's input,
// firmware messages first and fault reports when it is free. Reports are kept
// as one pending bit per network port and kind, set on the edges of tx_live. The
// RX FIFO takes the control flits that leave on port 0, and its free slots are
// the credits of that lane.
module kz_mailbox
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg      = KzDefaultCfg,
  parameter type     flit_t   = kz_flit_t,
  // verilator lint_off UNUSEDPARAM
  // The credit is a single pulse here, the type is kept for the port list
  parameter type     credit_t = kz_credit_t
  // verilator lint_on UNUSEDPARAM
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  // Only the enable bit, the node address and the report fields are needed here
  input  kz_node_cfg_t    node_cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  epoch_t          current_epoch_i,
  input  net_mask_t       link_live_i,
  input  kz_mbox_cmd_t    cmd_i,
  output kz_mbox_status_t status_o,
  output flit_t           tx_flit_o,
  input  logic            tx_ready_i,
  input  flit_t           rx_flit_i,
  output logic            rx_credit_o,
  output kz_mbox_events_t events_o
);

  localparam int unsigned Depth = Cfg.MailboxDepth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned StatusCountWidth = $bits(status_o.rx_count);
  localparam int unsigned KindWidth = 4;

  // Report payload fields
  localparam int unsigned ReportKindLsb = 0;
  localparam int unsigned ReportPortLsb = 4;
  localparam int unsigned ReportNodeLsb = 7;

  if (Depth < 1 || Depth >= (1 << StatusCountWidth)) begin : g_bad_depth
    $fatal(1, "mailbox depth %0d does not fit the status count", Depth);
  end

  logic enable;
  logic enable_q;
  logic enable_rise;
  logic report_armed;

  assign enable       = node_cfg_i.enable;
  assign enable_rise  = enable && !enable_q;
  assign report_armed = enable && node_cfg_i.report_enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable;
    end
  end

  // Link edges
  net_mask_t live_q;
  net_mask_t fall;
  net_mask_t rise;

  assign fall = live_q & ~link_live_i;
  assign rise = ~live_q & link_live_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= link_live_i;
    end
  end

  // Pending reports and the pick of the next one
  net_mask_t down_pending_q;
  net_mask_t up_pending_q;
  net_mask_t port_pending;
  net_mask_t port_pick;
  logic [PortWidth-1:0] pick_index;
  logic any_pending;
  logic pick_down;
  logic report_load;
  net_mask_t down_clear;
  net_mask_t up_clear;

  assign port_pending = down_pending_q | up_pending_q;

  kz_rr_arbiter #(
    .NumReq(NumNetPorts)
  ) u_report_pick (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (port_pending),
    .update_i (report_load),
    .gnt_o    (port_pick),
    .gnt_idx_o(pick_index),
    .valid_o  (any_pending)
  );

  // With both kinds pending, the one that matches the link now goes last, so the
  // last report a port sends gives its present state
  assign pick_down = |(port_pick & down_pending_q & (link_live_i | ~up_pending_q));
  assign down_clear = report_load && pick_down ? port_pick : '0;
  assign up_clear = report_load && !pick_down ? port_pick : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_pending_q <= '0;
      up_pending_q <= '0;
    end else if (!report_armed) begin
      down_pending_q <= '0;
      up_pending_q <= '0;
    end else begin
      down_pending_q <= (down_pending_q & ~down_clear) | fall;
      up_pending_q <= (up_pending_q & ~up_clear) | rise;
    end
  end

  // TX holding register
  typedef struct packed {
    logic                    valid;
    logic                    report;
    node_t                   dest;
    logic                    neighbour;
    port_index_t             port;
    logic [PayloadWidth-1:0] payload;
  } message_t;

  message_t tx_q;
  message_t report_msg;
  logic claim_q;
  logic firmware_load;
  logic tx_taken;
  logic [PayloadWidth-1:0] report_payload;

  // A report claims the free register one cycle before it loads, and shows busy
  // meanwhile. A firmware send decided on the status of the cycle before still
  // finds the register free and wins, and the report waits.
  assign firmware_load = enable && cmd_i.send && !tx_q.valid;
  assign report_load = claim_q && report_armed && !firmware_load && any_pending;
  assign tx_taken = tx_q.valid && tx_ready_i;

  always_comb begin
    report_payload = '0;
    report_payload[ReportKindLsb+:KindWidth] = pick_down ? ReportLinkDown : ReportLinkUp;
    report_payload[ReportPortLsb+:PortWidth] = pick_index + 1'b1;
    report_payload[ReportNodeLsb+:NodeWidth] = node_cfg_i.self;
  end

  always_comb begin
    report_msg = '0;
    report_msg.valid = 1'b1;
    report_msg.report = 1'b1;
    report_msg.dest = node_cfg_i.report_dest;
    report_msg.payload = report_payload;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_q <= '0;
      claim_q <= 1'b0;
    end else if (!enable) begin
      tx_q <= '0;
      claim_q <= 1'b0;
    end else if (tx_q.valid) begin
      if (tx_ready_i) begin
        tx_q.valid <= 1'b0;
      end
    end else if (firmware_load) begin
      tx_q.valid <= 1'b1;
      tx_q.report <= 1'b0;
      tx_q.dest <= cmd_i.dest;
      tx_q.neighbour <= cmd_i.neighbour;
      tx_q.port <= cmd_i.neighbour ? cmd_i.port : '0;
      tx_q.payload <= cmd_i.payload;
      claim_q <= 1'b0;
    end else if (report_load) begin
      tx_q <= report_msg;
      claim_q <= 1'b0;
    end else begin
      claim_q <= report_armed && any_pending;
    end
  end

  // The epoch is filled in as the flit leaves, so a message held across a commit
  // carries the epoch that is current when port 0 takes it
  kz_header_t tx_header;

  always_comb begin
    tx_header = '0;
    tx_header.dest = tx_q.dest;
    tx_header.src = node_cfg_i.self;
    tx_header.epoch = current_epoch_i;
    tx_header.control = 1'b1;
    tx_header.neighbour = tx_q.neighbour;
    tx_header.nbr_port = tx_q.port;
  end

  always_comb begin
    tx_flit_o = '0;
    tx_flit_o.valid = tx_q.valid;
    tx_flit_o.lane = LaneControl;
    tx_flit_o.head = 1'b1;
    tx_flit_o.tail = 1'b1;
    tx_flit_o.data = {tx_q.payload, tx_header};
  end

  // RX FIFO
  logic rx_arrive;
  logic rx_push;
  logic rx_drop;
  logic rx_pop;
  logic rx_empty;
  logic [DataWidth-1:0] rx_head;
  logic [CountWidth-1:0] rx_count;

  // A poisoned message is dropped, and its slot credit goes straight back
  assign rx_arrive = rx_flit_i.valid && rx_flit_i.lane == LaneControl;
  assign rx_push = rx_arrive && !rx_flit_i.poison;
  assign rx_drop = rx_arrive && rx_flit_i.poison;
  assign rx_pop  = cmd_i.pop && !rx_empty;

  // The credits bound the fill, so full stays open
  /* verilator lint_off PINCONNECTEMPTY */
  kz_fifo #(
    .Depth (Depth),
    .data_t(logic [DataWidth-1:0])
  ) u_rx (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (rx_push),
    .wdata_i(rx_flit_i.data),
    .pop_i  (rx_pop),
    .rdata_o(rx_head),
    .empty_o(rx_empty),
    .full_o (),
    .count_o(rx_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RX credits, as the egress lanes give them. A flit granted in the cycle the
  // router was disabled can arrive just then, so the load leaves it out.
  logic [CountWidth-1:0] pending_q;
  logic [CountWidth-1:0] free_next;

  assign free_next = CountWidth'(Depth) - rx_count - CountWidth'(rx_push) + CountWidth'(rx_pop);
  assign rx_credit_o = enable && (pending_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (!enable) begin
      pending_q <= '0;
    end else if (enable_rise) begin
      pending_q <= free_next;
    end else begin
      pending_q <= pending_q + CountWidth'(rx_pop) + CountWidth'(rx_drop) -
          CountWidth'(rx_credit_o);
    end
  end

  // Status and events
  always_comb begin
    status_o = '0;
    status_o.tx_busy = tx_q.valid || claim_q;
    status_o.rx_count = StatusCountWidth'(rx_count);
    status_o.rx_valid = !rx_empty;
    status_o.rx_data = rx_empty ? '0 : rx_head;
  end

  kz_mbox_events_t events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q.arrival <= rx_push;
      events_q.sent <= tx_taken && !tx_q.report;
      events_q.report <= tx_taken && tx_q.report;
    end
  end

  assign events_o = events_q;

  // Assertions
`ifndef SYNTHESIS
  a_taken_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_ready_i |-> tx_q.valid);
  a_tx_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_q.valid && !tx_ready_i && enable |=> tx_q.valid && $stable(tx_q));
  a_report_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) report_load |-> !tx_q.valid);
  a_report_port_net :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    report_load |-> pick_index < PortWidth'(NumNetPorts));
  a_rx_credit_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable |-> int'(pending_q) + int'(rx_count) <= int'(Depth));
  a_rx_no_credit_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable |-> !rx_credit_o);
  a_rx_credits_after_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable_rise |=> int'(pending_q) + int'(rx_count) == int'(Depth));
  a_rx_one_flit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_push |-> rx_flit_i.head && rx_flit_i.tail);
`endif

endmodule
