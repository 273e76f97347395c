// Proof harness of the link CRC: no error of one to three bits in a link flit passes
module kz_ll_crc_harness
  import kz_ll_pkg::*;
(
  input logic [7:0] first_i,
  input logic [7:0] second_i,
  input logic [7:0] third_i,
  input logic [1:0] weight_i
);

  // The check is affine in the flit, so an error pattern passes on every flit
  // or on none. We send the all-zero data, which keeps the solver off 168 free
  // bits that cancel anyway.
  logic [CrcWidth-1:0]      sent_crc;
  logic [LinkFlitWidth-1:0] sent;

  kz_ll_crc u_send (
    .data_i('0),
    .crc_o (sent_crc)
  );

  assign sent = {sent_crc, CheckedBits'(0)};

  // Error pattern of one, two or three distinct bits
  logic [LinkFlitWidth-1:0] error;
  logic [LinkFlitWidth-1:0] received;

  assign error = (LinkFlitWidth'(1) << first_i) |
      (weight_i >= 2'd2 ? LinkFlitWidth'(1) << second_i : '0) |
      (weight_i == 2'd3 ? LinkFlitWidth'(1) << third_i : '0);
  assign received = sent ^ error;

  // Check at the receiver
  logic [CrcWidth-1:0] received_crc;

  kz_ll_crc u_check (
    .data_i(received[CheckedBits-1:0]),
    .crc_o (received_crc)
  );

  always_comb begin
    assume (weight_i != '0);
    assume (32'(first_i) < LinkFlitWidth && 32'(second_i) < LinkFlitWidth &&
            32'(third_i) < LinkFlitWidth);
    assume (weight_i < 2'd2 || first_i != second_i);
    assume (weight_i < 2'd3 || (first_i != third_i && second_i != third_i));
    a_error_caught : assert (received_crc != received[LinkFlitWidth-1:CheckedBits]);
  end

endmodule
