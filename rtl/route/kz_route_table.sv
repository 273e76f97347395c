// Route table banks and the dead-node bitmap
//
// Each bank is one RAM of two entries a word, shared by the lookup pipeline and
// the reconfiguration controller, which wins when both ask in one cycle. The
// dead-node bitmap sits in flops so that every lookup port and the local
// interface can read a bit in the same cycle, and it resets to all nodes live.
module kz_route_table
  import kz_pkg::*;
#(
  parameter  kz_cfg_t     Cfg           = KzDefaultCfg,
  parameter  int unsigned NumDeadReads  = 3,
  localparam int unsigned WordWidth     = 2 * entry_width(Cfg),
  localparam int unsigned WordAddrWidth = TableIndexWidth - 1
) (
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
  input  logic  [        NumBanks-1:0]                    lookup_en_i,
  input  logic  [        NumBanks-1:0][WordAddrWidth-1:0] lookup_addr_i,
  input  logic  [        NumBanks-1:0]                    cfg_en_i,
  input  logic  [        NumBanks-1:0]                    cfg_we_i,
  input  logic  [        NumBanks-1:0][WordAddrWidth-1:0] cfg_addr_i,
  input  logic  [        NumBanks-1:0][    WordWidth-1:0] cfg_wdata_i,
  output logic  [        NumBanks-1:0][    WordWidth-1:0] rdata_o,
  input  logic                                            bitmap_we_i,
  input  logic  [BitmapIndexWidth-1:0]                    bitmap_word_i,
  input  logic  [ BitmapWordWidth-1:0]                    bitmap_wdata_i,
  output logic  [ BitmapWordWidth-1:0]                    bitmap_rdata_o,
  input  node_t [    NumDeadReads-1:0]                    dead_addr_i,
  output logic  [    NumDeadReads-1:0]                    dead_o
);

  localparam int unsigned TableWords = 1 << WordAddrWidth;
  localparam int unsigned BitWidth = $clog2(BitmapWordWidth);

  // Banks
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic ram_en;
    logic ram_we;
    logic [WordAddrWidth-1:0] ram_addr;

    assign ram_en   = cfg_en_i[b] || lookup_en_i[b];
    assign ram_we   = cfg_en_i[b] && cfg_we_i[b];
    assign ram_addr = cfg_en_i[b] ? cfg_addr_i[b] : lookup_addr_i[b];

    kz_ram_1p #(
      .Words(TableWords),
      .Width(WordWidth)
    ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(cfg_wdata_i[b]),
      .rdata_o(rdata_o[b])
    );
  end

  // Dead-node bitmap, bit i of word w is node 32 w + i
  logic [BitmapWords-1:0][BitmapWordWidth-1:0] bitmap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bitmap_q <= '0;
    end else if (bitmap_we_i) begin
      bitmap_q[bitmap_word_i] <= bitmap_wdata_i;
    end
  end

  assign bitmap_rdata_o = bitmap_q[bitmap_word_i];

  for (genvar r = 0; r < NumDeadReads; r++) begin : g_dead
    assign dead_o[r] = bitmap_q[dead_addr_i[r][NodeWidth-1:BitWidth]][dead_addr_i[r][BitWidth-1:0]];
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar b = 0; b < NumBanks; b++) begin : g_assert
    a_one_user :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(cfg_en_i[b] && lookup_en_i[b]));
    a_we_with_en :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_we_i[b] |-> cfg_en_i[b]);
  end
`endif

endmodule
