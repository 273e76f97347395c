// Two-port RAM with one write and one read port and a one-cycle read,
// behavioural or ASAP7 register-file macros
module kz_ram_1r1w #(
  parameter  int unsigned Words     = 32,
  parameter  int unsigned Width     = 133,
  localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
  input  logic                 clk_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [    Width-1:0] wdata_i,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [    Width-1:0] rdata_o
);

`ifdef KZ_ASAP7_MACROS

  localparam int unsigned MacroWords = 32;
  localparam int unsigned MacroWidth = 46;
  localparam int unsigned NumMacros = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedWidth = NumMacros * MacroWidth;

  // Buffers of 64, 128 or 256 words in 64-bit register files of 64 or 128
  // words, for the all-reduce engine
  localparam int unsigned RegfileWidth = 64;
  localparam int unsigned RegfileWords = (Words == 64) ? 64 : 128;
  localparam int unsigned RegfileAddrWidth = $clog2(RegfileWords);
  localparam int unsigned RegfileBanks = (Words + RegfileWords - 1) / RegfileWords;
  localparam int unsigned RegfileBankWidth = (RegfileBanks > 1) ? $clog2(RegfileBanks) : 1;
  localparam int unsigned RegfileColumns = (Width + RegfileWidth - 1) / RegfileWidth;
  localparam bit RegfileFits = (Words == 64 || Words == 128 || Words == 256) &&
      RegfileColumns <= 4;

  if (Words == MacroWords && NumMacros <= 3) begin : g_macro
    logic [PaddedWidth-1:0] padded_wdata;
    // Spare columns of the last macro are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] padded_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign padded_wdata = PaddedWidth'(wdata_i);
    assign rdata_o = padded_rdata[Width-1:0];

    for (genvar m = 0; m < NumMacros; m++) begin : g_column
      fakeregfile_32x46 u_macro (
        .rdata_out(padded_rdata[m*MacroWidth+:MacroWidth]),
        .raddr_in (raddr_i),
        .ren_in   (re_i),
        .wdata_in (padded_wdata[m*MacroWidth+:MacroWidth]),
        .waddr_in (waddr_i),
        .wen_in   (we_i),
        .wmask_in ({MacroWidth{1'b1}}),
        .rclk     (clk_i),
        .wclk     (clk_i)
      );
    end
  end else if (RegfileFits) begin : g_regfile
    // Banks of 64 or 128 words, each a row of 64-bit columns. The bank of a
    // read is registered for the output mux, since the macros return the data
    // a cycle later.
    logic [RegfileColumns*RegfileWidth-1:0] padded_wdata;
    // Spare columns of the last macro are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RegfileBanks-1:0][RegfileColumns*RegfileWidth-1:0] bank_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [RegfileBankWidth-1:0] write_bank;
    logic [RegfileBankWidth-1:0] read_bank;

    assign padded_wdata = (RegfileColumns * RegfileWidth)'(wdata_i);

    if (RegfileBanks > 1) begin : g_banked
      logic [RegfileBankWidth-1:0] read_bank_q;

      assign write_bank = waddr_i[AddrWidth-1:RegfileAddrWidth];
      assign read_bank  = raddr_i[AddrWidth-1:RegfileAddrWidth];

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_bank_q <= read_bank;
        end
      end

      assign rdata_o = bank_rdata[read_bank_q][Width-1:0];
    end else begin : g_single
      assign write_bank = '0;
      assign read_bank  = '0;
      assign rdata_o    = bank_rdata[0][Width-1:0];
    end

    for (genvar b = 0; b < RegfileBanks; b++) begin : g_bank
      logic write_here;
      logic read_here;

      assign write_here = we_i && write_bank == RegfileBankWidth'(b);
      assign read_here = re_i && read_bank == RegfileBankWidth'(b);

      for (genvar m = 0; m < RegfileColumns; m++) begin : g_column
        if (RegfileWords == 128) begin : g_deep
          fakeregfile_128x64 u_macro (
            .rdata_out(bank_rdata[b][m*RegfileWidth+:RegfileWidth]),
            .raddr_in (raddr_i[RegfileAddrWidth-1:0]),
            .ren_in   (read_here),
            .wdata_in (padded_wdata[m*RegfileWidth+:RegfileWidth]),
            .waddr_in (waddr_i[RegfileAddrWidth-1:0]),
            .wen_in   (write_here),
            .wmask_in ({RegfileWidth{1'b1}}),
            .rclk     (clk_i),
            .wclk     (clk_i)
          );
        end else begin : g_shallow
          fakeregfile_64x64 u_macro (
            .rdata_out(bank_rdata[b][m*RegfileWidth+:RegfileWidth]),
            .raddr_in (raddr_i[RegfileAddrWidth-1:0]),
            .ren_in   (read_here),
            .wdata_in (padded_wdata[m*RegfileWidth+:RegfileWidth]),
            .waddr_in (waddr_i[RegfileAddrWidth-1:0]),
            .wen_in   (write_here),
            .wmask_in ({RegfileWidth{1'b1}}),
            .rclk     (clk_i),
            .wclk     (clk_i)
          );
        end
      end
    end
  end else begin : g_no_macro
    $error("kz_ram_1r1w: no ASAP7 macro for this size");
  end

`else

  logic [Width-1:0] mem[Words];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
  end

  // A cycle without a read, or a read of the word written in the same cycle,
  // leaves the output unknown, so a consumer that relies on either shows up in
  // simulation.
  always_ff @(posedge clk_i) begin
    if (re_i && !(we_i && waddr_i == raddr_i)) begin
      rdata_o <= mem[raddr_i];
    end else begin
      rdata_o <= 'x;
    end
  end

`endif

  // Assertions
`ifndef SYNTHESIS
  a_controls_known :
  assert property (@(posedge clk_i) !$isunknown({we_i, re_i}));
  a_write_address_known :
  assert property (@(posedge clk_i) we_i |-> !$isunknown(waddr_i));
  a_read_address_known :
  assert property (@(posedge clk_i) re_i |-> !$isunknown(raddr_i));
`endif

endmodule
