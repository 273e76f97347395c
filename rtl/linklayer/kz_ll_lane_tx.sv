// Transmit lanes: link flit steering and training sets
//
// In the active state the chunks of the transmitter's flit go out on the lanes
// of the transmit width, all four at x4, the two lowest of the mask at x2 (the
// lower one takes chunks 0 and 2) and one lane at x1, and every other lane
// sends spare sets. The flit is taken from the transmitter's flit register at
// the first chunk of its slot, and at x2 and x1 the later chunks come from our
// own copy. Every lane output is a register, so phy_tx_o leaves the block from
// flops.
module kz_ll_lane_tx
  import kz_ll_pkg::*;
#(
  // Cfg is part of every unit's parameter list, the lanes need none of it
  /* verilator lint_off UNUSEDPARAM */
  parameter kz_ll_cfg_t Cfg    = KzLlDefaultCfg,
  /* verilator lint_on UNUSEDPARAM */
  parameter type        flit_t = kz_ll_flit_t,
  parameter type        phy_t  = kz_ll_phy_t
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  // Transmitter
  input  flit_t             flit_i,
  output logic              flit_take_o,
  output logic              flit_done_o,
  // Controller
  input  logic              flits_i,
  input  logic              sets_i,
  input  logic              down_i,
  input  kz_ll_set_fields_t set_fields_i,
  input  width_e            tx_width_i,
  input  phy_mask_t         tx_lanes_i,
  // PHY
  output phy_t              phy_tx_o
);

  localparam int unsigned ChunksPerFlit = NumPhyLanes;
  localparam int unsigned ChunkIndexWidth = $clog2(ChunksPerFlit);

  typedef logic [ChunkIndexWidth-1:0] chunk_index_t;

  // Down sets carry no state, so they are constants and the decision to go
  // down reaches the lane registers through a single mux level
  localparam kz_ll_set_fields_t DownFields = '{kind: SetDown, default: '0};

  chunk_index_t                     phase_q;
  logic                             last_chunk;
  chunk_t       [ChunksPerFlit-1:0] chunks;
  logic         [  NumPhyLanes-1:0] lane_second;
  logic         [  NumPhyLanes-1:0] lane_carries;
  chunk_index_t [  NumPhyLanes-1:0] lane_chunk;
  phy_t                             phy_d;
  phy_t                             phy_q;

  chunk_t       [ChunksPerFlit-1:1] held_q;

  // The transmitter refreshes the header of its flit register every cycle, so
  // at x2 and x1 the flit is taken at its first chunk and the later chunks come
  // from our own copy. Otherwise chunks of two versions of the header would
  // share one CRC.
  always_ff @(posedge clk_i) begin
    if (flit_take_o) begin
      held_q <= flit_i[LinkFlitWidth-1:ChunkWidth];
    end
  end

  always_comb begin
    chunks[0] = flit_i[ChunkWidth-1:0];
    for (int chunk = 1; chunk < ChunksPerFlit; chunk++) begin
      chunks[chunk] = (phase_q == '0) ? flit_i[chunk*ChunkWidth+:ChunkWidth] : held_q[chunk];
    end
  end

  // Slot phase
  always_comb begin
    unique case (tx_width_i)
      WidthX2: last_chunk = phase_q[0];
      WidthX1: last_chunk = phase_q == chunk_index_t'(ChunksPerFlit - 1);
      default: last_chunk = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (!flits_i || last_chunk) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign flit_take_o = flits_i && phase_q == '0;
  assign flit_done_o = flits_i && last_chunk;

  // Lane map
  for (genvar lane = 0; lane < NumPhyLanes; lane++) begin : g_map
    if (lane == 0) begin : g_lowest
      assign lane_second[lane] = 1'b0;
    end else begin : g_upper
      assign lane_second[lane] = |tx_lanes_i[lane-1:0];
    end

    always_comb begin
      unique case (tx_width_i)
        WidthX4: begin
          lane_carries[lane] = 1'b1;
          lane_chunk[lane]   = chunk_index_t'(lane);
        end
        WidthX2: begin
          lane_carries[lane] = tx_lanes_i[lane];
          lane_chunk[lane]   = {phase_q[0], lane_second[lane]};
        end
        WidthX1: begin
          lane_carries[lane] = tx_lanes_i[lane];
          lane_chunk[lane]   = phase_q;
        end
        default: begin
          lane_carries[lane] = 1'b0;
          lane_chunk[lane]   = '0;
        end
      endcase
    end
  end

  // Lane registers
  for (genvar lane = 0; lane < NumPhyLanes; lane++) begin : g_lane
    localparam phy_index_t LaneIndex = phy_index_t'(lane);
    localparam chunk_t DownSet = make_set(DownFields, LaneIndex);

    always_comb begin
      if (down_i) begin
        phy_d[lane].valid = 1'b1;
        phy_d[lane].data  = DownSet;
      end else if (flits_i && lane_carries[lane]) begin
        phy_d[lane].valid = 1'b1;
        phy_d[lane].data  = chunks[lane_chunk[lane]];
      end else if (sets_i) begin
        phy_d[lane].valid = 1'b1;
        phy_d[lane].data  = make_set(set_fields_i, LaneIndex);
      end else begin
        phy_d[lane].valid = 1'b0;
        phy_d[lane].data  = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_q <= '0;
    end else begin
      phy_q <= phy_d;
    end
  end

  assign phy_tx_o = phy_q;

  // Assertions
`ifndef SYNTHESIS
  a_take_only_active : assert property (@(posedge clk_i) disable iff (!rst_ni)
    flit_take_o |-> flits_i);
  a_width_matches_lanes : assert property (@(posedge clk_i) disable iff (!rst_ni)
    flits_i |-> (tx_width_i == WidthX4 && tx_lanes_i == '1)
             || (tx_width_i == WidthX2 && $countones(tx_lanes_i) == 2)
             || (tx_width_i == WidthX1 && $countones(tx_lanes_i) == 1));
  a_quiet_when_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flits_i && !sets_i && !down_i |=> phy_tx_o == '0);
  a_slot_in_width : assert property (@(posedge clk_i) disable iff (!rst_ni)
    flits_i && tx_width_i == WidthX2 |-> phase_q <= chunk_index_t'(1));
`endif

endmodule
