// Kolwezi-RTR router top level
//
// Seven input ports feed one shared lookup pipeline and a separable allocator,
// which drives the crossbar into seven output ports. Port 0 faces the local
// AXI4-Stream interface, ports 1 to 6 face the link layer in X+, X-, Y+, Y-, Z+,
// Z- order. Registers and the reconfiguration controller own the tables.
module kz_router
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg = KzDefaultCfg,
  parameter type flit_t = kz_flit_t,
  parameter type credit_t = kz_credit_t,
  parameter type axis_in_req_t = kz_axis_in_req_t,
  parameter type axis_out_req_t = kz_axis_out_req_t,
  parameter type axis_rsp_t = kz_axis_rsp_t,
  parameter type apb_req_t = kz_apb_req_t,
  parameter type apb_rsp_t = kz_apb_rsp_t
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  flit_t         [NumNetPorts-1:0] net_flit_i,
  output credit_t       [NumNetPorts-1:0] net_credit_o,
  output flit_t         [NumNetPorts-1:0] net_flit_o,
  input  credit_t       [NumNetPorts-1:0] net_credit_i,
  input  logic          [NumNetPorts-1:0] net_link_up_i,
  output logic          [NumNetPorts-1:0] net_ready_o,
  input  axis_in_req_t                    ingress_req_i,
  output axis_rsp_t                       ingress_rsp_o,
  output axis_out_req_t                   egress_req_o,
  input  axis_rsp_t                       egress_rsp_i,
  input  apb_req_t                        apb_req_i,
  output apb_rsp_t                        apb_rsp_o,
  output logic                            irq_o
);

  localparam int unsigned EntryWidth = entry_width(Cfg);
  localparam int unsigned WordWidth = 2 * EntryWidth;
  localparam int unsigned WordAddrWidth = TableIndexWidth - 1;
  localparam int unsigned NumDeadReads = NumBanks + 1;

  // Configuration and status
  kz_node_cfg_t node_cfg;
  kz_cfg_req_t cfg_req;
  kz_cfg_rsp_t cfg_rsp;
  kz_bank_t [NumBanks-1:0] bank;
  kz_bank_t [NumBanks-1:0] bank_next;
  logic commit;
  logic region;
  epoch_t current_epoch;
  kz_port_events_t [NumPorts-1:0] port_events;
  kz_out_events_t [NumPorts-1:0] out_events;
  kz_local_events_t local_events;
  kz_mbox_events_t mbox_events;
  kz_drain_status_t [NumBanks-1:0] drain_status;
  logic epoch_change;

  // Resident count changes, input ports first, then output ports
  kz_resident_delta_t [2*NumPorts-1:0] resident_delta;

  // Mailbox
  kz_mbox_cmd_t mbox_cmd;
  kz_mbox_status_t mbox_status;
  flit_t mbox_tx_flit;
  logic mbox_tx_ready;
  flit_t mbox_rx_flit;
  logic mbox_rx_credit;

  // Link state per port, port 0 live while enabled
  logic [NumPorts-1:0] rx_live;
  logic [NumPorts-1:0] tx_live;

  // Port-side bundles, index 0 is the local port
  flit_t [NumPorts-1:0] in_flit;
  credit_t [NumPorts-1:0] in_credit;
  flit_t [NumPorts-1:0] out_flit;
  credit_t [NumPorts-1:0] out_credit;

  // Lookup pipeline
  kz_lookup_req_t [NumPorts-1:0] lookup_req;
  logic [NumPorts-1:0] lookup_gnt;
  kz_lookup_rsp_t [NumPorts-1:0] lookup_rsp;

  // Table banks and dead-node bitmap
  logic [NumBanks-1:0] lookup_ram_en;
  logic [NumBanks-1:0][WordAddrWidth-1:0] lookup_ram_addr;
  logic [NumBanks-1:0] cfg_ram_en;
  logic [NumBanks-1:0] cfg_ram_we;
  logic [NumBanks-1:0][WordAddrWidth-1:0] cfg_ram_addr;
  logic [NumBanks-1:0][WordWidth-1:0] cfg_ram_wdata;
  logic [NumBanks-1:0][WordWidth-1:0] ram_rdata;
  logic bitmap_we;
  logic [BitmapIndexWidth-1:0] bitmap_word;
  logic [BitmapWordWidth-1:0] bitmap_wdata;
  logic [BitmapWordWidth-1:0] bitmap_rdata;
  node_t [NumDeadReads-1:0] dead_addr;
  logic [NumDeadReads-1:0] dead;

  // Allocation and switching
  kz_vc_front_t [NumPorts-1:0][NumLanes-1:0] front;
  logic [NumPorts-1:0][NumLanes-1:0] parked;
  logic [NumPorts-1:0][NumLanes-1:0] grant;
  logic [NumPorts-1:0][NumLanes-1:0] recover;
  logic [NumPorts-1:0][NumLanes-1:0] reroute;
  logic [NumPorts-1:0][NumLanes-1:0] timeout;
  kz_xbar_sel_t [NumPorts-1:0] xbar_sel;
  flit_t [NumPorts-1:0] xbar_in;
  flit_t [NumPorts-1:0] xbar_out;
  kz_credit_state_t [NumPorts-1:0] credit_state;
  logic [NumPorts-1:0][NumLanes-1:0] credit_take;

  // Registers
  kz_regs #(
    .Cfg      (Cfg),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .apb_req_i     (apb_req_i),
    .apb_rsp_o     (apb_rsp_o),
    .node_cfg_o    (node_cfg),
    .cfg_req_o     (cfg_req),
    .cfg_rsp_i     (cfg_rsp),
    .bank_i        (bank),
    .link_up_i     (net_link_up_i),
    .link_live_i   (tx_live[NumPorts-1:1]),
    .port_events_i (port_events),
    .out_events_i  (out_events),
    .local_events_i(local_events),
    .mbox_events_i (mbox_events),
    .drain_i       (drain_status),
    .mbox_cmd_o    (mbox_cmd),
    .mbox_status_i (mbox_status),
    .irq_o         (irq_o)
  );

  // Reconfiguration controller
  kz_reconfig_ctrl #(
    .Cfg(Cfg)
  ) u_reconfig (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enable_i       (node_cfg.enable),
    .cfg_req_i      (cfg_req),
    .cfg_rsp_o      (cfg_rsp),
    .count_i        (resident_delta),
    .drain_o        (drain_status),
    .change_o       (epoch_change),
    .bank_o         (bank),
    .bank_next_o    (bank_next),
    .commit_o       (commit),
    .region_o       (region),
    .current_epoch_o(current_epoch),
    .ram_en_o       (cfg_ram_en),
    .ram_we_o       (cfg_ram_we),
    .ram_addr_o     (cfg_ram_addr),
    .ram_wdata_o    (cfg_ram_wdata),
    .ram_rdata_i    (ram_rdata),
    .bitmap_we_o    (bitmap_we),
    .bitmap_word_o  (bitmap_word),
    .bitmap_wdata_o (bitmap_wdata),
    .bitmap_rdata_i (bitmap_rdata)
  );

  // Table banks and bitmap
  kz_route_table #(
    .Cfg         (Cfg),
    .NumDeadReads(NumDeadReads)
  ) u_table (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .lookup_en_i     (lookup_ram_en),
    .lookup_addr_i   (lookup_ram_addr),
    .cfg_en_i        (cfg_ram_en),
    .cfg_we_i        (cfg_ram_we),
    .cfg_addr_i      (cfg_ram_addr),
    .cfg_wdata_i     (cfg_ram_wdata),
    .rdata_o         (ram_rdata),
    .bitmap_we_i     (bitmap_we),
    .bitmap_word_i   (bitmap_word),
    .bitmap_wdata_i  (bitmap_wdata),
    .bitmap_rdata_o  (bitmap_rdata),
    .dead_addr_i     (dead_addr),
    .dead_o          (dead)
  );

  // Shared lookup pipeline
  kz_route_lookup #(
    .Cfg(Cfg)
  ) u_lookup (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .node_cfg_i   (node_cfg),
    .bank_i       (bank),
    .bank_busy_i  (cfg_ram_en),
    .link_live_i  (tx_live[NumPorts-1:1]),
    .req_i        (lookup_req),
    .gnt_o        (lookup_gnt),
    .rsp_o        (lookup_rsp),
    .ram_en_o     (lookup_ram_en),
    .ram_addr_o   (lookup_ram_addr),
    .ram_rdata_i  (ram_rdata),
    .dead_addr_o  (dead_addr[NumBanks-1:0]),
    .dead_i       (dead[NumBanks-1:0])
  );

  // Link state. Port 0 follows enable through a register of its own, which
  // keeps the enable bit's fan-out out of the allocation paths.
  logic local_live_q;

  // Ingress ready before its reset gate
  axis_rsp_t ingress_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_live_q <= 1'b0;
    end else begin
      local_live_q <= node_cfg.enable;
    end
  end

  assign rx_live[PortLocal] = local_live_q;
  assign tx_live[PortLocal] = local_live_q;

  // Credits and ingress TREADY come through logic behind flops that the reset tree
  // clears late in the cycle. Both are gated with rst_ni itself, so they fall early in
  // the cycle a reset begins and a live partner captures them cleanly.
  assign ingress_rsp_o = axis_rsp_t'(ingress_rsp & {$bits(axis_rsp_t){rst_ni}});

  for (genvar p = 1; p < NumPorts; p++) begin : g_link
    kz_link_monitor #(
      .Cfg(Cfg)
    ) u_link (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (node_cfg.enable),
      .link_up_i(net_link_up_i[p-1]),
      .rx_live_o(rx_live[p]),
      .tx_live_o(tx_live[p])
    );

    assign in_flit[p] = net_flit_i[p-1];
    assign out_credit[p] = net_credit_i[p-1];
    assign net_flit_o[p-1] = out_flit[p];
    assign net_credit_o[p-1] = credit_t'(in_credit[p] & {$bits(credit_t){rst_ni}});
    assign net_ready_o[p-1] = node_cfg.enable;
  end

  // Input ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_in
    kz_input_port #(
      .Cfg      (Cfg),
      .flit_t   (flit_t),
      .credit_t (credit_t),
      .PortIndex(p)
    ) u_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flit_i      (in_flit[p]),
      .credit_o    (in_credit[p]),
      .rx_live_i   (rx_live[p]),
      .tx_live_i   (tx_live[p]),
      .node_cfg_i  (node_cfg),
      .region_i    (region),
      .bank_i      (bank),
      .bank_next_i (bank_next),
      .link_live_i (tx_live[NumPorts-1:1]),
      .lookup_req_o(lookup_req[p]),
      .lookup_gnt_i(lookup_gnt[p]),
      .lookup_rsp_i(lookup_rsp[p]),
      .front_o     (front[p]),
      .parked_o    (parked[p]),
      .grant_i     (grant[p]),
      .recover_i   (recover[p]),
      .reroute_i   (reroute[p]),
      .timeout_i   (timeout[p]),
      .xbar_flit_o (xbar_in[p]),
      .count_o     (resident_delta[p]),
      .events_o    (port_events[p])
    );
  end

  // VC and switch allocation, deadlock detection
  kz_allocator #(
    .Cfg(Cfg)
  ) u_alloc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .threshold_i   (node_cfg.threshold),
    .epoch_change_i(epoch_change),
    .commit_i      (commit),
    .front_i       (front),
    .parked_i      (parked),
    .grant_o       (grant),
    .recover_o     (recover),
    .reroute_o     (reroute),
    .timeout_o     (timeout),
    .out_live_i   (tx_live),
    .credit_i     (credit_state),
    .credit_take_o(credit_take),
    .xbar_sel_o   (xbar_sel)
  );

  // Crossbar with header rewrite
  kz_crossbar #(
    .Cfg   (Cfg),
    .flit_t(flit_t)
  ) u_xbar (
    .flit_i(xbar_in),
    .sel_i (xbar_sel),
    .flit_o(xbar_out)
  );

  // Output ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_out
    kz_output_port #(
      .Cfg      (Cfg),
      .flit_t   (flit_t),
      .credit_t (credit_t),
      .PortIndex(p)
    ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flit_i        (xbar_out[p]),
      .sel_i         (xbar_sel[p]),
      .flit_o        (out_flit[p]),
      .credit_i      (out_credit[p]),
      .rx_live_i     (rx_live[p]),
      .tx_live_i     (tx_live[p]),
      .credit_take_i (credit_take[p]),
      .credit_state_o(credit_state[p]),
      .count_o       (resident_delta[NumPorts+p]),
      .events_o      (out_events[p])
    );
  end

  // Local interface
  kz_local_if #(
    .Cfg           (Cfg),
    .flit_t        (flit_t),
    .credit_t      (credit_t),
    .axis_in_req_t (axis_in_req_t),
    .axis_out_req_t(axis_out_req_t),
    .axis_rsp_t    (axis_rsp_t)
  ) u_local (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .node_cfg_i     (node_cfg),
    .current_epoch_i(current_epoch),
    .epoch_change_i (epoch_change),
    .ingress_req_i  (ingress_req_i),
    .ingress_rsp_o  (ingress_rsp),
    .egress_req_o   (egress_req_o),
    .egress_rsp_i   (egress_rsp_i),
    .inject_flit_o  (in_flit[PortLocal]),
    .inject_credit_i(in_credit[PortLocal]),
    .eject_flit_i   (out_flit[PortLocal]),
    .eject_credit_o (out_credit[PortLocal]),
    .mbox_flit_i    (mbox_tx_flit),
    .mbox_ready_o   (mbox_tx_ready),
    .mbox_rx_flit_o (mbox_rx_flit),
    .mbox_rx_credit_i(mbox_rx_credit),
    .dead_addr_o    (dead_addr[NumBanks]),
    .dead_i         (dead[NumBanks]),
    .events_o       (local_events)
  );

  // Control message mailbox
  kz_mailbox #(
    .Cfg     (Cfg),
    .flit_t  (flit_t),
    .credit_t(credit_t)
  ) u_mailbox (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .node_cfg_i     (node_cfg),
    .current_epoch_i(current_epoch),
    .link_live_i    (tx_live[NumPorts-1:1]),
    .cmd_i          (mbox_cmd),
    .status_o       (mbox_status),
    .tx_flit_o      (mbox_tx_flit),
    .tx_ready_i     (mbox_tx_ready),
    .rx_flit_i      (mbox_rx_flit),
    .rx_credit_o    (mbox_rx_credit),
    .events_o       (mbox_events)
  );

