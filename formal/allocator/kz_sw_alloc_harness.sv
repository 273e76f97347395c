// Proof harness of the switch allocator's adaptive fairness
module kz_sw_alloc_harness
  import kz_pkg::*;
#(
  parameter int unsigned FirmGrantCycles = 22
) (
  input logic                                        clk_i,
  // Free stimulus
  input kz_vc_front_t [NumPorts-1:0][NumLanes-1:0]   front_i,
  input logic         [NumPorts-1:0][NumLanes-1:0]   request_i,
  input logic         [NumPorts-1:0][NumLanes-1:0]   speculative_i,
  input port_mask_t   [NumPorts-1:0][NumLanes-1:0]   target_i,
  input lane_e        [NumPorts-1:0][NumLanes-1:0]   target_lane_i,
  input logic         [NumPorts-1:0][NumLanes-1:0]   allocated_i,
  input logic         [NumPorts-1:0][NumLanes-1:0]   drain_i,
  input port_index_t                                 watch_port_i
);

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  logic         [NumPorts-1:0][NumLanes-1:0] grant;
  logic         [NumPorts-1:0][NumLanes-1:0] credit_take;
  kz_xbar_sel_t [NumPorts-1:0]               xbar_sel;

  kz_sw_alloc u_sw_alloc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .front_i      (front_i),
    .request_i    (request_i),
    .speculative_i(speculative_i),
    .target_i     (target_i),
    .target_lane_i(target_lane_i),
    .allocated_i  (allocated_i),
    .drain_i      (drain_i),
    .grant_o      (grant),
    .credit_take_o(credit_take),
    .xbar_sel_o   (xbar_sel)
  );

  // The watched adaptive request. It is firm because its lane holds an output
  // lane with a credit on a live port, so it stays firm on the same output
  // until it is granted. Every other lane and input requests as it likes.
  logic       firm;
  logic       firm_q;
  port_mask_t target_q;
  logic [4:0] wait_q;
  port_index_t watch_port_q;

  assign firm = request_i[watch_port_i][LaneAdaptive] && !speculative_i[watch_port_i][LaneAdaptive];

  always_ff @(posedge clk_i) begin
    watch_port_q <= watch_port_i;
    target_q <= target_i[watch_port_i][LaneAdaptive];
    if (!rst_ni) begin
      firm_q <= 1'b0;
      wait_q <= '0;
    end else begin
      firm_q <= firm && !grant[watch_port_i][LaneAdaptive];
      wait_q <= (firm && !grant[watch_port_i][LaneAdaptive]) ? wait_q + 5'd1 : '0;
    end
  end

  // Stimulus rules
  always_comb begin
    if (rst_ni) begin
      assume (32'(watch_port_i) < NumPorts);
      assume (watch_port_i == watch_port_q);
      assume (!firm_q || (firm && target_i[watch_port_i][LaneAdaptive] == target_q));
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          port_mask_t target;
          target = target_i[port][lane];
          assume (!request_i[port][lane] || (target != '0 && (target & (target - 1'b1)) == '0));
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_firm_adaptive_granted : assert (32'(wait_q) < FirmGrantCycles);
    end
  end

endmodule
