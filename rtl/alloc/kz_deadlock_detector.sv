// Blocked-head counters of the input VCs
//
// A counter runs while its input VC shows a routed head for another router on
// the lane's own route lane and that head gets no switch grant, on the escape
// and control lanes only while armed_i is set. The route's ports are not read,
// so an adaptive head with no port or no live port is counted too. The threshold compare is
// registered, and the head is released (adaptive recovery, escape and control
// timeout) in a later cycle in which it again has no grant, so a head that wins
// the switch always leaves on the VC it holds. A recovered head on the adaptive
// lane (route lane escape) and heads for the local port are never counted.
module kz_deadlock_detector
  import kz_pkg::*;
(
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  threshold_t                                threshold_i,
  input  logic                                      armed_i,
  input  kz_vc_front_t [NumPorts-1:0][NumLanes-1:0] front_i,
  input  logic         [NumPorts-1:0][NumLanes-1:0] grant_i,
  input  logic         [NumPorts-1:0][NumLanes-1:0] inhibit_i,
  output logic         [NumPorts-1:0][NumLanes-1:0] release_o
);

  threshold_t [NumPorts-1:0][NumLanes-1:0] count_q;
  logic       [NumPorts-1:0][NumLanes-1:0] reached_q;

  logic       [NumPorts-1:0][NumLanes-1:0] blocked;
  logic       [NumPorts-1:0][NumLanes-1:0] counting;
  logic       [NumPorts-1:0][NumLanes-1:0] reach;
  threshold_t [NumPorts-1:0][NumLanes-1:0] count_next;

  // Heads that can be blocked
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        blocked[port][lane] = front_i[port][lane].valid && front_i[port][lane].head &&
            front_i[port][lane].routed && !front_i[port][lane].route.to_local &&
            front_i[port][lane].route.lane == lane_e'(lane) &&
            (lane_e'(lane) == LaneAdaptive || armed_i);
      end
    end
  end

  // The compare uses the incremented count only, so it runs beside the
  // allocator and the grant reaches the flops through one gate.
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        count_next[port][lane] = (count_q[port][lane] == '1) ? count_q[port][lane] :
            count_q[port][lane] + 1'b1;
        reach[port][lane] = threshold_i != '0 && count_next[port][lane] >= threshold_i;
        release_o[port][lane] = reached_q[port][lane] && blocked[port][lane] &&
            !grant_i[port][lane] && !inhibit_i[port][lane] && threshold_i != '0;
        counting[port][lane] = blocked[port][lane] && !grant_i[port][lane] &&
            !inhibit_i[port][lane] && !release_o[port][lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      reached_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          count_q[port][lane]   <= counting[port][lane] ? count_next[port][lane] : '0;
          reached_q[port][lane] <= counting[port][lane] && reach[port][lane];
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar port = 0; port < NumPorts; port++) begin : g_assert
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      a_no_release_with_grant :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(release_o[port][lane] && grant_i[port][lane]));
      a_release_blocked_head :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_o[port][lane] |-> blocked[port][lane]);
      a_release_clears :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_o[port][lane] |=> count_q[port][lane] == '0 && !reached_q[port][lane]);
      a_reached_count :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        reached_q[port][lane] |-> count_q[port][lane] != '0);
      if (lane != LaneAdaptive) begin : g_armed
        a_armed_only :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          !armed_i |-> !release_o[port][lane]);
      end
    end
  end
`endif

endmodule