`ifndef SYNTHESIS
  // One source per open output lane: between a head and its tail, every flit
  // switched to an output lane comes from the input port that sent the head.
  logic [NumPorts-1:0][NumLanes-1:0] lane_open_q;
  port_index_t [NumPorts-1:0][NumLanes-1:0] lane_source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_open_q   <= '0;
      lane_source_q <= '0;
    end else begin
      for (int unsigned o = 0; o < NumPorts; o++) begin
        if (xbar_sel[o].valid) begin
          if (xbar_out[o].head) begin
            lane_source_q[o][xbar_sel[o].lane] <= xbar_sel[o].in_port;
          end
          lane_open_q[o][xbar_sel[o].lane] <= !xbar_out[o].tail;
        end
      end
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_top_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      xbar_sel[o].valid && xbar_out[o].head |-> !lane_open_q[o][xbar_sel[o].lane])
    else $error("head switched to output %0d while its lane holds an open packet", o);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      xbar_sel[o].valid && !xbar_out[o].head |->
        lane_open_q[o][xbar_sel[o].lane] &&
        lane_source_q[o][xbar_sel[o].lane] == xbar_sel[o].in_port)
    else $error("body flit on output %0d from an input that does not own the lane", o);
  end

  // Nothing goes out on a link that is not sending
  for (genvar p = 1; p < NumPorts; p++) begin : g_link_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      net_flit_o[p-1].valid |-> tx_live[p])
    else $error("flit sent on port %0d while its link is down", p);
  end

  // No credit or ready while the router is not enabled
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !node_cfg.enable && !local_live_q |-> !ingress_rsp_o.tready && net_credit_o == '0)
  else $error("transfer accepted while the router is disabled");
`endif

endmodule
