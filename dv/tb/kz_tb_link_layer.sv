// Link between two router ports built from two kz_link blocks and the link testbench's PHY models

// The link layer, a prebuilt library in the Verilator build
`ifndef KZ_TB_LINK
`define KZ_TB_LINK kz_link
`endif

module kz_tb_link_layer
  import kz_pkg::*;
  import kz_ll_pkg::*;
  import kz_link_tb_defs_pkg::*;
#(
  parameter int NodeA = 0,
  parameter int PortA = 1,
  parameter int NodeB = 0,
  parameter int PortB = 2,
  parameter int EndA = 0,
  parameter int EndB = 1
) (
  input  logic        clk_i,
  input  int unsigned cycle_i,
  input  logic        fail_i,
  input  int unsigned latency_ab_i,
  input  int unsigned latency_ba_i,

  input  logic        ready_a_i,
  input  kz_flit_t    flit_a_i,
  input  kz_credit_t  credit_a_i,
  output kz_flit_t    flit_a_o,
  output kz_credit_t  credit_a_o,
  output logic        link_up_a_o,
  output int          credits_a_o [NumLanes],
  output int unsigned flits_a_o,

  input  logic        ready_b_i,
  input  kz_flit_t    flit_b_i,
  input  kz_credit_t  credit_b_i,
  output kz_flit_t    flit_b_o,
  output kz_credit_t  credit_b_o,
  output logic        link_up_b_o,
  output int          credits_b_o [NumLanes],
  output int unsigned flits_b_o
);
  // The link layer adds this much at x4, and the PHY the rest of the router-to-router latency
  localparam int unsigned LinkLayerCycles = 3;
  localparam int unsigned MaxPhyCycles = 3;

  kz_tb_link_end_if end_a (.clk_i);
  kz_tb_link_end_if end_b (.clk_i);
  kz_link_tb_phy_if phy_ab (.clk_i);
  kz_link_tb_phy_if phy_ba (.clk_i);

  kz_ll_phy_t             tx_a;
  kz_ll_phy_t             tx_b;
  kz_ll_phy_t             rx_a;
  kz_ll_phy_t             rx_b;
  logic [NumPhyLanes-1:0] lane_ok_a;
  logic [NumPhyLanes-1:0] lane_ok_b;

  `KZ_TB_LINK u_link_a (
    .clk_i          (clk_i),
    .rst_ni         (end_a.rst_n),
    .router_flit_i  (flit_a_i),
    .router_credit_i(credit_a_i),
    .router_ready_i (ready_a_i),
    .router_flit_o  (flit_a_o),
    .router_credit_o(credit_a_o),
    .link_up_o      (link_up_a_o),
    .phy_tx_o       (tx_a),
    .phy_rx_i       (rx_a),
    .phy_lane_ok_i  (lane_ok_a),
    .apb_req_i      (end_a.apb_req),
    .apb_rsp_o      (end_a.apb_rsp),
    .irq_o          (end_a.irq)
  );

  `KZ_TB_LINK u_link_b (
    .clk_i          (clk_i),
    .rst_ni         (end_b.rst_n),
    .router_flit_i  (flit_b_i),
    .router_credit_i(credit_b_i),
    .router_ready_i (ready_b_i),
    .router_flit_o  (flit_b_o),
    .router_credit_o(credit_b_o),
    .link_up_o      (link_up_b_o),
    .phy_tx_o       (tx_b),
    .phy_rx_i       (rx_b),
    .phy_lane_ok_i  (lane_ok_b),
    .apb_req_i      (end_b.apb_req),
    .apb_rsp_o      (end_b.apb_rsp),
    .irq_o          (end_b.irq)
  );

  kz_link_tb_phy u_phy_ab (
    .clk_i    (clk_i),
    .cycle_i  (cycle_i),
    .tx_i     (tx_a),
    .rx_o     (rx_b),
    .lane_ok_o(lane_ok_b),
    .ctl      (phy_ab)
  );

  kz_link_tb_phy u_phy_ba (
    .clk_i    (clk_i),
    .cycle_i  (cycle_i),
    .tx_i     (tx_b),
    .rx_o     (rx_a),
    .lane_ok_o(lane_ok_a),
    .ctl      (phy_ba)
  );

  assign end_a.link_up = link_up_a_o;
  assign end_b.link_up = link_up_b_o;

  function automatic int unsigned phy_cycles(int unsigned latency);
    if (latency <= LinkLayerCycles + 1) return 1;
    if (latency >= LinkLayerCycles + MaxPhyCycles) return MaxPhyCycles;
    return latency - LinkLayerCycles;
  endfunction

  always @(latency_ab_i) phy_ab.latency = phy_cycles(latency_ab_i);
  always @(latency_ba_i) phy_ba.latency = phy_cycles(latency_ba_i);

  // A failed cable loses valid and lane_ok on every lane of both directions. Only the edges of
  // fail_i touch the lanes, so a test can still kill single lanes of a working cable.
  always @(fail_i)
    for (int lane = 0; lane < NumPhyLanes; lane++) begin
      phy_ab.lane_mode[lane] = fail_i === 1'b1 ? LaneLoud : LaneAlive;
      phy_ba.lane_mode[lane] = fail_i === 1'b1 ? LaneLoud : LaneAlive;
    end

  initial begin
    kz_tb_pkg::link_vif[EndA] = end_a;
    kz_tb_pkg::link_vif[EndB] = end_b;
    kz_tb_pkg::phy_vif[EndA] = phy_ab;
    kz_tb_pkg::phy_vif[EndB] = phy_ba;
  end

  kz_tb_link_layer_channel #(
    .SendNode(NodeA),
    .SendPort(PortA),
    .SendEnd (EndA),
    .RecvEnd (EndB)
  ) u_a_to_b (
    .clk_i            (clk_i),
    .send_up_i        (link_up_a_o),
    .recv_up_i        (link_up_b_o),
    .phy_cycles_i     (phy_ab.latency),
    .sent_flit_i      (flit_a_i),
    .received_flit_i  (flit_b_o),
    .returned_credit_i(credit_b_i),
    .credit_i         (credit_a_o),
    .credits_o        (credits_a_o),
    .flits_o          (flits_a_o)
  );

  kz_tb_link_layer_channel #(
    .SendNode(NodeB),
    .SendPort(PortB),
    .SendEnd (EndB),
    .RecvEnd (EndA)
  ) u_b_to_a (
    .clk_i            (clk_i),
    .send_up_i        (link_up_b_o),
    .recv_up_i        (link_up_a_o),
    .phy_cycles_i     (phy_ba.latency),
    .sent_flit_i      (flit_b_i),
    .received_flit_i  (flit_a_o),
    .returned_credit_i(credit_a_i),
    .credit_i         (credit_b_o),
    .credits_o        (credits_b_o),
    .flits_o          (flits_b_o)
  );
endmodule

// One direction seen from the two routers' pins: the hop monitor, and the pin rules and
// credit account that kz_tb_channel keeps for the link model
module kz_tb_link_layer_channel
  import kz_pkg::*;
#(
  parameter int SendNode = 0,
  parameter int SendPort = 1,
  parameter int SendEnd = 0,
  parameter int RecvEnd = 1
) (
  input  logic        clk_i,
  input  logic        send_up_i,
  input  logic        recv_up_i,
  input  int unsigned phy_cycles_i,
  input  kz_flit_t    sent_flit_i,
  input  kz_flit_t    received_flit_i,
  input  kz_credit_t  returned_credit_i,
  input  kz_credit_t  credit_i,
  output int          credits_o [NumLanes],
  output int unsigned flits_o
);
  localparam int unsigned FallGrace = 3;
  localparam int unsigned ListenRun = KzDefaultCfg.LinkHoldCycles + 2;

  // Both ends must drop within 64 cycles even when the whole cable dies
  localparam int unsigned MaxFallSkew = 64;

  int unsigned recv_up_cycles = 0;
  int unsigned apart_cycles = 0;
  logic        send_up_q = 1'b0;
  logic        recv_up_q = 1'b0;
  logic        sending_q = 1'b0;
  logic        live_q = 1'b0;
  int unsigned enter_cycles[$];
  int unsigned cycle = 0;

  logic        sending;
  logic        flit_enters;
  int unsigned send_down_cycles;

  assign sending = send_up_q;

  // Hop monitor. The link layers pass a flit at the receiver up to the cycle in which its
  // link_up falls, so the flits still held are lost only once both ends are down.
  always @(posedge clk_i) begin
    logic live;
    live = send_up_i === 1'b1 || recv_up_i === 1'b1;
    cycle <= cycle + 1;

    if (received_flit_i.valid === 1'b1) begin
      if (recv_up_i !== 1'b1 && recv_up_q !== 1'b1)
        kz_tb_pkg::link_error(SendNode, SendPort, "flit passed to the receiver while its link_up is low");
      else if (recv_up_i === 1'b1 && recv_up_cycles + 1 < ListenRun)
        kz_tb_pkg::link_error(SendNode, SendPort,
                              $sformatf("flit passed to the receiver %0d cycles after its link_up rose",
                                        recv_up_cycles));
      if (enter_cycles.size() > 0)
        kz_tb_pkg::link_layer_arrival(SendEnd, received_flit_i, cycle - enter_cycles.pop_front(),
                                      phy_cycles_i);
      kz_tb_pkg::fault_link_arrive(SendNode, SendPort, received_flit_i);
    end
    if (live_q && !live) begin
      enter_cycles.delete();
      kz_tb_pkg::link_dropped(SendNode, SendPort);
    end
    if (sending_q && !sending) kz_tb_pkg::fault_end_down(SendNode, SendPort);
    if (!sending_q && sending) kz_tb_pkg::fault_end_up(SendNode, SendPort);
    if (sent_flit_i.valid === 1'b1 && (sending || send_down_cycles <= FallGrace))
      kz_tb_pkg::fault_link_pin(SendNode, SendPort, sent_flit_i, sending, flit_enters);
    if (flit_enters) enter_cycles.push_back(cycle);

    // Edges of link_up at this direction's sender, and the skew to the other end
    if (send_up_i === 1'b1 && !send_up_q) kz_tb_pkg::link_layer_edge(SendEnd, RecvEnd, 1'b1);
    if (send_up_i !== 1'b1 && send_up_q) kz_tb_pkg::link_layer_edge(SendEnd, RecvEnd, 1'b0);
    if ((send_up_i === 1'b1) != (recv_up_i === 1'b1)) begin
      apart_cycles <= apart_cycles + 1;
      if (apart_cycles == MaxFallSkew && SendEnd < RecvEnd)
        kz_tb_pkg::link_error(SendNode, SendPort,
                              $sformatf("link_up %0b here and %0b at the far end for over %0d cycles",
                                        send_up_i, recv_up_i, MaxFallSkew));
    end else begin
      apart_cycles <= 0;
    end

    recv_up_cycles <= recv_up_i === 1'b1 ? (recv_up_cycles < 100000 ? recv_up_cycles + 1 : recv_up_cycles) : 0;
    live_q <= live;
    send_up_q <= send_up_i === 1'b1;
    recv_up_q <= recv_up_i === 1'b1;
    sending_q <= sending;
  end

  // The sender's credit account runs while its own link_up is high
  kz_tb_credit_check #(
    .SendNode      (SendNode),
    .SendPort      (SendPort),
    .FallGrace     (FallGrace),
    .LowCreditCheck(1'b1)
  ) u_check (
    .clk_i             (clk_i),
    .carry_i           (send_up_i),
    .send_up_i         (send_up_i),
    .recv_up_i         (recv_up_i),
    .flit_i            (sent_flit_i),
    .returned_credit_i (returned_credit_i),
    .credit_i          (credit_i),
    .flit_enters_o     (flit_enters),
    .send_down_cycles_o(send_down_cycles),
    .credits_o         (credits_o),
    .flits_o           (flits_o)
  );
endmodule
