// Separable input-first switch allocation
//
// Each input port first picks one requesting lane: control over escape over
// adaptive, except that an adaptive request that went 15 cycles without a grant
// is picked from the next one on. Each output port then grants one input round-robin,
// and a firm request (the input VC holds its output VC) always beats a
// speculative head, whose grant stands only if VC allocation granted it too.
// The winner's crossbar setting is registered for the next cycle. A draining
// lane's grant takes no credit and marks its setting for discard.
module kz_sw_alloc
  import kz_pkg::*;
(
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  kz_vc_front_t [NumPorts-1:0][NumLanes-1:0]     front_i,
  input  logic         [NumPorts-1:0][NumLanes-1:0]     request_i,
  input  logic         [NumPorts-1:0][NumLanes-1:0]     speculative_i,
  input  port_mask_t   [NumPorts-1:0][NumLanes-1:0]     target_i,
  input  lane_e        [NumPorts-1:0][NumLanes-1:0]     target_lane_i,
  input  logic         [NumPorts-1:0][NumLanes-1:0]     allocated_i,
  input  logic         [NumPorts-1:0][NumLanes-1:0]     drain_i,
  output logic         [NumPorts-1:0][NumLanes-1:0]     grant_o,
  output logic         [NumPorts-1:0][NumLanes-1:0]     credit_take_o,
  output kz_xbar_sel_t [NumPorts-1:0]                   xbar_sel_o
);

  localparam int unsigned FairnessCycles = 16;
  localparam int unsigned WaitWidth = $clog2(FairnessCycles);
  localparam logic [WaitWidth-1:0] WaitLimit = WaitWidth'(FairnessCycles - 1);

  // A firm adaptive request that keeps its target is granted within this many
  // cycles: passed over until the count reaches the limit, then at most one
  // turn of each other input at the output's round-robin
  localparam int unsigned FirmGrantCycles = FairnessCycles + NumPorts - 1;

  // Route fields the crossbar and output port need for a head, and the drain
  // flag of the lane
  typedef struct packed {
    port_mask_t   down;
    logic         stamp;
    epoch_t       epoch;
    logic         eject;
    eject_cause_e eject_cause;
    logic         bound;
    logic         bank;
    logic         drain;
  } rewrite_t;

  logic         [NumPorts-1:0][WaitWidth-1:0] wait_q;
  kz_xbar_sel_t [NumPorts-1:0]                xbar_sel_q;

  // Input stage
  logic         [NumPorts-1:0][ NumLanes-1:0] choice;
  port_mask_t   [NumPorts-1:0]                in_target;
  logic         [NumPorts-1:0]                in_speculative;
  logic         [NumPorts-1:0]                in_allocated;
  lane_e        [NumPorts-1:0]                in_lane;
  rewrite_t     [NumPorts-1:0]                in_rewrite;

  // Output stage, indexed [output][input]
  port_mask_t   [NumPorts-1:0]                firm_request;
  port_mask_t   [NumPorts-1:0]                speculative_request;
  port_mask_t   [NumPorts-1:0]                firm_winner;
  port_mask_t   [NumPorts-1:0]                speculative_winner;
  port_index_t  [NumPorts-1:0]                firm_index;
  port_index_t  [NumPorts-1:0]                speculative_index;
  logic         [NumPorts-1:0]                firm_valid;
  logic         [NumPorts-1:0]                speculative_valid;
  logic         [NumPorts-1:0]                speculative_update;
  port_mask_t   [NumPorts-1:0]                out_winner;
  port_index_t  [NumPorts-1:0]                out_index;
  port_mask_t                                 in_granted;
  port_mask_t   [NumPorts-1:0]                out_choice;
  lane_e        [NumPorts-1:0]                out_lane;
  rewrite_t     [NumPorts-1:0]                out_rewrite;

  // Lane choice per input port
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      choice[port] = '0;
      if (request_i[port][LaneAdaptive] && wait_q[port] == WaitLimit) begin
        choice[port][LaneAdaptive] = 1'b1;
      end else if (request_i[port][LaneControl]) begin
        choice[port][LaneControl] = 1'b1;
      end else if (request_i[port][LaneEscape]) begin
        choice[port][LaneEscape] = 1'b1;
      end else if (request_i[port][LaneAdaptive]) begin
        choice[port][LaneAdaptive] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      in_target[port] = '0;
      in_speculative[port] = 1'b0;
      in_allocated[port] = 1'b0;
      in_lane[port] = LaneAdaptive;
      in_rewrite[port] = '0;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (choice[port][lane]) begin
          in_target[port] = target_i[port][lane];
          in_speculative[port] = speculative_i[port][lane];
          in_allocated[port] = allocated_i[port][lane];
          in_lane[port] = target_lane_i[port][lane];
          in_rewrite[port].down = front_i[port][lane].route.down;
          in_rewrite[port].stamp = front_i[port][lane].route.stamp;
          in_rewrite[port].epoch = front_i[port][lane].route.epoch;
          in_rewrite[port].eject = front_i[port][lane].route.eject;
          in_rewrite[port].eject_cause = front_i[port][lane].route.eject_cause;
          in_rewrite[port].bound = front_i[port][lane].route.bound;
          in_rewrite[port].bank = front_i[port][lane].route.bank;
          in_rewrite[port].drain = drain_i[port][lane];
        end
      end
    end
  end

  // Requests per output port
  always_comb begin
    for (int unsigned out = 0; out < NumPorts; out++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        firm_request[out][port] = in_target[port][out] && !in_speculative[port];
        speculative_request[out][port] = in_target[port][out] && in_speculative[port];
      end
    end
  end

  // Two arbiters per output, firm requests first. The speculative pointer moves
  // only when its winner also won VC allocation, so a head that loses there
  // keeps its turn.
  for (genvar out = 0; out < NumPorts; out++) begin : g_out
    assign speculative_update[out] = !firm_valid[out] &&
        ((speculative_winner[out] & in_allocated) != '0);

    kz_rr_arbiter #(
      .NumReq(NumPorts)
    ) u_firm (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (firm_request[out]),
      .update_i (1'b1),
      .gnt_o    (firm_winner[out]),
      .gnt_idx_o(firm_index[out]),
      .valid_o  (firm_valid[out])
    );

    kz_rr_arbiter #(
      .NumReq(NumPorts)
    ) u_speculative (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (speculative_request[out]),
      .update_i (speculative_update[out]),
      .gnt_o    (speculative_winner[out]),
      .gnt_idx_o(speculative_index[out]),
      .valid_o  (speculative_valid[out])
    );

    assign out_choice[out] = firm_valid[out] ? firm_winner[out] : speculative_winner[out];
    assign out_winner[out] = firm_valid[out] ? firm_winner[out] :
        speculative_winner[out] & in_allocated;
    assign out_index[out] = firm_valid[out] ? firm_index[out] : speculative_index[out];
  end

  // Grants back to the input VCs
  always_comb begin
    in_granted = '0;
    for (int unsigned out = 0; out < NumPorts; out++) begin
      in_granted = in_granted | out_winner[out];
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      grant_o[port] = in_granted[port] ? choice[port] : '0;
    end
  end

  // Winner's lane and rewrite fields, an AND-OR select on the one-hot choice
  always_comb begin
    for (int unsigned out = 0; out < NumPorts; out++) begin
      logic [$bits(lane_e)-1:0] lane_bits;
      lane_bits = '0;
      out_rewrite[out] = '0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        lane_bits = lane_bits | ({$bits(lane_e) {out_choice[out][port]}} & in_lane[port]);
        out_rewrite[out] = out_rewrite[out] |
          ({$bits(rewrite_t) {out_choice[out][port]}} & in_rewrite[port]);
      end
      out_lane[out] = lane_e'(lane_bits);
    end
  end

  // Credit take of each output
  always_comb begin
    for (int unsigned out = 0; out < NumPorts; out++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        credit_take_o[out][lane] = out_winner[out] != '0 && out_lane[out] == lane_e'(lane) &&
            !out_rewrite[out].drain;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xbar_sel_q <= '0;
    end else begin
      for (int unsigned out = 0; out < NumPorts; out++) begin
        xbar_sel_q[out].valid       <= out_winner[out] != '0;
        xbar_sel_q[out].in_port     <= out_index[out];
        xbar_sel_q[out].lane        <= out_lane[out];
        xbar_sel_q[out].set_phase   <= out_rewrite[out].down[out];
        xbar_sel_q[out].stamp       <= out_rewrite[out].stamp;
        xbar_sel_q[out].epoch       <= out_rewrite[out].epoch;
        xbar_sel_q[out].eject       <= out_rewrite[out].eject;
        xbar_sel_q[out].eject_cause <= out_rewrite[out].eject ? out_rewrite[out].eject_cause :
            EjectNone;
        xbar_sel_q[out].drain       <= out_rewrite[out].drain;
        xbar_sel_q[out].bound       <= out_rewrite[out].bound;
        xbar_sel_q[out].bank        <= out_rewrite[out].bank;
      end
    end
  end

  assign xbar_sel_o = xbar_sel_q;

  // Adaptive fairness. A firm adaptive request counts every cycle without a
  // grant, offered or not, and at the limit it keeps the input's choice until
  // the output's round-robin reaches it. A speculative head starts again once it
  // is offered, because it can lose VC allocation to other heads for as long as
  // they come, and the escape lane must not wait behind it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (!request_i[port][LaneAdaptive] || grant_o[port][LaneAdaptive] ||
            (choice[port][LaneAdaptive] && speculative_i[port][LaneAdaptive])) begin
          wait_q[port] <= '0;
        end else if (wait_q[port] != WaitLimit) begin
          wait_q[port] <= wait_q[port] + 1'b1;
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar port = 0; port < NumPorts; port++) begin : g_assert_in
    logic       firm_adaptive;
    logic [4:0] firm_wait_q;

    assign firm_adaptive = request_i[port][LaneAdaptive] && !speculative_i[port][LaneAdaptive];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        firm_wait_q <= '0;
      end else if (firm_adaptive && !grant_o[port][LaneAdaptive]) begin
        firm_wait_q <= firm_wait_q + 5'd1;
      end else begin
        firm_wait_q <= '0;
      end
    end

    a_choice_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(choice[port]));
    a_choice_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (choice[port] & ~request_i[port]) == '0);
    a_target_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) choice[port] != '0 |-> $onehot(
      in_target[port]
    ));
    a_wait_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_i[port][LaneAdaptive] && wait_q[port] == WaitLimit
      |-> choice[port][LaneAdaptive]);
    a_firm_adaptive_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(firm_wait_q) < FirmGrantCycles);
    a_speculative_allocated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_granted[port] && in_speculative[port] |-> in_allocated[port]);
  end

  for (genvar out = 0; out < NumPorts; out++) begin : g_assert_out
    a_firm_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      firm_request[out] != '0 |-> (out_winner[out] & ~firm_request[out]) == '0);
    a_winner_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(out_winner[out]));
    a_speculative_seen :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      speculative_request[out] != '0 |-> speculative_valid[out]);
    a_drain_takes_nothing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_winner[out] != '0 && out_rewrite[out].drain |-> credit_take_o[out] == '0);
    a_drain_is_firm :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_winner[out] != '0 && out_rewrite[out].drain |-> firm_valid[out]);
  end
`endif

endmodule
