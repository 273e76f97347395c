// Reconfiguration controller proof harness, with a 4-bit bank event counter
module reconfig_formal
  import kz_pkg::*;
  import kz_reconfig_narrow_pkg::*;
#(
  localparam kz_cfg_t Cfg = NarrowCfg,
  localparam int unsigned WordWidth = 2 * entry_width(Cfg),
  localparam int unsigned NumCounted = 2
) (
  input logic                                     clk_i,
  input logic                                     rst_ni,
  input logic                                     enable_i,
  input kz_resident_delta_t [NumCounted-1:0]      delta_i,
  input kz_cfg_req_t                              cfg_req_i,
  input logic               [NumBanks-1:0][WordWidth-1:0] ram_rdata_i,
  input logic               [BitmapWordWidth-1:0] bitmap_rdata_i,
  input logic                                     window_start_i
);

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
    .ram_rdata_i   (ram_rdata_i),
    .bitmap_rdata_i(bitmap_rdata_i),
    .window_start_i(window_start_i)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Induction invariants: the counting stages agree with the reference count, and
  // the event counter has moved at most once per cycle since the first read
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
  end

endmodule
