// CRC-24 of a link flit, shared by the transmitter and the receiver
module kz_ll_crc
  import kz_ll_pkg::*;
(
  input  logic [CheckedBits-1:0] data_i,
  output logic [   CrcWidth-1:0] crc_o
);

  assign crc_o = crc24(data_i);

endmodule
