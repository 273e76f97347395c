module kz_reconfig_ctrl
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg = KzDefaultCfg,
  localparam int unsigned WordWidth = 2 * entry_width(Cfg),
  localparam int unsigned WordAddrWidth = TableIndexWidth - 1
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  kz_cfg_req_t                               cfg_req_i,
  output kz_cfg_rsp_t                               cfg_rsp_o,
  output kz_bank_t [NumBanks-1:0]                   bank_o,
  output logic                                      region_o,
  output epoch_t                                    current_epoch_o,
  output logic     [NumBanks-1:0]                   ram_en_o,
  output logic     [NumBanks-1:0]                   ram_we_o,
  output logic     [NumBanks-1:0][WordAddrWidth-1:0] ram_addr_o,
  output logic     [NumBanks-1:0][WordWidth-1:0]    ram_wdata_o,
  input  logic     [NumBanks-1:0][WordWidth-1:0]    ram_rdata_i,
  output logic                                      bitmap_we_o,
  output logic     [BitmapIndexWidth-1:0]           bitmap_word_o,
  output logic     [BitmapWordWidth-1:0]            bitmap_wdata_o,
  input  logic     [BitmapWordWidth-1:0]            bitmap_rdata_i
);
endmodule
