// Round-robin arbiter
//
// The request just above the last granted one wins. The pointer moves only when
// update_i is set, so a requester that lost a later stage keeps its turn.
module kz_rr_arbiter #(
  parameter int unsigned NumReq   = 4,
  localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [NumReq-1:0]   req_i,
  input  logic                update_i,
  output logic [NumReq-1:0]   gnt_o,
  output logic [IdxWidth-1:0] gnt_idx_o,
  output logic                valid_o
);

  logic [NumReq-1:0] mask_q;
  logic [NumReq-1:0] masked_req;
  logic [NumReq-1:0] masked_gnt;
  logic [NumReq-1:0] plain_gnt;

  // Priority over the requests above the last winner, then over all
  assign masked_req = req_i & mask_q;
  assign masked_gnt = masked_req & ~(masked_req - 1'b1);
  assign plain_gnt = req_i & ~(req_i - 1'b1);
  assign gnt_o = (masked_req != '0) ? masked_gnt : plain_gnt;
  assign valid_o = req_i != '0;

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = IdxWidth'(i);
      end
    end
  end

  // Everything above the winner keeps priority
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (update_i && valid_o) begin
      mask_q <= ~((gnt_o << 1) - 1'b1);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(gnt_o));
  a_grant_requested : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gnt_o & ~req_i) == '0);
  a_work_conserving : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_i != '0) |-> (gnt_o != '0));
`endif

endmodule
