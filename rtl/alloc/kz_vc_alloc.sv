// Output choice and output-VC allocation
//
// A routed head without an output VC picks, among the live outputs whose VC on
// its lane is free and has a credit, the one ranked first by a credit ranking
// registered the cycle before, so the pick is a masked select with no compare.
// Every output VC grants one of its requesters round-robin, and the input VC
// keeps it until its tail is switched or its head is released (recovery,
// reroute or timeout). When an output goes down, a packet whose head has been
// switched there drains without credits up to its tail, and a head that has
// not been switched is rerouted and lets its VC go.
module kz_vc_alloc
  import kz_pkg::*;
(
  input  logic                                              clk_i,
  input  logic                                              rst_ni,
  input  kz_vc_front_t     [NumPorts-1:0][NumLanes-1:0]     front_i,
  input  logic             [NumPorts-1:0][NumLanes-1:0]     parked_i,
  input  logic                                              rescan_i,
  input  kz_credit_state_t [NumPorts-1:0]                   credit_i,
  input  logic             [NumPorts-1:0][NumLanes-1:0]     credit_ready_i,
  input  logic             [NumPorts-1:0][NumLanes-1:0]     grant_i,
  input  logic             [NumPorts-1:0][NumLanes-1:0]     recover_i,
  input  logic             [NumPorts-1:0][NumLanes-1:0]     timeout_i,
  input  port_mask_t                                        out_live_i,
  output logic             [NumPorts-1:0][NumLanes-1:0]     request_o,
  output logic             [NumPorts-1:0][NumLanes-1:0]     speculative_o,
  output port_mask_t       [NumPorts-1:0][NumLanes-1:0]     target_o,
  output lane_e            [NumPorts-1:0][NumLanes-1:0]     target_lane_o,
  output logic             [NumPorts-1:0][NumLanes-1:0]     allocated_o,
  output logic             [NumPorts-1:0][NumLanes-1:0]     drain_o,
  output logic             [NumPorts-1:0][NumLanes-1:0]     reroute_o
);

  localparam int unsigned NumPairs = (NumPorts * (NumPorts - 1)) >> 1;
  localparam int unsigned MaxSources = 2 * NumPorts;

  // Upper-triangle index of an output pair, first < second
  function automatic int unsigned pair_index(input int unsigned first, input int unsigned second);
    return first * NumPorts - ((first * (first + 1)) >> 1) + second - first - 1;
  endfunction

  // Input lanes that may use an output lane. An adaptive input VC reaches the
  // escape lane after a recovery, so escape output VCs have two sources a port.
  function automatic logic lane_allowed(input lane_e in_lane, input lane_e out_lane);
    case (out_lane)
      LaneAdaptive: return in_lane == LaneAdaptive;
      LaneEscape:   return in_lane == LaneAdaptive || in_lane == LaneEscape;
      LaneControl:  return in_lane == LaneControl;
      default:      return 1'b0;
    endcase
  endfunction

  // Output lane of a head, given that the route lane is legal for its input
  // lane. Only an adaptive input VC has a choice, and there the low bit of the
  // route lane tells escape from adaptive, so the decode is one bit wide and
  // the route's lane bits stay off the wide fan-out of the output choice.
  function automatic lane_e out_lane_of(input lane_e in_lane, input logic route_lane_low);
    case (in_lane)
      LaneAdaptive: return route_lane_low ? LaneEscape : LaneAdaptive;
      LaneEscape:   return LaneEscape;
      default:      return LaneControl;
    endcase
  endfunction

  function automatic int unsigned source_count(input lane_e out_lane);
    return (out_lane == LaneEscape) ? 2 * NumPorts : NumPorts;
  endfunction

  function automatic int unsigned source_port(input int unsigned source);
    return (source < NumPorts) ? source : source - NumPorts;
  endfunction

  function automatic lane_e source_lane(input lane_e out_lane, input int unsigned source);
    if (out_lane == LaneEscape && source >= NumPorts) begin
      return LaneAdaptive;
    end
    return out_lane;
  endfunction

  // Lane selects, nothing for the unused lane code
  function automatic logic lane_bit(input logic [NumLanes-1:0] bits, input lane_e lane);
    case (lane)
      LaneAdaptive: return bits[LaneAdaptive];
      LaneEscape:   return bits[LaneEscape];
      LaneControl:  return bits[LaneControl];
      default:      return 1'b0;
    endcase
  endfunction

  // Output VCs as one bit each, indexed [output][lane]
  typedef logic [NumPorts-1:0][NumLanes-1:0] vc_mask_t;

  function automatic port_mask_t vc_port(input vc_mask_t vc);
    port_mask_t ports;
    for (int unsigned out = 0; out < NumPorts; out++) begin
      ports[out] = vc[out] != '0;
    end
    return ports;
  endfunction

  function automatic lane_e vc_lane(input vc_mask_t vc);
    logic escape;
    logic control;
    escape  = 1'b0;
    control = 1'b0;
    for (int unsigned out = 0; out < NumPorts; out++) begin
      escape  = escape | vc[out][LaneEscape];
      control = control | vc[out][LaneControl];
    end
    return control ? LaneControl : (escape ? LaneEscape : LaneAdaptive);
  endfunction

  function automatic vc_mask_t vc_of(input port_mask_t ports, input lane_e lane);
    vc_mask_t vc;
    for (int unsigned out = 0; out < NumPorts; out++) begin
      for (int unsigned out_lane = 0; out_lane < NumLanes; out_lane++) begin
        vc[out][out_lane] = ports[out] && lane == lane_e'(out_lane);
      end
    end
    return vc;
  endfunction

  // Held output VC per input VC, owner flag per output VC
  logic       [NumPorts-1:0][NumLanes-1:0]                 held_q;
  vc_mask_t   [NumPorts-1:0][NumLanes-1:0]                 held_vc_q;
  logic       [NumPorts-1:0][NumLanes-1:0]                 busy_q;
  logic       [NumPorts-1:0][NumLanes-1:0]                 started_q;
  logic       [NumPorts-1:0][NumLanes-1:0]                 drain_q;
  logic       [NumLanes-1:0][NumPairs-1:0]                 ahead_q;

  logic       [NumLanes-1:0][NumPairs-1:0]                 ahead_d;
  logic       [NumPorts-1:0][NumLanes-1:0]                 vc_ready;
  port_mask_t [NumPorts-1:0][NumLanes-1:0]                 usable;
  port_mask_t [NumPorts-1:0][NumLanes-1:0]                 pick;
  logic       [NumPorts-1:0][NumLanes-1:0]                 waiting_head;
  logic       [NumPorts-1:0][NumLanes-1:0]                 firm;
  logic       [NumPorts-1:0][NumLanes-1:0]                 speculative;
  logic       [NumPorts-1:0][NumLanes-1:0]                 head_shown;
  logic       [NumPorts-1:0][NumLanes-1:0]                 held_dead;
  logic       [NumPorts-1:0][NumLanes-1:0]                 drain_set;
  logic       [NumPorts-1:0][NumLanes-1:0]                 reroute;

  logic       [NumLanes-1:0][NumPorts-1:0][MaxSources-1:0] va_request;
  logic       [NumLanes-1:0][NumPorts-1:0][MaxSources-1:0] va_winner;
  logic       [NumLanes-1:0][NumPorts-1:0]                 va_valid;

  logic       [NumPorts-1:0][NumLanes-1:0]                 allocated;
  logic       [NumPorts-1:0][NumLanes-1:0]                 leaves;
  logic       [NumPorts-1:0][NumLanes-1:0]                 keep;
  logic       [NumPorts-1:0][NumLanes-1:0]                 holds_next;
  logic       [NumPorts-1:0][NumLanes-1:0]                 release_vc;
  logic       [NumPorts-1:0][NumLanes-1:0]                 busy_set;
  logic       [NumPorts-1:0][NumLanes-1:0]                 busy_clear;

  // Credit ranking, one cycle old
  always_comb begin
    ahead_d = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      for (int unsigned first = 0; first < NumPorts; first++) begin
        for (int unsigned second = first + 1; second < NumPorts; second++) begin
          ahead_d[lane][pair_index(first, second)] = credit_i[first].count[lane] >=
            credit_i[second].count[lane];
        end
      end
    end
  end

  // Output VCs that can take a head now, live and with a credit
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        vc_ready[port][lane] = !busy_q[port][lane] && credit_ready_i[port][lane];
      end
    end
  end

  // Candidate mask and pick
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        port_mask_t                ports;
        lane_e                     out_lane;
        logic       [NumPairs-1:0] ranking;
        out_lane = out_lane_of(lane_e'(lane), front_i[port][lane].route.lane[0]);
        case (out_lane)
          LaneAdaptive: ranking = ahead_q[LaneAdaptive];
          LaneEscape:   ranking = ahead_q[LaneEscape];
          LaneControl:  ranking = ahead_q[LaneControl];
          default:      ranking = '0;
        endcase
        ports = front_i[port][lane].route.to_local ? port_mask_t'(1 << PortLocal) :
            front_i[port][lane].route.ports;

        for (int unsigned out = 0; out < NumPorts; out++) begin
          usable[port][lane][out] = ports[out] && lane_bit(vc_ready[out], out_lane);
        end

        for (int unsigned out = 0; out < NumPorts; out++) begin
          pick[port][lane][out] = usable[port][lane][out];
          for (int unsigned other = 0; other < NumPorts; other++) begin
            if (other < out && usable[port][lane][other] && ranking[pair_index(other, out)]) begin
              pick[port][lane][out] = 1'b0;
            end
            if (other > out && usable[port][lane][other] && !ranking[pair_index(out, other)]) begin
              pick[port][lane][out] = 1'b0;
            end
          end
        end
      end
    end
  end

  // Requests toward the switch allocator
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        logic held_credit;
        held_credit = (held_vc_q[port][lane] & credit_ready_i) != '0;

        waiting_head[port][lane] = front_i[port][lane].valid && front_i[port][lane].head &&
            front_i[port][lane].routed && !held_q[port][lane];
        speculative[port][lane] = waiting_head[port][lane] && (usable[port][lane] != '0);
        firm[port][lane] = held_q[port][lane] && front_i[port][lane].valid &&
            (!front_i[port][lane].head || front_i[port][lane].routed) &&
            (held_credit || drain_q[port][lane]);

        request_o[port][lane] = firm[port][lane] || speculative[port][lane];
        speculative_o[port][lane] = speculative[port][lane];
        target_o[port][lane] = held_q[port][lane] ? vc_port(held_vc_q[port][lane]) :
          pick[port][lane];
        target_lane_o[port][lane] = held_q[port][lane] ? vc_lane(held_vc_q[port][lane]) :
          out_lane_of(lane_e'(lane), front_i[port][lane].route.lane[0]);
      end
    end
  end

  // Dead outputs, from registered state only. A head that has not been
  // switched cannot hold a credit on a dead output, so a reroute never meets a
  // grant. A head without a VC is rerouted once none of its ports is live. A
  // parked route, made while none of its ports was live, waits for a link
  // instead, because route compute would give it the same set again, and is
  // rerouted only in a rescan cycle after a link came up or a commit.
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        logic no_live_port;
        head_shown[port][lane] = front_i[port][lane].valid && front_i[port][lane].head &&
            front_i[port][lane].routed;
        held_dead[port][lane] = (vc_port(held_vc_q[port][lane]) & ~out_live_i) != '0;
        no_live_port = !front_i[port][lane].route.to_local &&
            (front_i[port][lane].route.ports & out_live_i) == '0;
        drain_set[port][lane] = held_q[port][lane] && started_q[port][lane] &&
            held_dead[port][lane];
        reroute[port][lane] = head_shown[port][lane] && !started_q[port][lane] &&
            (held_q[port][lane] ? held_dead[port][lane] :
             no_live_port && (!parked_i[port][lane] || rescan_i));
      end
    end
  end

  assign reroute_o = reroute;
  assign drain_o   = drain_q;

  // VC allocation requests, one arbiter per output VC
  always_comb begin
    va_request = '0;
    for (int unsigned out_lane = 0; out_lane < NumLanes; out_lane++) begin
      for (int unsigned out = 0; out < NumPorts; out++) begin
        for (int unsigned source = 0; source < source_count(lane_e'(out_lane)); source++) begin
          int unsigned port;
          lane_e       lane;
          port = source_port(source);
          lane = source_lane(lane_e'(out_lane), source);
          va_request[out_lane][out][source] = speculative[port][lane] && pick[port][lane][out] &&
              out_lane_of(lane, front_i[port][lane].route.lane[0]) == lane_e'(out_lane);
        end
      end
    end
  end

  for (genvar out_lane = 0; out_lane < NumLanes; out_lane++) begin : g_va_lane
    localparam int unsigned NumSources = source_count(lane_e'(out_lane));
    localparam int unsigned IndexWidth = $clog2(NumSources);

    for (genvar out = 0; out < NumPorts; out++) begin : g_va_port
      logic [NumSources-1:0] winner;
      logic [IndexWidth-1:0] winner_index;

      kz_rr_arbiter #(
        .NumReq(NumSources)
      ) u_arbiter (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (va_request[out_lane][out][NumSources-1:0]),
        .update_i (1'b1),
        .gnt_o    (winner),
        .gnt_idx_o(winner_index),
        .valid_o  (va_valid[out_lane][out])
      );

      assign va_winner[out_lane][out] = MaxSources'(winner);

`ifndef SYNTHESIS
      a_winner_index :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        va_valid[out_lane][out] |-> winner[winner_index]);
`endif
    end
  end

  // VC allocation result per input VC
  always_comb begin
    allocated = '0;
    for (int unsigned out_lane = 0; out_lane < NumLanes; out_lane++) begin
      for (int unsigned out = 0; out < NumPorts; out++) begin
        for (int unsigned source = 0; source < source_count(lane_e'(out_lane)); source++) begin
          if (va_winner[out_lane][out][source]) begin
            allocated[source_port(source)][source_lane(lane_e'(out_lane), source)] = 1'b1;
          end
        end
      end
    end
  end

  assign allocated_o = allocated;

  // Hold and release. The tail's switch grant frees the VC at the end of that
  // cycle, and a one-flit packet allocated and granted together never holds it.
  always_comb begin
    busy_set   = '0;
    busy_clear = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        leaves[port][lane] = grant_i[port][lane] && front_i[port][lane].tail;
        keep[port][lane] = !leaves[port][lane] && !recover_i[port][lane] &&
            !reroute[port][lane] && !timeout_i[port][lane];
        release_vc[port][lane] = held_q[port][lane] && !keep[port][lane];
        holds_next[port][lane] = (held_q[port][lane] || allocated[port][lane]) &&
            keep[port][lane];
      end
    end
    for (int unsigned out_lane = 0; out_lane < NumLanes; out_lane++) begin
      for (int unsigned out = 0; out < NumPorts; out++) begin
        for (int unsigned source = 0; source < source_count(lane_e'(out_lane)); source++) begin
          int unsigned port;
          lane_e       lane;
          port = source_port(source);
          lane = source_lane(lane_e'(out_lane), source);
          if (va_winner[out_lane][out][source] && keep[port][lane]) begin
            busy_set[out][out_lane] = 1'b1;
          end
        end
      end
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (release_vc[port][lane]) begin
          busy_clear = busy_clear | held_vc_q[port][lane];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= '0;
      held_vc_q <= '0;
      busy_q    <= '0;
      started_q <= '0;
      drain_q   <= '0;
      ahead_q   <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (allocated[port][lane] && keep[port][lane]) begin
            held_q[port][lane]    <= 1'b1;
            held_vc_q[port][lane] <= vc_of(pick[port][lane], target_lane_o[port][lane]);
          end else if (release_vc[port][lane]) begin
            held_q[port][lane]    <= 1'b0;
            held_vc_q[port][lane] <= '0;
          end
        end
      end
      busy_q  <= (busy_q & ~busy_clear) | busy_set;
      ahead_q <= ahead_d;

      // Switched heads and the drain latch, both end with the VC
      started_q <= holds_next & (started_q | grant_i);
      drain_q   <= held_q & keep & (drain_q | drain_set);
    end
  end

  // Holders of each output VC, for the assertions and the proofs. A proof may
  // build with SYNTHESIS set, so either guard defines them.
`ifndef SYNTHESIS
`define KZ_VC_ALLOC_HOLDERS
`elsif FORMAL
`define KZ_VC_ALLOC_HOLDERS
`endif

`ifdef KZ_VC_ALLOC_HOLDERS
  logic [NumPorts-1:0][NumLanes-1:0][NumPorts*NumLanes-1:0] holders;

  always_comb begin
    for (int unsigned out = 0; out < NumPorts; out++) begin
      for (int unsigned out_lane = 0; out_lane < NumLanes; out_lane++) begin
        for (int unsigned port = 0; port < NumPorts; port++) begin
          for (int unsigned lane = 0; lane < NumLanes; lane++) begin
            holders[out][out_lane][port*NumLanes+lane] = held_vc_q[port][lane][out][out_lane];
          end
        end
      end
    end
  end
`undef KZ_VC_ALLOC_HOLDERS
`endif

  // Assertions
`ifndef SYNTHESIS
  for (genvar port = 0; port < NumPorts; port++) begin : g_assert_in
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      logic     body_shown;
      logic     lane_legal;
      logic     pick_single;
      vc_mask_t held_vc;
      logic     held_consistent;
      assign body_shown = front_i[port][lane].valid && !front_i[port][lane].head;
      assign lane_legal = lane_allowed(lane_e'(lane), front_i[port][lane].route.lane);
      assign pick_single = $onehot(pick[port][lane]);
      assign held_vc = held_vc_q[port][lane];
      assign held_consistent = $onehot0(held_vc) && held_q[port][lane] == (held_vc != '0);

      a_one_vc_per_packet :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        allocated[port][lane] |-> !held_q[port][lane]);
      a_held_vc_onehot :
      assert property (@(posedge clk_i) disable iff (!rst_ni) held_consistent);
      a_body_on_held_vc :
      assert property (@(posedge clk_i) disable iff (!rst_ni) body_shown |-> held_q[port][lane]);
      a_vc_kept_to_tail :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_i[port][lane] && !front_i[port][lane].tail |=> held_q[port][lane]);
      a_held_vc_stable :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_q[port][lane] && keep[port][lane] |=> $stable(
        held_vc_q[port][lane]
      ));
      a_route_lane_legal :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_shown[port][lane] |-> lane_legal);
      a_no_discard_shown :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_shown[port][lane] |-> !front_i[port][lane].route.discard);
      a_drain_owned :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_q[port][lane] |-> held_q[port][lane] && started_q[port][lane]);
      a_started_owned :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q[port][lane] |-> held_q[port][lane]);
      a_started_shows_body :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q[port][lane] && front_i[port][lane].valid |-> !front_i[port][lane].head);
      a_reroute_without_grant :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        reroute[port][lane] |-> !grant_i[port][lane] && !allocated[port][lane]);
      a_timeout_without_grant :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        timeout_i[port][lane] |-> !grant_i[port][lane]);
      a_release_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        $onehot0({reroute[port][lane], recover_i[port][lane], timeout_i[port][lane]}));
      a_parked_waits :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        parked_i[port][lane] && !held_q[port][lane] && !rescan_i |-> !reroute[port][lane]);
      a_pick_onehot :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        speculative[port][lane] |-> pick_single);
    end
  end

  for (genvar out = 0; out < NumPorts; out++) begin : g_assert_out
    for (genvar out_lane = 0; out_lane < NumLanes; out_lane++) begin : g_lane
      a_single_owner :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(holders[out][out_lane]));
      a_busy_tracks_owner :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        busy_q[out][out_lane] == (holders[out][out_lane] != '0));
      a_no_set_and_clear :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(busy_set[out][out_lane] && busy_clear[out][out_lane]));
    end
  end
`endif

  // Ownership in the one-expression form that the proofs take
`ifdef FORMAL
  for (genvar port = 0; port < NumPorts; port++) begin : g_formal_in
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      vc_mask_t held_vc;
      assign held_vc = held_vc_q[port][lane];

      always_comb begin
        if (rst_ni) begin
          f_held_vc_single : assert ((held_vc & (held_vc - 1'b1)) == '0);
          f_held_flag : assert (held_q[port][lane] == (held_vc != '0));
        end
      end
    end
  end

  for (genvar out = 0; out < NumPorts; out++) begin : g_formal_out
    for (genvar out_lane = 0; out_lane < NumLanes; out_lane++) begin : g_lane
      always_comb begin
        if (rst_ni) begin
          f_single_owner :
          assert ((holders[out][out_lane] & (holders[out][out_lane] - 1'b1)) == '0);
          f_busy_tracks_owner : assert (busy_q[out][out_lane] == (holders[out][out_lane] != '0));
        end
      end
    end
  end
`endif

endmodule
