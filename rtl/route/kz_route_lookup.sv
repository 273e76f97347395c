// Shared table lookup for the seven input ports
//
// In the first cycle each request picks its bank (the current bank for detour
// and recovery, the bank it is bound to for escape and control), and one
// round-robin arbiter per bank grants one port and drives the RAM address. In
// the second cycle the entry read for each bank is combined with the live links,
// the phase and the dead-node bit into a route for the granted port. Requests
// with no bank to read are granted at once and answered with a fixed route.
module kz_route_lookup
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg = KzDefaultCfg,
  localparam int unsigned WordWidth = 2 * entry_width(Cfg),
  localparam int unsigned WordAddrWidth = TableIndexWidth - 1
) (
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  // The port list is shared with the route compute, but no lookup decision
  // depends on the node configuration.
  /* verilator lint_off UNUSEDSIGNAL */
  input  kz_node_cfg_t                                     node_cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  kz_bank_t       [NumBanks-1:0]                    bank_i,
  input  logic           [NumBanks-1:0]                    bank_busy_i,
  input  net_mask_t                                        link_live_i,
  input  kz_lookup_req_t [NumPorts-1:0]                    req_i,
  output logic           [NumPorts-1:0]                    gnt_o,
  output kz_lookup_rsp_t [NumPorts-1:0]                    rsp_o,
  output logic           [NumBanks-1:0]                    ram_en_o,
  output logic           [NumBanks-1:0][WordAddrWidth-1:0] ram_addr_o,
  input  logic           [NumBanks-1:0][    WordWidth-1:0] ram_rdata_i,
  output node_t          [NumBanks-1:0]                    dead_addr_o,
  input  logic           [NumBanks-1:0]                    dead_i
);

  localparam int unsigned EntryWidth = entry_width(Cfg);
  localparam int unsigned PortIdxWidth = $clog2(NumPorts);

  // Request held between the RAM read and the response
  typedef struct packed {
    logic         valid;
    port_mask_t   port;
    lookup_kind_e kind;
    lane_e        lane;
    logic         phase;
    node_t        dest;
    epoch_t       epoch;
  } read_t;

  // Request answered without a RAM read
  typedef struct packed {
    logic         valid;
    lookup_kind_e kind;
    lane_e        lane;
  } direct_t;

  // Bank states
  logic [NumBanks-1:0] bank_current;
  logic has_current;
  logic current_bank;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_state
    assign bank_current[b] = bank_i[b].state == BankCurrent;
  end

  assign has_current  = |bank_current;
  assign current_bank = bank_current[1];

  // Bank choice per request
  logic [NumPorts-1:0] use_ram;
  logic [NumPorts-1:0] port_bank;
  logic [NumBanks-1:0][NumPorts-1:0] bank_req;
  logic [NumPorts-1:0] direct_req;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_req
    // The bound bank stays live while the head is counted in it, so its state is
    // not checked here
    always_comb begin
      if (req_i[p].kind == LookupEscape) begin
        use_ram[p]   = req_i[p].bound;
        port_bank[p] = req_i[p].bank;
      end else begin
        use_ram[p]   = has_current;
        port_bank[p] = current_bank;
      end
    end

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank_req
      assign bank_req[b][p] = req_i[p].valid && use_ram[p] && (port_bank[p] == 1'(b))
          && !bank_busy_i[b];
    end

    assign direct_req[p] = req_i[p].valid && !use_ram[p];
  end

  // Arbitration and RAM read, one grant per bank
  logic [NumBanks-1:0][NumPorts-1:0] bank_gnt;
  // The one-hot grant selects the request, so the index is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumBanks-1:0][PortIdxWidth-1:0] bank_gnt_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  kz_lookup_req_t [NumBanks-1:0] winner;
  read_t [NumBanks-1:0] read_d;
  read_t [NumBanks-1:0] read_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_arb
    kz_rr_arbiter #(
      .NumReq(NumPorts)
    ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (bank_req[b]),
      .update_i (1'b1),
      .gnt_o    (bank_gnt[b]),
      .gnt_idx_o(bank_gnt_idx[b]),
      .valid_o  (ram_en_o[b])
    );

    // Request of the winner, the address goes straight to the macro
    always_comb begin
      winner[b] = '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        winner[b] |= {$bits(kz_lookup_req_t) {bank_gnt[b][p]}} & req_i[p];
      end
    end

    assign ram_addr_o[b] = winner[b].dest[NodeWidth-1:1];

    always_comb begin
      read_d[b].valid = ram_en_o[b];
      read_d[b].port  = bank_gnt[b];
      read_d[b].kind  = winner[b].kind;
      read_d[b].lane  = winner[b].lane;
      read_d[b].phase = winner[b].phase;
      read_d[b].dest  = winner[b].dest;
      read_d[b].epoch = bank_i[b].epoch;
    end
  end

  always_comb begin
    gnt_o = direct_req;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      gnt_o |= bank_gnt[b];
    end
  end

  // Pipeline registers
  direct_t [NumPorts-1:0] direct_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= '0;
      direct_q <= '0;
    end else begin
      read_q <= read_d;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        direct_q[p].valid <= direct_req[p];
        direct_q[p].kind  <= req_i[p].kind;
        direct_q[p].lane  <= req_i[p].lane;
      end
    end
  end

  // Entry decode and route per bank
  kz_route_t [NumBanks-1:0] bank_route;
  logic      [NumBanks-1:0] bank_parked;

  for (genvar b = 0; b < NumBanks; b++) begin : g_route
    logic [EntryWidth-1:0] entry;
    net_mask_t detour_mask;
    net_mask_t up_mask;
    net_mask_t down_mask;
    net_mask_t legal;
    logic escape_phase;

    assign dead_addr_o[b] = read_q[b].dest;

    assign entry = read_q[b].dest[0] ? ram_rdata_i[b][WordWidth-1:EntryWidth]
                                     : ram_rdata_i[b][EntryWidth-1:0];
    assign down_mask = entry[NumNetPorts-1:0];
    assign up_mask = entry[2*NumNetPorts-1:NumNetPorts];

    if (Cfg.DetourTable) begin : g_detour
      assign detour_mask = entry[3*NumNetPorts-1:2*NumNetPorts];
    end else begin : g_no_detour
      assign detour_mask = '0;
    end

    // Recovery starts in the up phase
    assign escape_phase = (read_q[b].kind == LookupEscape) && read_q[b].phase;
    assign legal = (escape_phase ? down_mask : (up_mask | down_mask)) & link_live_i;

    // A detour keeps its whole set, because the allocator picks only live
    // outputs. With no live port in it the head is parked, so that it leaves
    // when one comes back and is routed again after a commit.
    assign bank_parked[b] = (read_q[b].kind == LookupDetour) && !dead_i[b] &&
        ((detour_mask & link_live_i) == '0);

    always_comb begin
      bank_route[b] = '0;
      bank_route[b].bank = 1'(b);
      bank_route[b].epoch = read_q[b].epoch;

      case (read_q[b].kind)
        // Both are counted in the bank read, whatever the outcome
        LookupEscape, LookupRecover: begin
          bank_route[b].lane  = (read_q[b].kind == LookupEscape) ? read_q[b].lane : LaneEscape;
          bank_route[b].stamp = 1'b1;
          bank_route[b].bound = 1'b1;
          if (dead_i[b]) begin
            bank_route[b].discard = 1'b1;
          end else if (legal == '0) begin
            bank_route[b].eject = 1'b1;
            bank_route[b].eject_cause = EjectLostPath;
            bank_route[b].to_local = 1'b1;
            bank_route[b].ports[PortLocal] = 1'b1;
          end else begin
            bank_route[b].ports = {legal, 1'b0};
            bank_route[b].down  = {legal & down_mask, 1'b0};
          end
        end
        default: begin
          bank_route[b].lane = LaneAdaptive;
          if (dead_i[b]) begin
            bank_route[b].discard = 1'b1;
          end else begin
            bank_route[b].ports = {detour_mask, 1'b0};
          end
        end
      endcase
    end
  end

  // Responses
  for (genvar p = 0; p < NumPorts; p++) begin : g_rsp
    kz_route_t direct_route;

    // An unbound escape head and a recovery with no current bank lose their
    // path. A detour with no current bank gets no ports and is parked.
    always_comb begin
      direct_route = '0;
      if (direct_q[p].kind == LookupEscape || direct_q[p].kind == LookupRecover) begin
        direct_route.lane = (direct_q[p].kind == LookupEscape) ? direct_q[p].lane : LaneEscape;
        direct_route.eject = 1'b1;
        direct_route.eject_cause = EjectLostPath;
        direct_route.to_local = 1'b1;
        direct_route.ports[PortLocal] = 1'b1;
      end else begin
        direct_route.lane = LaneAdaptive;
      end
    end

    always_comb begin
      rsp_o[p] = '0;
      if (direct_q[p].valid) begin
        rsp_o[p].valid  = 1'b1;
        rsp_o[p].lane   = direct_q[p].lane;
        rsp_o[p].parked = direct_q[p].kind == LookupDetour;
        rsp_o[p].route  = direct_route;
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (read_q[b].valid && read_q[b].port[p]) begin
          rsp_o[p].valid  = 1'b1;
          rsp_o[p].lane   = read_q[b].lane;
          rsp_o[p].parked = bank_parked[b];
          rsp_o[p].route  = bank_route[b];
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_assert
    a_read_live_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_en_o[b] |-> bank_i[b].state != BankFree);
    a_read_not_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ram_en_o[b] |-> !bank_busy_i[b]);
    a_one_grant_per_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_gnt[b]));
    a_winner_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ram_en_o[b] |-> winner[b].valid);
    a_escape_reads_its_epoch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_en_o[b] && winner[b].kind == LookupEscape |-> winner[b].epoch == bank_i[b].epoch);
    a_escape_reads_bound_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_en_o[b] && winner[b].kind == LookupEscape |-> winner[b].bound && winner[b].bank == 1'(b));
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_assert
    kz_lookup_rsp_t response;
    logic [NumBanks:0] grant_sources;
    logic granted_q;
    logic escape_q;
    lane_e lane_q;
    epoch_t epoch_q;
    logic bound_q;
    logic bank_q;

    assign response = rsp_o[p];
    assign grant_sources = {direct_req[p], bank_gnt[1][p], bank_gnt[0][p]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        granted_q <= 1'b0;
        escape_q <= 1'b0;
        lane_q <= LaneAdaptive;
        epoch_q <= '0;
        bound_q <= 1'b0;
        bank_q <= 1'b0;
      end else begin
        granted_q <= gnt_o[p];
        escape_q <= req_i[p].kind == LookupEscape;
        lane_q <= req_i[p].lane;
        epoch_q <= req_i[p].epoch;
        bound_q <= req_i[p].bound;
        bank_q <= req_i[p].bank;
      end
    end

    a_kind_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i[p].valid |-> req_i[p].kind inside {LookupDetour, LookupEscape, LookupRecover});
    a_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o[p] |-> req_i[p].valid);
    a_one_grant_per_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_sources));
    a_rsp_iff_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) response.valid == granted_q);
    a_rsp_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      response.valid |-> response.lane == lane_q);
    a_escape_epoch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      response.valid && escape_q && response.route.stamp |-> response.route.epoch == epoch_q);
    a_escape_bound_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      response.valid && escape_q && bound_q |-> response.route.bound && response.route.bank == bank_q);
    a_eject_has_cause :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      response.valid |-> response.route.eject == (response.route.eject_cause != EjectNone));
    a_stamp_is_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      response.valid |-> response.route.stamp == response.route.bound);
    a_parked_is_adaptive :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      response.valid && response.parked |-> response.route.lane == LaneAdaptive &&
        !response.route.stamp && !response.route.discard);
  end
`endif

endmodule
