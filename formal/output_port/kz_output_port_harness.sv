// Proof harness of one network output port, driven and checked at its ports
//
// The far end is a model of the three receiving lanes: flits sent fill its
// buffer, it frees slots at will, and it returns one credit per freed slot. A
// drop loses the credits on the way and zeroes ours, and when the link comes
// back the far end first advertises its free slots. The held-head proof runs
// against a looser far end that only keeps to the credit total.
module kz_output_port_harness
  import kz_pkg::*;
#(
  parameter int unsigned AdaptiveDepth = 4,
  parameter int unsigned EscapeDepth   = 3,
  parameter int unsigned ControlDepth  = 1,
  parameter bit          CheckCredit   = 1'b1,
  parameter bit          CheckHeld     = 1'b1
) (
  input logic                         clk_i,
  // Free stimulus
  input logic                         rx_live_i,
  input logic                         tx_live_i,
  input logic          [NumLanes-1:0] take_i,
  input logic          [NumLanes-1:0] free_i,
  input logic          [NumLanes-1:0] return_i,
  input logic                         drain_flit_i,
  input lane_e                        drain_lane_i,
  input logic                         head_i,
  input logic                         tail_i,
  input logic                         poison_i,
  input logic                         bound_i,
  input logic                         bank_i,
  input kz_xbar_sel_t                 sel_fields_i
);

  localparam kz_cfg_t Cfg = '{
      AdaptiveDepth: AdaptiveDepth,
      EscapeDepth: EscapeDepth,
      ControlDepth: ControlDepth,
      EgressAdaptiveDepth: KzDefaultCfg.EgressAdaptiveDepth,
      EgressEscapeDepth: KzDefaultCfg.EgressEscapeDepth,
      LinkHoldCycles: KzDefaultCfg.LinkHoldCycles,
      LinkSettleCycles: KzDefaultCfg.LinkSettleCycles,
      MailboxDepth: KzDefaultCfg.MailboxDepth,
      EventDepth: KzDefaultCfg.EventDepth,
      BankEventBits: KzDefaultCfg.BankEventBits,
      DetourTable: KzDefaultCfg.DetourTable,
      ControlRelay: KzDefaultCfg.ControlRelay
  };

  localparam int unsigned NumHeld = EscapeDepth + ControlDepth;
  localparam int unsigned ModelWidth = 4;

  typedef logic [ModelWidth-1:0] model_t;

  localparam model_t [NumLanes-1:0] LaneDepth = {
    model_t'(ControlDepth), model_t'(EscapeDepth), model_t'(AdaptiveDepth)
  };

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Crossbar side. A taken credit brings its flit through the switch in the
  // next cycle, and a drained flit crosses without one.
  kz_flit_t           flit_in;
  kz_xbar_sel_t       sel;
  kz_flit_t           flit_out;
  kz_credit_t         credit_in;
  kz_credit_state_t   credit_state;
  kz_resident_delta_t count_delta;
  kz_out_events_t     events;
  logic               taken_q;
  lane_e              taken_lane_q;
  lane_e              take_lane;

  always_comb begin
    take_lane = LaneAdaptive;
    if (take_i[LaneEscape]) take_lane = LaneEscape;
    if (take_i[LaneControl]) take_lane = LaneControl;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q      <= 1'b0;
      taken_lane_q <= LaneAdaptive;
    end else begin
      taken_q      <= take_i != '0;
      taken_lane_q <= take_lane;
    end
  end

  always_comb begin
    sel             = sel_fields_i;
    sel.valid       = taken_q || drain_flit_i;
    sel.drain       = !taken_q && drain_flit_i;
    sel.lane        = taken_q ? taken_lane_q : drain_lane_i;
    sel.bound       = bound_i;
    sel.bank        = bank_i;
    flit_in         = '0;
    flit_in.valid   = sel.valid;
    flit_in.lane    = sel.lane;
    flit_in.head    = head_i;
    flit_in.tail    = tail_i;
    flit_in.poison  = poison_i;
    credit_in.credit = return_i;
  end

  kz_output_port #(
    .Cfg      (Cfg),
    .PortIndex(PortXPlus)
  ) u_port (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flit_i        (flit_in),
    .sel_i         (sel),
    .flit_o        (flit_out),
    .credit_i      (credit_in),
    .rx_live_i     (rx_live_i),
    .tx_live_i     (tx_live_i),
    .credit_take_i (take_i),
    .credit_state_o(credit_state),
    .count_o       (count_delta),
    .events_o      (events)
  );

  // Far end: flits held, credits still owed, and the link state it last saw
  model_t [NumLanes-1:0] far_used_q;
  model_t [NumLanes-1:0] far_owed_q;
  logic                  rx_live_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      far_used_q <= '0;
      far_owed_q <= '0;
      rx_live_q  <= 1'b0;
    end else begin
      rx_live_q <= rx_live_i;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        logic arrives;
        logic frees;
        arrives = flit_out.valid && flit_out.lane == lane_e'(lane);
        frees = free_i[lane] && far_used_q[lane] != '0;
        far_used_q[lane] <= far_used_q[lane] + model_t'(arrives) - model_t'(frees);
        if (!rx_live_i) begin
          far_owed_q[lane] <= '0;
        end else if (!rx_live_q) begin
          far_owed_q[lane] <= LaneDepth[lane] - far_used_q[lane] + model_t'(frees);
        end else begin
          far_owed_q[lane] <= far_owed_q[lane] + model_t'(frees) - model_t'(return_i[lane]);
        end
      end
    end
  end

  // A plainer far end for the held heads: since the link came up it returns
  // at most its whole lane and one credit for every flit sent after
  model_t [NumLanes-1:0] returnable_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      returnable_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        logic sent;
        sent = flit_in.valid && !sel.drain && flit_in.lane == lane_e'(lane) && tx_live_i;
        if (!rx_live_i) begin
          returnable_q[lane] <= '0;
        end else if (!rx_live_q) begin
          returnable_q[lane] <= LaneDepth[lane] + model_t'(sent);
        end else begin
          returnable_q[lane] <= returnable_q[lane] + model_t'(sent) - model_t'(return_i[lane]);
        end
      end
    end
  end

  // Stimulus rules: the sender sends within its link state, the allocator takes
  // one credit at most and only one it holds, and the far end returns only what
  // it owes while the link is up
  always_comb begin
    if (rst_ni) begin
      assume (!tx_live_i || rx_live_i);
      assume (32'(take_i[0]) + 32'(take_i[1]) + 32'(take_i[2]) <= 1);
      assume (!drain_flit_i || drain_lane_i != lane_e'(2'd3));
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        assume (!take_i[lane] || (tx_live_i && credit_state.count[lane] != '0));
        assume (!return_i[lane] || (rx_live_i && rx_live_q &&
                (CheckCredit ? far_owed_q[lane] != '0 : returnable_q[lane] != '0)));
      end
    end
  end

  // Credits: within the depth, never wrapped below zero, zero after a drop, and
  // never more than the room the far end really has
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_credit
    model_t count;
    model_t in_transit;

    assign count = model_t'(credit_state.count[lane]);
    assign in_transit = model_t'(flit_in.valid && !sel.drain && flit_in.lane == lane_e'(lane)) +
        model_t'(flit_out.valid && flit_out.lane == lane_e'(lane));

    always_comb begin
      if (rst_ni && CheckCredit) begin
        a_count_in_depth : assert (count <= LaneDepth[lane]);
        a_count_zero_after_drop : assert (rx_live_q || count == '0);
        a_count_within_room : assert (!rx_live_q ||
            count + far_owed_q[lane] + far_used_q[lane] + in_transit <= LaneDepth[lane]);
      end
    end
  end

  // Held heads, summed from the port's count changes
  model_t [NumBanks-1:0] held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        held_q[bank] <= held_q[bank] + model_t'(count_delta.inc[bank]) -
            model_t'(count_delta.dec[bank]);
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_held
    always_comb begin
      if (rst_ni && CheckHeld) begin
        a_held_not_negative : assert (model_t'(count_delta.dec[bank]) <=
            held_q[bank] + model_t'(count_delta.inc[bank]));
        a_held_bounded : assert (held_q[bank] <= model_t'(NumHeld));
        a_held_zero_after_drop : assert (rx_live_q || held_q[bank] == '0);
      end
    end
  end

endmodule
