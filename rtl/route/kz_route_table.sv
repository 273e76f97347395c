module kz_route_table
  import kz_pkg::*;
#(
  parameter kz_cfg_t     Cfg          = KzDefaultCfg,
  parameter int unsigned NumDeadReads = 3,
  localparam int unsigned WordWidth = 2 * entry_width(Cfg),
  localparam int unsigned WordAddrWidth = TableIndexWidth - 1
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  input  logic  [NumBanks-1:0]                           lookup_en_i,
  input  logic  [NumBanks-1:0][WordAddrWidth-1:0]        lookup_addr_i,
  input  logic  [NumBanks-1:0]                           cfg_en_i,
  input  logic  [NumBanks-1:0]                           cfg_we_i,
  input  logic  [NumBanks-1:0][WordAddrWidth-1:0]        cfg_addr_i,
  input  logic  [NumBanks-1:0][WordWidth-1:0]            cfg_wdata_i,
  output logic  [NumBanks-1:0][WordWidth-1:0]            rdata_o,
  input  logic                                           bitmap_we_i,
  input  logic  [BitmapIndexWidth-1:0]                   bitmap_word_i,
  input  logic  [BitmapWordWidth-1:0]                    bitmap_wdata_i,
  output logic  [BitmapWordWidth-1:0]                    bitmap_rdata_o,
  input  node_t [NumDeadReads-1:0]                       dead_addr_i,
  output logic  [NumDeadReads-1:0]                       dead_o
);
endmodule
