// CRC-24 of a link flit, shared by the transmitter and the receiver
//
// Each check bit is the XOR of a fixed set of flit bits. We derive the sets from
// the package's serial crc24 at elaboration, because synthesis kept the serial
// form as a chain about 65 cells deep, far too slow for one pipeline stage.
module kz_ll_crc
  import kz_ll_pkg::*;
(
  input  logic [CheckedBits-1:0] data_i,
  output logic [   CrcWidth-1:0] crc_o
);

  typedef logic [CrcWidth-1:0][CheckedBits-1:0] matrix_t;

  // Check bit b depends on flit bit i when a lone bit i flips check bit b
  function automatic matrix_t crc_matrix();
    matrix_t             matrix;
    logic [CrcWidth-1:0] column;
    for (int i = 0; i < CheckedBits; i++) begin
      column = crc24(CheckedBits'(1) << i) ^ crc24('0);
      for (int b = 0; b < CrcWidth; b++) begin
        matrix[b][i] = column[b];
      end
    end
    return matrix;
  endfunction

  localparam matrix_t Matrix = crc_matrix();
  localparam logic [CrcWidth-1:0] ZeroCrc = crc24('0);

  always_comb begin
    for (int b = 0; b < CrcWidth; b++) begin
      crc_o[b] = ^(data_i & Matrix[b]) ^ ZeroCrc[b];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_matches_serial_form :
  assert final ($isunknown(data_i) || crc_o == crc24(data_i));
`endif

endmodule
