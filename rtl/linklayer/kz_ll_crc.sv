// CRC-24 of a link flit, shared by the transmitter and the receiver
module kz_ll_crc
  import kz_ll_pkg::*;
(
  input  logic [CheckedBits-1:0] data_i,
  output logic [   CrcWidth-1:0] crc_o
);

  typedef logic [CrcWidth-1:0][CheckedBits-1:0] crc_masks_t;

  // The CRC is linear in the data, so each check bit is the parity of the data
  // bits that reach it. We build the masks from crc24() at elaboration and
  // write every check bit as one reduction, because synthesis keeps the
  // bit-serial form of crc24() as a chain of about 80 XOR levels.
  function automatic crc_masks_t crc_masks();
    crc_masks_t                masks;
    logic       [CrcWidth-1:0] column;
    masks = '0;
    for (int i = 0; i < CheckedBits; i++) begin
      column = crc24(CheckedBits'(1) << i) ^ crc24('0);
      for (int j = 0; j < CrcWidth; j++) begin
        masks[j][i] = column[j];
      end
    end
    return masks;
  endfunction

  localparam crc_masks_t Masks = crc_masks();
  localparam logic [CrcWidth-1:0] ZeroCrc = crc24('0);

  for (genvar j = 0; j < CrcWidth; j++) begin : g_bit
    assign crc_o[j] = ^(data_i & Masks[j]) ^ ZeroCrc[j];
  end

endmodule
