// One direction of a link: flits from the sender, credits back to it, and its credit account
module kz_tb_channel
  import kz_pkg::*;
#(
  parameter int SendNode = 0,
  parameter int SendPort = 1
) (
  input  logic        clk_i,
  input  logic        carry_i,
  input  logic        send_up_i,
  input  logic        recv_up_i,
  input  int unsigned latency_i,
  input  int unsigned credit_latency_i,
  input  int          trip_lane_i,
  input  int          trip_beat_i,
  input  int unsigned trip_id_i,
  output logic        trip_o,
  input  kz_flit_t    stray_flit_i,
  input  kz_credit_t  stray_credit_i,
  input  kz_flit_t    flit_i,
  output kz_flit_t    flit_o,
  input  kz_credit_t  credit_i,
  output kz_credit_t  credit_o,
  output int          credits_o [NumLanes],
  output int unsigned flits_o
);
  localparam int unsigned MaxLatency = 8;

  // A router may still show a flit or credit for a few cycles after link_up falls,
  // because its output register was loaded while the link was up.
  localparam int unsigned FallGrace = 3;

  kz_flit_t    flit_line   [MaxLatency];
  kz_credit_t  credit_line [MaxLatency];
  logic        carried = 1'b0;
  logic        send_up_q = 1'b0;
  int unsigned fired_id = 0;
  int          pin_beat [NumLanes] = '{0, 0, 0};

  logic        sending;
  logic        sending_q = 1'b0;
  kz_flit_t    line_flit;
  kz_credit_t  line_credit;
  logic        flit_enters;
  logic        credit_enters;
  int          beat_now;
  int unsigned send_down_cycles;

  // Beat of the flit on the pins within its packet, counted over the flits sent while up
  assign beat_now = flit_i.head ? 0 : pin_beat[int'(flit_i.lane) % NumLanes];

  // The trip looks only at registered state, so it cannot loop through link_up
  assign trip_o = trip_id_i != fired_id && trip_lane_i >= 0 && carried && send_up_q &&
      flit_i.valid === 1'b1 && int'(flit_i.lane) == trip_lane_i && beat_now == trip_beat_i;

  assign sending = send_up_q;
  assign credit_enters = carry_i && recv_up_i && credit_i.credit != '0;

  function automatic int unsigned tap(int unsigned latency);
    if (latency < 1) return 0;
    if (latency > MaxLatency) return MaxLatency - 1;
    return latency - 1;
  endfunction

  assign line_flit = carry_i ? flit_line[tap(latency_i)] : '0;
  assign line_credit = carry_i ? credit_line[tap(credit_latency_i)] : '0;
  assign flit_o = stray_flit_i.valid ? stray_flit_i : line_flit;
  assign credit_o = kz_credit_t'(line_credit.credit | stray_credit_i.credit);

  // Delay lines, emptied whenever the link is down
  always_ff @(posedge clk_i) begin
    if (!carry_i) begin
      for (int i = 0; i < MaxLatency; i++) begin
        flit_line[i] <= '0;
        credit_line[i] <= '0;
      end
    end else begin
      flit_line[0] <= flit_enters ? flit_i : '0;
      credit_line[0] <= credit_enters ? credit_i : '0;
      for (int i = 1; i < MaxLatency; i++) begin
        flit_line[i] <= flit_line[i-1];
        credit_line[i] <= credit_line[i-1];
      end
    end
  end

  // Hop monitor and framing state. A break or a change of link_up in a cycle comes before the
  // flit shown in that cycle. The sender stops from the cycle after its link_up falls, so the
  // flit it shows in that first cycle is sent and lost, and the later ones are drained. A dip of
  // one cycle is a drop too.
  always @(posedge clk_i) begin
    if (line_flit.valid === 1'b1) kz_tb_pkg::fault_link_arrive(SendNode, SendPort, line_flit);
    if (carried && !carry_i) kz_tb_pkg::link_dropped(SendNode, SendPort);
    if (sending_q && !sending) kz_tb_pkg::fault_end_down(SendNode, SendPort);
    if (!sending_q && sending) kz_tb_pkg::fault_end_up(SendNode, SendPort);
    if (trip_o) begin
      fired_id <= trip_id_i;
      kz_tb_pkg::fault_link_tripped(SendNode, SendPort, flit_i);
    end
    if (flit_i.valid === 1'b1 && (sending || send_down_cycles <= FallGrace))
      kz_tb_pkg::fault_link_pin(SendNode, SendPort, flit_i, sending, flit_enters);
    if (flit_i.valid === 1'b1 && send_up_i)
      pin_beat[int'(flit_i.lane) % NumLanes] <= flit_i.tail ? 0 : beat_now + 1;
    carried <= carry_i;
    send_up_q <= send_up_i;
    sending_q <= sending;
  end

  kz_tb_credit_check #(
    .SendNode (SendNode),
    .SendPort (SendPort),
    .FallGrace(FallGrace)
  ) u_check (
    .clk_i             (clk_i),
    .carry_i           (carry_i),
    .send_up_i         (send_up_i),
    .recv_up_i         (recv_up_i),
    .flit_i            (flit_i),
    .returned_credit_i (credit_i),
    .credit_i          (line_credit),
    .flit_enters_o     (flit_enters),
    .send_down_cycles_o(send_down_cycles),
    .credits_o         (credits_o),
    .flits_o           (flits_o)
  );
endmodule
