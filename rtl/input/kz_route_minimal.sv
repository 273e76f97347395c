// Minimal torus directions from this node to a destination
module kz_route_minimal
  import kz_pkg::*;
(
  input  node_t     self_i,
  input  node_t     dest_i,
  input  radix_t    radix_x_i,
  input  radix_t    radix_y_i,
  input  radix_t    radix_z_i,
  output net_mask_t ports_o
);

  localparam int unsigned OffsetWidth = RadixWidth + 1;

  typedef logic [CoordWidth-1:0] coord_t;
  typedef logic [OffsetWidth-1:0] offset_t;

  // Returns {minus, plus}. The ring offset is the coordinate difference plus
  // the radix when it went negative. Comparing twice the offset with the radix
  // gives the tie at exactly half an even ring without a divide.
  function automatic logic [1:0] directions(input coord_t self, input coord_t dest,
                                            input radix_t radix);
    offset_t difference;
    offset_t offset;
    offset_t twice;
    offset_t ring;
    logic    present;
    difference = offset_t'(dest) - offset_t'(self);
    ring = offset_t'(radix);
    offset = difference[OffsetWidth-1] ? difference + ring : difference;
    twice = offset << 1;
    present = (radix > radix_t'(1)) && (offset != '0);
    return {present && (twice >= ring), present && (twice <= ring)};
  endfunction

  logic [1:0] x_dirs;
  logic [1:0] y_dirs;
  logic [1:0] z_dirs;

  assign x_dirs  = directions(self_i.x, dest_i.x, radix_x_i);
  assign y_dirs  = directions(self_i.y, dest_i.y, radix_y_i);
  assign z_dirs  = directions(self_i.z, dest_i.z, radix_z_i);

  // Net mask bit i is port i+1 (X+, X-, Y+, Y-, Z+, Z-)
  assign ports_o = {z_dirs, y_dirs, x_dirs};

  // Assertions
`ifndef SYNTHESIS
  always_comb begin
    if (radix_x_i <= radix_t'(1)) begin
      a_x_absent : assert final (x_dirs == 2'b00);
    end
    if (radix_y_i <= radix_t'(1)) begin
      a_y_absent : assert final (y_dirs == 2'b00);
    end
    if (radix_z_i <= radix_t'(1)) begin
      a_z_absent : assert final (z_dirs == 2'b00);
    end
    if (dest_i == self_i) begin
      a_self_empty : assert final (ports_o == '0);
    end
  end
`endif

endmodule
