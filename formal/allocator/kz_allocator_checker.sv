// Ownership and progress checker of the allocator, bound into it by the unit testbench
//
// From the grants and the registered crossbar settings we track which input VC
// owns each output lane from its head's switch setting to its tail's. A head
// that waits under the conditions of the progress proof, and is neither
// granted nor released, must be granted within ProgressBound cycles.
module kz_allocator_checker
  import kz_pkg::*;
#(
  parameter int unsigned ProgressBound = 8
) (
  input logic                                               clk_i,
  input logic                                               rst_ni,
  input kz_vc_front_t     [NumPorts-1:0][NumLanes-1:0]      front_i,
  input logic             [NumPorts-1:0][NumLanes-1:0]      grant_o,
  input logic             [NumPorts-1:0][NumLanes-1:0]      recover_o,
  input logic             [NumPorts-1:0][NumLanes-1:0]      reroute_o,
  input logic             [NumPorts-1:0][NumLanes-1:0]      timeout_o,
  input port_mask_t                                         out_live_i,
  input kz_credit_state_t [NumPorts-1:0]                    credit_i,
  input kz_xbar_sel_t     [NumPorts-1:0]                    xbar_sel_o
);

`ifndef SYNTHESIS
  typedef struct packed {
    logic        valid;
    port_index_t port;
    lane_e       lane;
  } owner_t;

  logic   [NumPorts-1:0][NumLanes-1:0] grant_q;
  logic   [NumPorts-1:0][NumLanes-1:0] open_q;
  logic   [NumPorts-1:0]               granted_head_q;
  logic   [NumPorts-1:0]               granted_tail_q;
  owner_t [NumPorts-1:0][NumLanes-1:0] owner_q;
  owner_t [NumPorts-1:0]               flit_from;
  owner_t [NumPorts-1:0]               current_owner;
  logic   [NumPorts-1:0]               switched_head;

  // Grants of last cycle, and open packets per input VC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q        <= '0;
      open_q         <= '0;
      granted_head_q <= '0;
      granted_tail_q <= '0;
    end else begin
      grant_q <= grant_o;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        granted_head_q[port] <= 1'b0;
        granted_tail_q[port] <= 1'b0;
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (grant_o[port][lane]) begin
            granted_head_q[port] <= front_i[port][lane].head;
            granted_tail_q[port] <= front_i[port][lane].tail;
            open_q[port][lane]   <= !front_i[port][lane].tail;
          end
        end
      end
    end
  end

  // Input VC behind each crossbar setting
  always_comb begin
    for (int unsigned out = 0; out < NumPorts; out++) begin
      port_index_t port;
      port = xbar_sel_o[out].in_port;
      flit_from[out] = '{valid: xbar_sel_o[out].valid, port: port, lane: LaneAdaptive};
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (grant_q[port][lane]) begin
          flit_from[out].lane = lane_e'(lane);
        end
      end
      current_owner[out] = owner_q[out][xbar_sel_o[out].lane];
      switched_head[out] = granted_head_q[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else begin
      for (int unsigned out = 0; out < NumPorts; out++) begin
        if (xbar_sel_o[out].valid) begin
          owner_q[out][xbar_sel_o[out].lane] <=
              granted_tail_q[xbar_sel_o[out].in_port] ? '0 : flit_from[out];
        end
      end
    end
  end

  for (genvar out = 0; out < NumPorts; out++) begin : g_out
    // verilog_format: off
    a_alloc_switched_from_grant : assert property (@(posedge clk_i) disable iff (!rst_ni)
      xbar_sel_o[out].valid |-> grant_q[xbar_sel_o[out].in_port] != '0);
    a_alloc_head_on_free_lane : assert property (@(posedge clk_i) disable iff (!rst_ni)
      xbar_sel_o[out].valid && switched_head[out] |-> !current_owner[out].valid);
    a_alloc_body_from_owner : assert property (@(posedge clk_i) disable iff (!rst_ni)
      xbar_sel_o[out].valid && !switched_head[out] |-> current_owner[out] == flit_from[out]);
    // verilog_format: on
  end

  // Progress under the proof's conditions: one live target with a credit on
  // its lane, nothing else offered by the port, no packet open anywhere, no
  // other routed head for the same output lane, and the same head shown as in
  // the cycle before
  logic         all_open_shown;
  kz_vc_front_t [NumPorts-1:0][NumLanes-1:0] front_q;

  always_comb begin
    all_open_shown = 1'b1;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (open_q[port][lane] && !front_i[port][lane].valid) begin
          all_open_shown = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q <= '0;
    end else begin
      front_q <= front_i;
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_in
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      kz_vc_front_t front;
      port_mask_t   target;
      lane_e        target_lane;
      logic         target_ready;
      logic         waiting;
      logic         rivals;
      int unsigned  wait_q;

      assign front = front_i[port][lane];
      assign target = front.route.to_local ? port_mask_t'(1) : front.route.ports;
      assign target_lane = (lane == LaneAdaptive && front.route.lane == LaneEscape) ? LaneEscape :
          lane_e'(lane);

      always_comb begin
        target_ready = 1'b0;
        for (int unsigned out = 0; out < NumPorts; out++) begin
          if (target[out] && out_live_i[out] && credit_i[out].count[target_lane] != '0) begin
            target_ready = 1'b1;
          end
        end
      end

      always_comb begin
        rivals = 1'b0;
        for (int unsigned other_port = 0; other_port < NumPorts; other_port++) begin
          for (int unsigned other_lane = 0; other_lane < NumLanes; other_lane++) begin
            kz_vc_front_t other;
            port_mask_t   other_ports;
            lane_e        other_out_lane;
            other = front_i[other_port][other_lane];
            other_ports = other.route.to_local ? port_mask_t'(1) : other.route.ports;
            other_out_lane = (other_lane == LaneAdaptive && other.route.lane == LaneEscape) ?
                LaneEscape : lane_e'(other_lane);
            if ((other_port != port || other_lane != lane) && other.valid && other.head &&
                other.routed && (other_ports & target) != '0 && other_out_lane == target_lane) begin
              rivals = 1'b1;
            end
          end
        end
      end

      assign waiting = !rivals && front.valid && front.head && front.routed && $onehot(target) &&
          target_ready && all_open_shown && open_q == '0 && front == front_q[port][lane] &&
          (grant_o[port] | front_valid_others(front_i[port], lane)) == '0 &&
          !recover_o[port][lane] && !reroute_o[port][lane] && !timeout_o[port][lane];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wait_q <= 0;
        end else begin
          wait_q <= waiting ? wait_q + 1 : 0;
        end
      end

      // verilog_format: off
      a_alloc_progress : assert property (@(posedge clk_i) disable iff (!rst_ni)
        wait_q < ProgressBound);
      // verilog_format: on
    end
  end

  function automatic logic [NumLanes-1:0] front_valid_others(
      input kz_vc_front_t [NumLanes-1:0] fronts, input int unsigned lane);
    logic [NumLanes-1:0] valid;
    for (int unsigned other = 0; other < NumLanes; other++) begin
      valid[other] = fronts[other].valid && other != lane;
    end
    return valid;
  endfunction
`endif

endmodule
