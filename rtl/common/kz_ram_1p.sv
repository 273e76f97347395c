// One-port synchronous RAM with a one-cycle read, behavioural or the ASAP7 macro
module kz_ram_1p #(
  parameter  int unsigned Words     = 2048,
  parameter  int unsigned Width     = 36,
  localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
  input  logic                 clk_i,
  input  logic                 en_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [    Width-1:0] wdata_i,
  output logic [    Width-1:0] rdata_o
);

`ifdef KZ_ASAP7_MACROS

  localparam int unsigned MacroWords = 2048;
  localparam int unsigned MacroWidth = 39;

  if (Words == MacroWords && Width <= MacroWidth) begin : g_macro
    logic [MacroWidth-1:0] macro_wdata;
    // Spare columns of the macro are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MacroWidth-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // Every write covers the whole macro word, so the spare columns get zeros
    assign macro_wdata = MacroWidth'(wdata_i);
    assign rdata_o = macro_rdata[Width-1:0];

    fakeram7_2048x39 u_macro (
      .rd_out (macro_rdata),
      .addr_in(addr_i),
      .we_in  (we_i),
      .wd_in  (macro_wdata),
      .clk    (clk_i),
      .ce_in  (en_i)
    );
  end else begin : g_no_macro
    $error("kz_ram_1p: no ASAP7 macro for this size");
  end

`else

  logic [Width-1:0] mem[Words];

  // A cycle without a read leaves the output unknown, like the macro, so a
  // consumer that samples it at the wrong time shows up in simulation.
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end
      rdata_o <= mem[addr_i];
    end else begin
      rdata_o <= 'x;
    end
  end

`endif

  // Assertions
`ifndef SYNTHESIS
  a_controls_known :
  assert property (@(posedge clk_i) en_i |-> !$isunknown({we_i, addr_i}));
`endif

endmodule
