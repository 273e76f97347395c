// Reconfiguration controller with the narrow event counter and its checker, for the proofs
module kz_reconfig_env
  import kz_pkg::*;
  import kz_reconfig_narrow_pkg::*;
#(
  parameter  int unsigned NumCounted    = 2,
  localparam kz_cfg_t     Cfg           = NarrowCfg,
  localparam int unsigned WordWidth     = 2 * entry_width(Cfg),
  localparam int unsigned WordAddrWidth = TableIndexWidth - 1
) (
  input  logic                                                  clk_i,
  input  logic                                                  rst_ni,
  input  logic                                                  enable_i,
  input  kz_resident_delta_t [      NumCounted-1:0]             delta_i,
  input  kz_cfg_req_t                                           cfg_req_i,
  output kz_cfg_rsp_t                                           cfg_rsp_o,
  output kz_bank_t           [        NumBanks-1:0]             bank_o,
  output kz_drain_status_t   [        NumBanks-1:0]             drain_o,
  output logic               [        NumBanks-1:0]             ram_en_o,
  output logic               [        NumBanks-1:0]             ram_we_o,
  output logic               [        NumBanks-1:0][WordAddrWidth-1:0] ram_addr_o,
  output logic               [        NumBanks-1:0][WordWidth-1:0] ram_wdata_o,
  input  logic               [        NumBanks-1:0][WordWidth-1:0] ram_rdata_i,
  input  logic               [ BitmapWordWidth-1:0]             bitmap_rdata_i,
  input  logic                                                  window_start_i
);

  // Only the first ports count, so the adder trees stay small
  kz_resident_delta_t [2*NumPorts-1:0] count;

  always_comb begin
    count = '0;
    count[NumCounted-1:0] = delta_i;
  end

  // Outputs the proofs do not read
  /* verilator lint_off UNUSEDSIGNAL */
  kz_bank_t [NumBanks-1:0] bank_next;
  logic commit;
  logic region;
  epoch_t current_epoch;
  logic change;
  logic bitmap_we;
  logic [BitmapIndexWidth-1:0] bitmap_word;
  logic [BitmapWordWidth-1:0] bitmap_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  kz_reconfig_ctrl #(
    .Cfg(Cfg)
  ) u_ctrl (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enable_i       (enable_i),
    .count_i        (count),
    .cfg_req_i      (cfg_req_i),
    .cfg_rsp_o      (cfg_rsp_o),
    .bank_o         (bank_o),
    .bank_next_o    (bank_next),
    .commit_o       (commit),
    .region_o       (region),
    .current_epoch_o(current_epoch),
    .drain_o        (drain_o),
    .change_o       (change),
    .ram_en_o       (ram_en_o),
    .ram_we_o       (ram_we_o),
    .ram_addr_o     (ram_addr_o),
    .ram_wdata_o    (ram_wdata_o),
    .ram_rdata_i    (ram_rdata_i),
    .bitmap_we_o    (bitmap_we),
    .bitmap_word_o  (bitmap_word),
    .bitmap_wdata_o (bitmap_wdata),
    .bitmap_rdata_i (bitmap_rdata_i)
  );

  kz_reconfig_checker #(
    .EventBits(Cfg.BankEventBits)
  ) u_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .count_i       (count),
    .cfg_req_i     (cfg_req_i),
    .cfg_rsp_o     (cfg_rsp_o),
    .bank_o        (bank_o),
    .drain_o       (drain_o),
    .window_start_i(window_start_i)
  );

endmodule
