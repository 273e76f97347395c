// Pin rules and the sender's credit account of one direction of a link
module kz_tb_credit_check
  import kz_pkg::*;
#(
  parameter int SendNode = 0,
  parameter int SendPort = 1,
  parameter int unsigned FallGrace = 3,
  // The link layers may pass a credit to the sender in the cycle after its link_up falls,
  // but never later. The link model has no such rule and counts every credit at a low
  // link_up as an early one.
  parameter bit LowCreditCheck = 1'b0
) (
  input  logic        clk_i,
  input  logic        carry_i,
  input  logic        send_up_i,
  input  logic        recv_up_i,
  input  kz_flit_t    flit_i,
  input  kz_credit_t  returned_credit_i,
  input  kz_credit_t  credit_i,
  output logic        flit_enters_o,
  output int unsigned send_down_cycles_o,
  output int          credits_o [NumLanes],
  output int unsigned flits_o
);
  // Credits that reach the sender this early would arrive before its rx_live can rise
  localparam int unsigned EarlyCredit = KzDefaultCfg.LinkHoldCycles + 2;

  localparam int LaneDepth[NumLanes] = '{
    KzDefaultCfg.AdaptiveDepth,
    KzDefaultCfg.EscapeDepth,
    KzDefaultCfg.ControlDepth
  };

  int unsigned send_up_cycles = 0;
  int unsigned send_down_cycles = 0;
  int unsigned recv_down_cycles = 0;
  int          balance [NumLanes] = '{0, 0, 0};
  int unsigned sent = 0;
  logic        send_up_q = 1'b0;

  assign flit_enters_o = carry_i === 1'b1 && send_up_i === 1'b1 && flit_i.valid === 1'b1;
  assign send_down_cycles_o = send_down_cycles;
  assign credits_o = balance;
  assign flits_o = sent;

  always @(posedge clk_i) begin
    int unsigned up_now;
    up_now = send_up_i === 1'b1 ? send_up_cycles + 1 : 0;
    send_up_cycles <= (up_now > 100000) ? 100000 : up_now;
    send_down_cycles <= send_up_i === 1'b1 ? 0 : send_down_cycles + 1;
    recv_down_cycles <= recv_up_i === 1'b1 ? 0 : recv_down_cycles + 1;
    send_up_q <= send_up_i === 1'b1;

    // Pin rules
    if (flit_i.valid === 1'b1 && send_up_i !== 1'b1 && send_down_cycles > FallGrace)
      kz_tb_pkg::link_error(SendNode, SendPort, "flit sent while link_up is low");
    if (returned_credit_i.credit != '0 && recv_up_i !== 1'b1 && recv_down_cycles > FallGrace)
      kz_tb_pkg::link_error(SendNode, SendPort, "credit returned while link_up is low at the receiver");
    if (LowCreditCheck && credit_i.credit != '0 && send_up_i !== 1'b1) begin
      if (!send_up_q)
        kz_tb_pkg::link_error(SendNode, SendPort, "credit passed to the sender while its link_up is low");
    end else if (credit_i.credit != '0 && up_now <= EarlyCredit) begin
      kz_tb_pkg::link_error(SendNode, SendPort,
                            $sformatf("credit reached the sender %0d cycles after its link_up rose",
                                      up_now));
    end

    // Credit account
    if (carry_i !== 1'b1) begin
      balance <= '{0, 0, 0};
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        int next;
        next = balance[lane] + int'(credit_i.credit[lane]);
        if (flit_enters_o && int'(flit_i.lane) == lane) next--;
        if (next < 0)
          kz_tb_pkg::link_error(SendNode, SendPort,
                                $sformatf("flit sent on lane %0d without a credit", lane));
        if (next > LaneDepth[lane])
          kz_tb_pkg::link_error(SendNode, SendPort,
                                $sformatf("lane %0d holds %0d credits for %0d slots", lane, next,
                                          LaneDepth[lane]));
        balance[lane] <= next;
      end
    end
    if (flit_enters_o) sent <= sent + 1;
  end
endmodule
