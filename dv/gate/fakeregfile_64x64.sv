// Buffer macro for gate-level simulation and the elaboration check, with the pins
// of the ASAP7 fakeregfile_64x64

module fakeregfile_64x64 (
  output logic [63:0] rdata_out,
  input  logic [ 5:0] raddr_in,
  input  logic        ren_in,
  input  logic [63:0] wdata_in,
  input  logic [ 5:0] waddr_in,
  input  logic        wen_in,
  input  logic [63:0] wmask_in,
  input  logic        rclk,
  input  logic        wclk
);

  logic [63:0] mem[64];

  // An unknown write enable or address corrupts the whole array, since a real
  // macro would write an unknown row
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int i = 0; i < 64; i++) mem[i] <= 'x;
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // No read leaves the output unknown, as in the RTL model of the wrapper
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
