// Table macro for gate-level simulation, with the pins of the ASAP7 fakeram7_2048x39

module fakeram7_2048x39 (
  output logic [38:0] rd_out,
  input  logic [10:0] addr_in,
  input  logic        we_in,
  input  logic [38:0] wd_in,
  input  logic        clk,
  input  logic        ce_in
);

  logic [38:0] mem[2048];

  // An unknown enable or address corrupts the whole array, since a real macro
  // would write an unknown row
  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in !== 1'b1 || $isunknown(we_in) || (we_in && $isunknown(addr_in))) begin
        for (int i = 0; i < 2048; i++) mem[i] <= 'x;
        rd_out <= 'x;
      end else begin
        if (we_in) mem[addr_in] <= wd_in;
        rd_out <= $isunknown(addr_in) ? 'x : mem[addr_in];
      end
    end else begin
      // No read leaves the output unknown, as in the RTL model of the bank
      rd_out <= 'x;
    end
  end

endmodule
