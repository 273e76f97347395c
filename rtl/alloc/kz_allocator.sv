// VC and switch allocation with the deadlock detector
//
// Output choice, VC allocation, speculative switch allocation and the
// recovery decision all complete in one cycle from registered fronts, output
// state and credit counts. Grants and credit takes leave combinationally, and
// the crossbar setting of each output is registered for the next cycle. Drain,
// reroute and timeout come from registered state and never meet a grant.
module kz_allocator
  import kz_pkg::*;
#(
  // Cfg is part of every unit's parameter list, allocation needs none of it
  /* verilator lint_off UNUSEDPARAM */
  parameter kz_cfg_t Cfg = KzDefaultCfg
  /* verilator lint_on UNUSEDPARAM */
) (
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
  input  threshold_t                                      threshold_i,
  input  logic                                            epoch_change_i,
  input  logic                                            commit_i,
  input  kz_vc_front_t     [NumPorts-1:0][NumLanes-1:0]   front_i,
  input  logic             [NumPorts-1:0][NumLanes-1:0]   parked_i,
  output logic             [NumPorts-1:0][NumLanes-1:0]   grant_o,
  output logic             [NumPorts-1:0][NumLanes-1:0]   recover_o,
  output logic             [NumPorts-1:0][NumLanes-1:0]   reroute_o,
  output logic             [NumPorts-1:0][NumLanes-1:0]   timeout_o,
  input  port_mask_t                                      out_live_i,
  input  kz_credit_state_t [NumPorts-1:0]                 credit_i,
  output logic             [NumPorts-1:0][NumLanes-1:0]   credit_take_o,
  output kz_xbar_sel_t     [NumPorts-1:0]                 xbar_sel_o
);

  logic         [NumPorts-1:0][NumLanes-1:0] credit_kept_q;
  logic         [NumPorts-1:0][NumLanes-1:0] credit_ready;
  logic         [NumPorts-1:0][NumLanes-1:0] request;
  logic         [NumPorts-1:0][NumLanes-1:0] speculative;
  port_mask_t   [NumPorts-1:0][NumLanes-1:0] target;
  lane_e        [NumPorts-1:0][NumLanes-1:0] target_lane;
  logic         [NumPorts-1:0][NumLanes-1:0] allocated;
  logic         [NumPorts-1:0][NumLanes-1:0] drain;
  logic         [NumPorts-1:0][NumLanes-1:0] reroute;
  logic         [NumPorts-1:0][NumLanes-1:0] timeout;
  logic         [NumPorts-1:0][NumLanes-1:0] blocked_release;
  port_mask_t                                live_q;
  logic                                      rescan_q;

  // Output VCs that can take a flit. We keep the count compare out of the
  // allocation path: a count that stays nonzero after this cycle's take is
  // registered, and otherwise the count can only be 0 or 1, because it rises by
  // one credit a cycle at most, so its low bit tells. Credits are counted from
  // the receive side coming up, before the port may send, so the live flag
  // gates every VC, held ones too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_kept_q <= '0;
    end else begin
      for (int unsigned out = 0; out < NumPorts; out++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          credit_kept_q[out][lane] <= credit_i[out].count[lane] > CreditWidth'(1) ||
              (credit_i[out].count[lane] == CreditWidth'(1) && !credit_take_o[out][lane]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned out = 0; out < NumPorts; out++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        credit_ready[out][lane] = out_live_i[out] &&
            (credit_kept_q[out][lane] || credit_i[out].count[lane][0]);
      end
    end
  end

  // Parked heads are routed again in the cycle after a link comes up or a bank
  // is committed, so that a set made with the new links or tables reaches them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= '0;
      rescan_q <= 1'b0;
    end else begin
      live_q   <= out_live_i;
      rescan_q <= commit_i || ((out_live_i & ~live_q) != '0);
    end
  end

  // Output choice and VC allocation
  kz_vc_alloc u_vc_alloc (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .front_i       (front_i),
    .parked_i      (parked_i),
    .rescan_i      (rescan_q),
    .credit_i      (credit_i),
    .credit_ready_i(credit_ready),
    .grant_i       (grant_o),
    .recover_i     (recover_o),
    .timeout_i     (timeout),
    .out_live_i    (out_live_i),
    .request_o     (request),
    .speculative_o (speculative),
    .target_o      (target),
    .target_lane_o (target_lane),
    .allocated_o   (allocated),
    .drain_o       (drain),
    .reroute_o     (reroute)
  );

  // Switch allocation
  kz_sw_alloc u_sw_alloc (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .front_i       (front_i),
    .request_i     (request),
    .speculative_i (speculative),
    .target_i      (target),
    .target_lane_i (target_lane),
    .allocated_i   (allocated),
    .drain_i       (drain),
    .grant_o       (grant_o),
    .credit_take_o (credit_take_o),
    .xbar_sel_o    (xbar_sel_o)
  );

  // Blocked heads: adaptive recovery, escape and control timeout during an
  // epoch change. A reroute goes first.
  kz_deadlock_detector u_detector (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .threshold_i(threshold_i),
    .armed_i    (epoch_change_i),
    .front_i    (front_i),
    .grant_i    (grant_o),
    .inhibit_i  (reroute),
    .release_o  (blocked_release)
  );

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      recover_o[port] = '0;
      timeout_o[port] = blocked_release[port];
      recover_o[port][LaneAdaptive] = blocked_release[port][LaneAdaptive];
      timeout_o[port][LaneAdaptive] = 1'b0;
    end
  end

  assign timeout = timeout_o;
  assign reroute_o = reroute;

  // Assertions
`ifndef SYNTHESIS
  for (genvar port = 0; port < NumPorts; port++) begin : g_assert_in
    a_grant_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o[port]));
    a_no_recover_with_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_o[port] & recover_o[port]) == '0);
    a_no_reroute_with_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_o[port] & reroute_o[port]) == '0);
    a_no_timeout_with_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_o[port] & timeout_o[port]) == '0);
    a_timeout_in_change :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      timeout_o[port] != '0 |-> epoch_change_i);
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      a_grant_requested :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_o[port][lane] |-> front_i[port][lane].valid &&
            (!front_i[port][lane].head || front_i[port][lane].routed));
    end
  end

  for (genvar out = 0; out < NumPorts; out++) begin : g_assert_out
    a_take_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(credit_take_o[out]));
    a_sel_follows_take :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_take_o[out] != '0 |=> xbar_sel_o[out].valid && !xbar_sel_o[out].drain);
    a_sel_drain_without_take :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      xbar_sel_o[out].valid && xbar_sel_o[out].drain |-> $past(credit_take_o[out]) == '0);
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      logic [CreditWidth-1:0] count;
      assign count = credit_i[out].count[lane];

      a_take_with_credit :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        credit_take_o[out][lane] |-> credit_i[out].count[lane] != '0 && out_live_i[out]);
      a_ready_is_exact :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_live_i[out] |-> credit_ready[out][lane] == (credit_i[out].count[lane] != '0));
      a_one_credit_a_cycle :
      assert property (@(posedge clk_i) disable iff (!rst_ni) count <= $past(
        credit_i[out].count[lane]
      ) + CreditWidth'(1));
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_assert_switched
    port_mask_t selectors;
    always_comb begin
      for (int unsigned out = 0; out < NumPorts; out++) begin
        selectors[out] = xbar_sel_o[out].valid && xbar_sel_o[out].in_port == port_index_t'(port);
      end
    end
    a_switched_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(selectors));
    a_sel_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      xbar_sel_o[port].valid |-> xbar_sel_o[port].in_port < PortWidth'(NumPorts));
  end

  int unsigned grant_count;
  int unsigned take_count;
  int unsigned drain_count;
  assign grant_count = $countones(grant_o);
  assign take_count  = $countones(credit_take_o);
  assign drain_count = $countones(grant_o & drain);

  a_grants_match_takes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_count == take_count + drain_count);

  int unsigned selected_count;
  always_comb begin
    selected_count = 0;
    for (int unsigned out = 0; out < NumPorts; out++) begin
      selected_count += int'(xbar_sel_o[out].valid);
    end
  end

  a_sel_per_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ##1 selected_count == $past(grant_count));
`endif

endmodule
