// Escape lookups with the bank controller: a watched head bound to a bank reads
// only that bank, with the epoch it was bound by
module lookup_formal
  import kz_pkg::*;
  import kz_reconfig_narrow_pkg::*;
#(
  localparam kz_cfg_t Cfg = NarrowCfg,
  localparam int unsigned WordWidth = 2 * entry_width(Cfg),
  localparam int unsigned WordAddrWidth = TableIndexWidth - 1,
  localparam int unsigned NumCounted = 2
) (
  input logic                                               clk_i,
  input logic                                               rst_ni,
  input logic                                               enable_i,
  input kz_resident_delta_t [NumCounted-1:0]                delta_i,
  input kz_cfg_req_t                                        cfg_req_i,
  input logic               [NumBanks-1:0][WordWidth-1:0]   cfg_rdata_i,
  input logic               [BitmapWordWidth-1:0]           bitmap_rdata_i,
  input logic                                               window_start_i,
  input kz_node_cfg_t                                       node_cfg_i,
  input logic               [NumBanks-1:0]                  bank_busy_i,
  input net_mask_t                                          link_live_i,
  input kz_lookup_req_t     [NumPorts-1:0]                  req_i,
  input logic               [NumBanks-1:0][WordWidth-1:0]   lookup_rdata_i,
  input logic               [NumBanks-1:0]                  dead_i,
  input logic                                               bind_i,
  input epoch_t                                             bind_epoch_i,
  input logic                                               leave_i
);

  // Bank controller, two ports counting
  kz_cfg_rsp_t cfg_rsp;
  kz_bank_t [NumBanks-1:0] bank;
  kz_drain_status_t [NumBanks-1:0] drain;

  kz_reconfig_env #(
    .NumCounted(NumCounted)
  ) u_env (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable_i      (enable_i),
    .delta_i       (delta_i),
    .cfg_req_i     (cfg_req_i),
    .cfg_rsp_o     (cfg_rsp),
    .bank_o        (bank),
    .drain_o       (drain),
    .ram_en_o      (),
    .ram_we_o      (),
    .ram_addr_o    (),
    .ram_wdata_o   (),
    .ram_rdata_i   (cfg_rdata_i),
    .bitmap_rdata_i(bitmap_rdata_i),
    .window_start_i(window_start_i)
  );

  // Lookup pipeline on the controller's banks
  logic [NumPorts-1:0] gnt;
  kz_lookup_rsp_t [NumPorts-1:0] rsp;
  logic [NumBanks-1:0] ram_en;
  logic [NumBanks-1:0][WordAddrWidth-1:0] ram_addr;
  node_t [NumBanks-1:0] dead_addr;

  kz_route_lookup #(
    .Cfg(Cfg)
  ) u_lookup (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .node_cfg_i (node_cfg_i),
    .bank_i     (bank),
    .bank_busy_i(bank_busy_i),
    .link_live_i(link_live_i),
    .req_i      (req_i),
    .gnt_o      (gnt),
    .rsp_o      (rsp),
    .ram_en_o   (ram_en),
    .ram_addr_o (ram_addr),
    .ram_rdata_i(lookup_rdata_i),
    .dead_addr_o(dead_addr),
    .dead_i     (dead_i)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Watched head on a free constant port. It is bound to the live bank of its
  // epoch and counted into it in the same cycle, and it stays counted until it
  // leaves. While bound, its escape lookups name that bank and epoch.
  logic [PortWidth-1:0] watch_port;
  logic held_q;
  logic held_bank_q;
  epoch_t held_epoch_q;
  logic [NumBanks-1:0] epoch_match;
  logic bind_bank;
  logic binding;
  logic watch_escape;

  always_ff @(posedge clk_i) watch_port <= watch_port;

  logic [NumBanks-1:0][ResidentWidth:0] bank_inc;
  logic [NumBanks-1:0][ResidentWidth:0] bank_after;

  for (genvar b = 0; b < NumBanks; b++) begin : g_match
    assign epoch_match[b] = bank[b].state != BankFree && bank[b].epoch == bind_epoch_i;
    assign bank_inc[b] = u_env.u_checker.g_bank[b].inc_total;
    assign bank_after[b] = u_env.u_checker.g_bank[b].count_q +
        u_env.u_checker.g_bank[b].inc_total - u_env.u_checker.g_bank[b].dec_total;
  end

  assign bind_bank = epoch_match[1];
  assign binding = !held_q && bind_i && epoch_match != '0;
  assign watch_escape = req_i[watch_port].valid && req_i[watch_port].kind == LookupEscape;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_bank_q <= 1'b0;
      held_epoch_q <= '0;
    end else if (binding) begin
      held_q <= 1'b1;
      held_bank_q <= bind_bank;
      held_epoch_q <= bind_epoch_i;
    end else if (held_q && leave_i) begin
      held_q <= 1'b0;
    end
  end

  always_comb begin
    assume (int'(watch_port) < int'(NumPorts));
    if (rst_ni) begin
      if (binding) begin
        assume (bank_inc[bind_bank] != '0 && bank_after[bind_bank] != '0);
      end
      if (held_q && !leave_i) begin
        assume (bank_after[held_bank_q] != '0);
        if (watch_escape) begin
          assume (req_i[watch_port].bound && req_i[watch_port].bank == held_bank_q
              && req_i[watch_port].epoch == held_epoch_q);
        end
      end
    end
  end

  // Properties
  logic granted_q;
  logic granted_bank_q;
  epoch_t granted_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= 1'b0;
      granted_bank_q <= 1'b0;
      granted_epoch_q <= '0;
    end else begin
      granted_q <= held_q && !leave_i && watch_escape && gnt[watch_port];
      granted_bank_q <= held_bank_q;
      granted_epoch_q <= held_epoch_q;
    end
  end

  a_bound_bank_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !held_q || (bank[held_bank_q].state != BankFree && bank[held_bank_q].epoch == held_epoch_q));
  a_read_bound_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(held_q && !leave_i && watch_escape && gnt[watch_port])
      || (u_lookup.bank_gnt[held_bank_q][watch_port] && ram_en[held_bank_q]
          && bank[held_bank_q].epoch == held_epoch_q));
  a_answer_bound_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !granted_q || (rsp[watch_port].valid && rsp[watch_port].route.bound
      && rsp[watch_port].route.bank == granted_bank_q
      && rsp[watch_port].route.epoch == granted_epoch_q));

  // Induction invariants, as in the controller proof
  localparam logic [Cfg.BankEventBits:0] Wrap = 1'b1 << Cfg.BankEventBits;

  for (genvar b = 0; b < NumBanks; b++) begin : g_invariant
    logic [Cfg.BankEventBits-1:0] moves;

    assign moves = Cfg.BankEventBits'(drain[b].events - u_env.u_checker.g_bank[b].first_events_q);

    h_inc_stage :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_env.u_ctrl.inc_sum_q[b] == ResidentWidth'(u_env.u_checker.g_bank[b].prev_inc_q));
    h_dec_stage :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_env.u_ctrl.dec_sum_q[b] == ResidentWidth'(u_env.u_checker.g_bank[b].prev_dec_q));
    h_moved_stage :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_env.u_ctrl.moved_q[b] == u_env.u_checker.g_bank[b].prev_moved_q);
    h_moved_sum :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_env.u_checker.g_bank[b].prev_moved_q == (u_env.u_checker.g_bank[b].prev_inc_q != '0 ||
        u_env.u_checker.g_bank[b].prev_dec_q != '0));
    h_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_env.u_checker.g_bank[b].count_q == u_env.u_checker.g_bank[b].view_q
        + u_env.u_checker.g_bank[b].prev_inc_q - u_env.u_checker.g_bank[b].prev_dec_q);
    h_view_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_env.u_checker.g_bank[b].view_q <= 9'd255 && u_env.u_checker.g_bank[b].count_q <= 9'd255);
    h_window_moves :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_env.u_checker.g_bank[b].window_q || u_env.u_checker.g_bank[b].distance_q == Wrap
        || (u_env.u_checker.g_bank[b].changed_q ? moves != '0
            && (Cfg.BankEventBits + 1)'(moves) <= u_env.u_checker.g_bank[b].distance_q : moves == '0));
    h_window_distance :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_env.u_checker.g_bank[b].window_q || (u_env.u_checker.g_bank[b].distance_q != '0
        && u_env.u_checker.g_bank[b].distance_q <= Wrap));
    h_held_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(held_q && held_bank_q == 1'(b)) || u_env.u_checker.g_bank[b].count_q != '0);
  end

endmodule
