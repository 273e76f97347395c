// Blocked-head counters of the adaptive input VCs
//
// A counter runs while its adaptive VC shows a routed head bound for another
// router on the adaptive lane and that head gets no switch grant. The threshold
// compare is registered, and the head is taken for recovery in a later cycle in
// which it again has no grant, so a head that wins the switch always leaves on
// the VC it holds. Heads for the local port are never counted.
module kz_deadlock_detector
  import kz_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  threshold_t                  threshold_i,
  input  kz_vc_front_t [NumPorts-1:0] front_i,
  input  logic         [NumPorts-1:0] grant_i,
  output logic         [NumPorts-1:0] recover_o
);

  threshold_t [NumPorts-1:0] count_q;
  logic       [NumPorts-1:0] reached_q;

  logic       [NumPorts-1:0] blocked;
  logic       [NumPorts-1:0] counting;
  logic       [NumPorts-1:0] reach;
  threshold_t [NumPorts-1:0] count_next;

  // Heads that can be blocked
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      blocked[port] = front_i[port].valid && front_i[port].head && front_i[port].routed &&
          !front_i[port].route.to_local && front_i[port].route.lane == LaneAdaptive;
    end
  end

  // The compare uses the incremented count only, so it runs beside the
  // allocator and the grant reaches the flops through one gate.
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      count_next[port] = (count_q[port] == '1) ? count_q[port] : count_q[port] + 1'b1;
      reach[port] = threshold_i != '0 && count_next[port] >= threshold_i;
      recover_o[port] = reached_q[port] && blocked[port] && !grant_i[port] && threshold_i != '0;
      counting[port] = blocked[port] && !grant_i[port] && !recover_o[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      reached_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        count_q[port]   <= counting[port] ? count_next[port] : '0;
        reached_q[port] <= counting[port] && reach[port];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar port = 0; port < NumPorts; port++) begin : g_assert
    a_no_recover_with_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(recover_o[port] && grant_i[port]));
    a_recover_blocked_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) recover_o[port] |-> blocked[port]);
    a_recover_clears :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      recover_o[port] |=> count_q[port] == '0 && !reached_q[port]);
    a_reached_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      reached_q[port] |-> count_q[port] != '0);
  end
`endif

endmodule
