module kz_route_lookup
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg = KzDefaultCfg,
  localparam int unsigned WordWidth = 2 * entry_width(Cfg),
  localparam int unsigned WordAddrWidth = TableIndexWidth - 1
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  kz_node_cfg_t                                  node_cfg_i,
  input  kz_bank_t       [NumBanks-1:0]                 bank_i,
  input  logic           [NumBanks-1:0]                 bank_busy_i,
  input  net_mask_t                                     link_live_i,
  input  kz_lookup_req_t [NumPorts-1:0]                 req_i,
  output logic           [NumPorts-1:0]                 gnt_o,
  output kz_lookup_rsp_t [NumPorts-1:0]                 rsp_o,
  output logic           [NumBanks-1:0]                 ram_en_o,
  output logic           [NumBanks-1:0][WordAddrWidth-1:0] ram_addr_o,
  input  logic           [NumBanks-1:0][WordWidth-1:0]  ram_rdata_i,
  output node_t          [NumBanks-1:0]                 dead_addr_o,
  input  logic           [NumBanks-1:0]                 dead_i
);
endmodule
