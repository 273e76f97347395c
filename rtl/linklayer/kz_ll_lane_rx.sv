// Receive lanes: flit reassembly, training set check and lane test
//
// Each lane checks its chunk as a training set every cycle, and the result and
// the decoded fields are registered for the controller. In the active state the
// flit is put together from the lanes of the receive width. At x4 it comes
// straight from the PHY inputs, at x2 and x1 the earlier chunks of a slot come
// from hold registers. The chunk boundary follows the last good set on the
// first lane in use until the first good link flit has arrived. During a test
// phase every lane runs its own test window.
module kz_ll_lane_rx
  import kz_ll_pkg::*;
#(
  // Cfg is part of every unit's parameter list, the lanes need none of it
  /* verilator lint_off UNUSEDPARAM */
  parameter kz_ll_cfg_t Cfg    = KzLlDefaultCfg,
  /* verilator lint_on UNUSEDPARAM */
  parameter type        flit_t = kz_ll_flit_t,
  parameter type        phy_t  = kz_ll_phy_t
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  // PHY
  input  phy_t                                      phy_rx_i,
  input  phy_mask_t                                 phy_lane_ok_i,
  // Receiver
  output flit_t                                     flit_o,
  output logic                                      flit_valid_o,
  // Controller
  input  logic                                      active_i,
  input  logic                                      realign_i,
  input  width_e                                    rx_width_i,
  input  phy_mask_t                                 rx_lanes_i,
  input  logic                                      testing_i,
  input  logic                                      retrain_i,
  input  logic              [    TestTimeWidth-1:0] test_time_i,
  input  logic              [PhaseTimeoutWidth-1:0] phase_timeout_i,
  output phy_mask_t                                 lane_ok_o,
  output phy_mask_t                                 lane_valid_o,
  output phy_mask_t                                 set_good_o,
  output kz_ll_set_fields_t [      NumPhyLanes-1:0] set_fields_o,
  output phy_mask_t                                 lane_passed_o,
  output logic                                      test_done_o
);

  localparam int unsigned ChunkIndexWidth = $clog2(NumPhyLanes);
  localparam int unsigned HeldChunks = NumPhyLanes - 1;

  typedef logic [ChunkIndexWidth-1:0] chunk_index_t;
  typedef logic [TestTimeWidth-1:0] window_count_t;
  typedef logic [PhaseTimeoutWidth-1:0] phase_count_t;

  typedef enum logic [1:0] {
    LaneUndecided = 2'd0,
    LaneOpen      = 2'd1,
    LanePassed    = 2'd2,
    LaneFailed    = 2'd3
  } lane_test_e;

  // Per-lane check
  chunk_t            [NumPhyLanes-1:0] lane_chunk;
  phy_mask_t                           lane_valid;
  phy_mask_t                           set_now;
  phy_mask_t                           lane_ok_q;
  phy_mask_t                           lane_valid_q;
  phy_mask_t                           set_good_q;
  kz_ll_set_fields_t [NumPhyLanes-1:0] set_fields_q;

  for (genvar lane = 0; lane < NumPhyLanes; lane++) begin : g_check
    // Lane, marker and check are read through set_is_good
    /* verilator lint_off UNUSEDSIGNAL */
    kz_ll_set_t set;
    /* verilator lint_on UNUSEDSIGNAL */

    assign lane_chunk[lane] = phy_rx_i[lane].data;
    assign lane_valid[lane] = phy_rx_i[lane].valid;
    assign set = kz_ll_set_t'(lane_chunk[lane]);
    assign set_now[lane] = set_is_good(
        lane_chunk[lane], phy_index_t'(lane)
    ) && lane_valid[lane] && phy_lane_ok_i[lane];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        set_fields_q[lane] <= '0;
      end else begin
        set_fields_q[lane].kind       <= set.kind;
        set_fields_q[lane].retrain    <= set.retrain;
        set_fields_q[lane].flag       <= set.flag;
        set_fields_q[lane].ready      <= set.ready;
        set_fields_q[lane].expect_seq <= set.expect_seq;
        set_fields_q[lane].good       <= set.good;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_ok_q    <= '0;
      lane_valid_q <= '0;
      set_good_q   <= '0;
    end else begin
      lane_ok_q    <= phy_lane_ok_i;
      lane_valid_q <= lane_valid;
      set_good_q   <= set_now;
    end
  end

  assign lane_ok_o    = lane_ok_q;
  assign lane_valid_o = lane_valid_q;
  assign set_good_o   = set_good_q;
  assign set_fields_o = set_fields_q;

  // First and second lane in use
  phy_mask_t first_lane;
  phy_mask_t upper_lanes;
  phy_mask_t second_lane;
  chunk_t    first_chunk;
  chunk_t    second_chunk;
  logic      first_valid;
  logic      second_valid;
  logic      first_set;

  assign first_lane  = rx_lanes_i & (~rx_lanes_i + 1'b1);
  assign upper_lanes = rx_lanes_i & ~first_lane;
  assign second_lane = upper_lanes & (~upper_lanes + 1'b1);

  always_comb begin
    first_chunk  = '0;
    second_chunk = '0;
    for (int lane = 0; lane < NumPhyLanes; lane++) begin
      first_chunk |= first_lane[lane] ? lane_chunk[lane] : '0;
      second_chunk |= second_lane[lane] ? lane_chunk[lane] : '0;
    end
  end

  assign first_valid  = |(first_lane & lane_valid);
  assign second_valid = |(second_lane & lane_valid);
  assign first_set    = |(first_lane & set_now);

  // Chunk boundary
  chunk_index_t phase_q;
  logic         last_chunk;

  always_comb begin
    unique case (rx_width_i)
      WidthX2: last_chunk = phase_q[0];
      WidthX1: last_chunk = phase_q == chunk_index_t'(NumPhyLanes - 1);
      default: last_chunk = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if ((first_set && realign_i) || last_chunk) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // Earlier chunks of a slot
  chunk_t [HeldChunks-1:0] held_q;
  logic                    held_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_valid_q <= 1'b0;
    end else begin
      if (rx_width_i == WidthX2 && !phase_q[0]) begin
        held_q[0] <= first_chunk;
        held_q[1] <= second_chunk;
      end else if (rx_width_i == WidthX1 && !last_chunk) begin
        held_q[phase_q] <= first_chunk;
      end
      if (phase_q == '0) begin
        held_valid_q <= first_valid && (rx_width_i != WidthX2 || second_valid);
      end else begin
        held_valid_q <= held_valid_q && first_valid;
      end
    end
  end

  // Reassembly, at x4 one mux level from the PHY inputs
  chunk_t [NumPhyLanes-1:0] chunks;
  logic                     chunks_valid;

  always_comb begin
    if (rx_width_i == WidthX4) begin
      chunks       = lane_chunk;
      chunks_valid = &lane_valid;
    end else begin
      chunks[0]    = held_q[0];
      chunks[1]    = held_q[1];
      chunks[2]    = (rx_width_i == WidthX2) ? first_chunk : held_q[2];
      chunks[3]    = (rx_width_i == WidthX2) ? second_chunk : first_chunk;
      chunks_valid = held_valid_q && first_valid && (rx_width_i != WidthX2 || second_valid);
    end
  end

  assign flit_o       = flit_t'(chunks);
  assign flit_valid_o = active_i && last_chunk && chunks_valid && !first_set;

  // Lane test
  phase_count_t                   phase_count_q;
  logic                           phase_timeout;
  lane_test_e   [NumPhyLanes-1:0] test_q;
  phy_mask_t                      decided;
  logic                           any_passed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_count_q <= '0;
    end else if (!testing_i) begin
      phase_count_q <= '0;
    end else if (!phase_timeout) begin
      phase_count_q <= phase_count_q + 1'b1;
    end
  end

  assign phase_timeout = phase_count_q >= phase_timeout_i;

  for (genvar lane = 0; lane < NumPhyLanes; lane++) begin : g_test
    window_count_t count_q;
    logic          window_good;
    logic          window_full;

    // In a retrain only sets with the retrain bit count. The partner's last
    // config sets of a first training can still arrive when a retrain begins
    // right after the link came up, and would open a window that its link
    // flits then fail.
    assign window_good = set_good_q[lane]
        && (set_fields_q[lane].kind == SetTest || set_fields_q[lane].kind == SetConfig)
        && (set_fields_q[lane].retrain || !retrain_i);
    assign window_full = count_q + 1'b1 >= test_time_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        test_q[lane] <= LaneUndecided;
        count_q      <= '0;
      end else if (!testing_i) begin
        test_q[lane] <= LaneUndecided;
        count_q      <= '0;
      end else begin
        unique case (test_q[lane])
          LaneUndecided: begin
            if (window_good) begin
              test_q[lane] <= LaneOpen;
              count_q      <= window_count_t'(1);
            end else if (phase_timeout || !lane_ok_q[lane] || any_passed) begin
              test_q[lane] <= LaneFailed;
            end
          end
          LaneOpen: begin
            if (!window_good) begin
              test_q[lane] <= LaneFailed;
            end else if (window_full) begin
              test_q[lane] <= LanePassed;
            end else begin
              count_q <= count_q + 1'b1;
            end
          end
          default: ;
        endcase
      end
    end

    assign decided[lane]       = test_q[lane] == LanePassed || test_q[lane] == LaneFailed;
    assign lane_passed_o[lane] = test_q[lane] == LanePassed;
  end

  // The partner starts its sets on every lane in the same cycle, so a lane
  // whose window is still shut when another lane passes is dead. Failing it
  // then, rather than at the phase timeout, keeps a lane death short.
  assign any_passed  = |lane_passed_o;
  assign test_done_o = &decided;

  // Assertions
`ifndef SYNTHESIS
  a_valid_only_active : assert property (@(posedge clk_i) disable iff (!rst_ni)
    flit_valid_o |-> active_i);
  a_width_matches_lanes : assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_i |-> (rx_width_i == WidthX4 && rx_lanes_i == '1)
              || (rx_width_i == WidthX2 && $countones(rx_lanes_i) == 2)
              || (rx_width_i == WidthX1 && $countones(rx_lanes_i) == 1));
  a_good_set_is_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (set_good_o & ~(lane_valid_o & lane_ok_o)) == '0);
  a_decided_holds : assert property (@(posedge clk_i) disable iff (!rst_ni)
    testing_i && test_done_o |=> !testing_i || test_done_o);
  for (genvar lane = 0; lane < NumPhyLanes; lane++) begin : g_test_check
    a_window_fails_on_bad : assert property (@(posedge clk_i) disable iff (!rst_ni)
      testing_i && test_q[lane] == LaneOpen && !g_test[lane].window_good
      |=> !testing_i || test_q[lane] == LaneFailed);
  end
`endif

endmodule
