// Proof harness of the allocator, driven and checked at its ports
//
// Every input VC is a model of a lane front that keeps packet framing: a head
// while no packet is open and bodies and a tail once its head was switched.
// From the grants and the crossbar settings we track which input VC owns each
// output lane, and we follow one waiting head, picked by the solver, to its
// grant.
module kz_allocator_harness
  import kz_pkg::*;
#(
  parameter bit          CheckOwner    = 1'b1,
  parameter bit          CheckProgress = 1'b1,
  parameter int unsigned ProgressBound = 64,
  parameter bit          ProgressQuiet = 1'b1
) (
  input logic                                           clk_i,
  // Free stimulus
  input kz_vc_front_t [NumPorts-1:0][NumLanes-1:0]      front_i,
  input port_mask_t                                     out_live_i,
  input port_mask_t                                     out_drop_i,
  input logic         [NumPorts-1:0][NumLanes-1:0]      credit_return_i,
  input threshold_t                                     threshold_i,
  input logic                                           epoch_change_i,
  input logic                                           commit_i,
  input logic         [NumPorts-1:0][NumLanes-1:0]      parked_i,
  input port_index_t                                    watch_port_i,
  input lane_e                                          watch_lane_i
);

  localparam int unsigned CountMax = 7;
  localparam int unsigned MaxFlits = MaxPacketFlits;
  localparam int unsigned WaitWidth = $clog2(ProgressBound + 1) + 1;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Allocator under proof
  logic             [NumPorts-1:0][NumLanes-1:0] grant;
  logic             [NumPorts-1:0][NumLanes-1:0] recover;
  logic             [NumPorts-1:0][NumLanes-1:0] reroute;
  logic             [NumPorts-1:0][NumLanes-1:0] timeout;
  logic             [NumPorts-1:0][NumLanes-1:0] credit_take;
  kz_xbar_sel_t     [NumPorts-1:0]               xbar_sel;
  kz_credit_state_t [NumPorts-1:0]               credit;

  kz_allocator u_allocator (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .threshold_i   (threshold_i),
    .epoch_change_i(epoch_change_i),
    .commit_i      (commit_i),
    .front_i       (front_i),
    .parked_i      (parked_i),
    .grant_o       (grant),
    .recover_o     (recover),
    .reroute_o     (reroute),
    .timeout_o     (timeout),
    .out_live_i    (out_live_i),
    .credit_i      (credit),
    .credit_take_o (credit_take),
    .xbar_sel_o    (xbar_sel)
  );

  // Output credit counters: one credit back a cycle at most, zero after the
  // receive side drops, as the output port keeps them
  always_ff @(posedge clk_i) begin
    for (int unsigned out = 0; out < NumPorts; out++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (!rst_ni || out_drop_i[out]) begin
          credit[out].count[lane] <= '0;
        end else begin
          credit[out].count[lane] <= credit[out].count[lane] +
              CreditWidth'(credit_return_i[out][lane]) - CreditWidth'(credit_take[out][lane]);
        end
      end
    end
  end

  // Input VC framing and the packet length so far
  logic [NumPorts-1:0][NumLanes-1:0]      open_q;
  logic [NumPorts-1:0][NumLanes-1:0][3:0] flits_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (!rst_ni) begin
          open_q[port][lane]  <= 1'b0;
          flits_q[port][lane] <= '0;
        end else if (grant[port][lane]) begin
          open_q[port][lane]  <= !front_i[port][lane].tail;
          flits_q[port][lane] <= front_i[port][lane].tail ? '0 : flits_q[port][lane] + 1'b1;
        end
      end
    end
  end

  // A routed head stays as it is until it is granted or released, as a lane
  // front does
  kz_vc_front_t [NumPorts-1:0][NumLanes-1:0] front_q;
  logic         [NumPorts-1:0][NumLanes-1:0] head_stays_q;

  always_ff @(posedge clk_i) begin
    front_q <= front_i;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        head_stays_q[port][lane] <= rst_ni && front_i[port][lane].valid &&
            front_i[port][lane].head && front_i[port][lane].routed && !grant[port][lane] &&
            !recover[port][lane] && !reroute[port][lane] && !timeout[port][lane];
      end
    end
  end

  // Stimulus rules
  always_comb begin
    if (rst_ni) begin
      for (int unsigned out = 0; out < NumPorts; out++) begin
        assume (!out_live_i[out] || !out_drop_i[out]);
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          assume (!credit_return_i[out][lane] ||
                  (!out_drop_i[out] && 32'(credit[out].count[lane]) < CountMax));
        end
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          kz_vc_front_t front;
          front = front_i[port][lane];
          assume (!head_stays_q[port][lane] || front == front_q[port][lane]);
          if (front.valid) begin
            assume (front.head == !open_q[port][lane]);
            assume (!front.head || !front.routed ||
                    (!front.route.discard && (front.route.lane == lane_e'(lane) ||
                     (lane_e'(lane) == LaneAdaptive && front.route.lane == LaneEscape))));
            assume (32'(flits_q[port][lane]) < MaxFlits - 1 || front.tail);
          end
        end
      end
    end
  end

  // Grants of last cycle, to match against the crossbar settings
  logic [NumPorts-1:0][NumLanes-1:0] grant_q;
  logic [NumPorts-1:0]               granted_head_q;
  logic [NumPorts-1:0]               granted_tail_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (!rst_ni) begin
        grant_q[port]        <= '0;
        granted_head_q[port] <= 1'b0;
        granted_tail_q[port] <= 1'b0;
      end else begin
        grant_q[port]        <= grant[port];
        granted_head_q[port] <= 1'b0;
        granted_tail_q[port] <= 1'b0;
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (grant[port][lane]) begin
            granted_head_q[port] <= front_i[port][lane].head;
            granted_tail_q[port] <= front_i[port][lane].tail;
          end
        end
      end
    end
  end

  // Owner of each output lane, from its head's switch setting to its tail's
  typedef struct packed {
    logic        valid;
    port_index_t port;
    lane_e       lane;
  } owner_t;

  owner_t [NumPorts-1:0][NumLanes-1:0] owner_q;
  owner_t [NumPorts-1:0]               flit_from;
  logic   [NumPorts-1:0]               owner_ok;

  always_comb begin
    for (int unsigned out = 0; out < NumPorts; out++) begin
      owner_t current;
      port_index_t port;
      port = xbar_sel[out].in_port;
      flit_from[out].valid = xbar_sel[out].valid;
      flit_from[out].port = port;
      flit_from[out].lane = LaneAdaptive;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (grant_q[port][lane]) begin
          flit_from[out].lane = lane_e'(lane);
        end
      end
      current = owner_q[out][xbar_sel[out].lane];
      owner_ok[out] = !xbar_sel[out].valid || (granted_head_q[port] ? !current.valid :
          (current == flit_from[out]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else begin
      for (int unsigned out = 0; out < NumPorts; out++) begin
        if (xbar_sel[out].valid) begin
          if (granted_tail_q[xbar_sel[out].in_port]) begin
            owner_q[out][xbar_sel[out].lane] <= '0;
          end else begin
            owner_q[out][xbar_sel[out].lane] <= flit_from[out];
          end
        end
      end
    end
  end

  for (genvar out = 0; out < NumPorts; out++) begin : g_owner
    always_comb begin
      if (rst_ni && CheckOwner) begin
        a_switched_from_grant : assert (!xbar_sel[out].valid ||
            (grant_q[xbar_sel[out].in_port] != '0));
        a_lane_owned : assert (owner_ok[out]);
      end
    end
  end

  // Progress of one waiting head, counted while it is shown without a break
  // and unchanged, has exactly one candidate output, which is live with a
  // credit on its lane, while its port offers nothing else and every open
  // packet shows its next flit. The deadlock detector is off, so no head is
  // released. With ProgressQuiet no packet may be open anywhere and no other
  // head may want the same output lane, so the head competes only for the
  // switch. Without it there is no bound to prove, because a lane that holds
  // the output lane can lose its input port's pick to control traffic for as
  // long as that traffic lasts.
  if (CheckProgress) begin : g_progress
    logic                  waiting;
    logic                  all_open_shown;
    logic                  others_idle;
    logic                  quiet;
    logic                  rivals;
    logic                  target_ready;
    logic [WaitWidth-1:0]  wait_q;
    kz_vc_front_t          watch_front;
    kz_vc_front_t          watch_front_q;
    port_mask_t            target;
    lane_e                 target_lane;

    assign watch_front = front_i[watch_port_i][watch_lane_i];
    assign target = watch_front.route.to_local ? port_mask_t'(1) : watch_front.route.ports;
    assign target_lane = (watch_lane_i == LaneAdaptive && watch_front.route.lane == LaneEscape) ?
        LaneEscape : watch_lane_i;

    assign quiet = !ProgressQuiet || open_q == '0;

    // Other routed heads that could take the same output lane
    always_comb begin
      rivals = 1'b0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          kz_vc_front_t front;
          port_mask_t   ports;
          lane_e        out_lane;
          front = front_i[port][lane];
          ports = front.route.to_local ? port_mask_t'(1) : front.route.ports;
          out_lane = (lane_e'(lane) == LaneAdaptive && front.route.lane == LaneEscape) ? LaneEscape :
              lane_e'(lane);
          if ((32'(port) != 32'(watch_port_i) || lane_e'(lane) != watch_lane_i) && front.valid &&
              front.head && front.routed && (ports & target) != '0 && out_lane == target_lane) begin
            rivals = 1'b1;
          end
        end
      end
    end

    always_comb begin
      all_open_shown = 1'b1;
      others_idle = 1'b1;
      target_ready = 1'b0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (open_q[port][lane] && !front_i[port][lane].valid) begin
            all_open_shown = 1'b0;
          end
        end
      end
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (lane_e'(lane) != watch_lane_i && front_i[watch_port_i][lane].valid) begin
          others_idle = 1'b0;
        end
      end
      for (int unsigned out = 0; out < NumPorts; out++) begin
        if (target[out] && out_live_i[out] && credit[out].count[target_lane] != '0) begin
          target_ready = 1'b1;
        end
      end
    end

    assign waiting = watch_front.valid && watch_front.head && watch_front.routed &&
        target != '0 && (target & (target - 1'b1)) == '0 && target_ready && others_idle &&
        all_open_shown && quiet && !(ProgressQuiet && rivals) &&
        (wait_q == '0 || watch_front == watch_front_q) &&
        grant[watch_port_i] == '0;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !waiting) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
      watch_front_q <= watch_front;
    end

    port_index_t watch_port_q;
    lane_e       watch_lane_q;

    always_ff @(posedge clk_i) begin
      watch_port_q <= watch_port_i;
      watch_lane_q <= watch_lane_i;
    end

    always_comb begin
      if (rst_ni) begin
        assume (threshold_i == '0);
        assume (watch_lane_i != lane_e'(2'd3));
        assume (32'(watch_port_i) < NumPorts);
        assume (watch_port_i == watch_port_q && watch_lane_i == watch_lane_q);
        a_progress : assert (32'(wait_q) < ProgressBound);
      end
    end
  end

endmodule
