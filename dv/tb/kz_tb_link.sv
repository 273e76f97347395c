// Link between two router ports: link_up at each end, with optional skew, and both directions
module kz_tb_link
  import kz_pkg::*;
#(
  parameter int NodeA = 0,
  parameter int PortA = 1,
  parameter int NodeB = 0,
  parameter int PortB = 2
) (
  input  logic        clk_i,
  input  logic        fail_i,
  input  logic        ready_a_i,
  input  logic        ready_b_i,
  input  int unsigned skew_a_i,
  input  int unsigned skew_b_i,
  input  int unsigned drop_skew_a_i,
  input  int unsigned drop_skew_b_i,
  input  int unsigned latency_ab_i,
  input  int unsigned latency_ba_i,

  input  int          trip_lane_a_i,
  input  int          trip_beat_a_i,
  input  int unsigned trip_id_a_i,
  input  int unsigned trip_hold_a_i,
  input  int          trip_lane_b_i,
  input  int          trip_beat_b_i,
  input  int unsigned trip_id_b_i,
  input  int unsigned trip_hold_b_i,

  input  kz_flit_t    stray_flit_a_i,
  input  kz_credit_t  stray_credit_a_i,
  input  kz_flit_t    stray_flit_b_i,
  input  kz_credit_t  stray_credit_b_i,

  input  kz_flit_t    flit_a_i,
  input  kz_credit_t  credit_a_i,
  output kz_flit_t    flit_a_o,
  output kz_credit_t  credit_a_o,
  output logic        link_up_a_o,
  output int          credits_a_o [NumLanes],
  output int unsigned flits_a_o,

  input  kz_flit_t    flit_b_i,
  input  kz_credit_t  credit_b_i,
  output kz_flit_t    flit_b_o,
  output kz_credit_t  credit_b_o,
  output logic        link_up_b_o,
  output int          credits_b_o [NumLanes],
  output int unsigned flits_b_o
);
  // A break lasts longer than the largest drop skew, so both ends always see it
  localparam int unsigned MinDown = 9;

  logic        physical;
  logic        physical_q = 1'b0;
  logic        allowed;
  logic        trip_a;
  logic        trip_b;
  logic        up_a_q = 1'b0;
  logic        up_b_q = 1'b0;
  int unsigned rise_cycles = 0;
  int unsigned low_cycles = 0;
  int unsigned hold_left = 0;

  // Both ends rise their own skew after the link comes up, and fall their own drop skew after
  // it breaks. A trip breaks it in the cycle of the matching flit, which is then lost.
  assign allowed = ready_a_i === 1'b1 && ready_b_i === 1'b1 && fail_i !== 1'b1 && hold_left == 0;
  assign physical = allowed && !trip_a && !trip_b && (physical_q || low_cycles >= MinDown);
  assign link_up_a_o = physical ? rise_cycles >= skew_a_i : up_a_q && low_cycles < drop_skew_a_i;
  assign link_up_b_o = physical ? rise_cycles >= skew_b_i : up_b_q && low_cycles < drop_skew_b_i;

  always_ff @(posedge clk_i) begin
    physical_q <= physical;
    up_a_q <= link_up_a_o;
    up_b_q <= link_up_b_o;
    if (!physical) rise_cycles <= 0;
    else if (rise_cycles < 1000) rise_cycles <= rise_cycles + 1;
    if (physical) low_cycles <= 0;
    else if (low_cycles < 1000) low_cycles <= low_cycles + 1;
    if (trip_a) hold_left <= trip_hold_a_i;
    else if (trip_b) hold_left <= trip_hold_b_i;
    else if (hold_left > 0) hold_left <= hold_left - 1;
  end

  kz_tb_channel #(
    .SendNode(NodeA),
    .SendPort(PortA)
  ) u_a_to_b (
    .clk_i,
    .carry_i         (physical),
    .send_up_i       (link_up_a_o),
    .recv_up_i       (link_up_b_o),
    .latency_i       (latency_ab_i),
    .credit_latency_i(latency_ba_i),
    .trip_lane_i     (trip_lane_a_i),
    .trip_beat_i     (trip_beat_a_i),
    .trip_id_i       (trip_id_a_i),
    .trip_o          (trip_a),
    .stray_flit_i    (stray_flit_b_i),
    .stray_credit_i  (stray_credit_a_i),
    .flit_i          (flit_a_i),
    .flit_o          (flit_b_o),
    .credit_i        (credit_b_i),
    .credit_o        (credit_a_o),
    .credits_o       (credits_a_o),
    .flits_o         (flits_a_o)
  );

  kz_tb_channel #(
    .SendNode(NodeB),
    .SendPort(PortB)
  ) u_b_to_a (
    .clk_i,
    .carry_i         (physical),
    .send_up_i       (link_up_b_o),
    .recv_up_i       (link_up_a_o),
    .latency_i       (latency_ba_i),
    .credit_latency_i(latency_ab_i),
    .trip_lane_i     (trip_lane_b_i),
    .trip_beat_i     (trip_beat_b_i),
    .trip_id_i       (trip_id_b_i),
    .trip_o          (trip_b),
    .stray_flit_i    (stray_flit_a_i),
    .stray_credit_i  (stray_credit_b_i),
    .flit_i          (flit_b_i),
    .flit_o          (flit_a_o),
    .credit_i        (credit_a_i),
    .credit_o        (credit_b_o),
    .credits_o       (credits_b_o),
    .flits_o         (flits_b_o)
  );
endmodule
