// Minimal torus directions against a ring walk
module tb_route_minimal;
  import kz_pkg::*;

  node_t       self_node;
  node_t       dest_node;
  radix_t      radix_x;
  radix_t      radix_y;
  radix_t      radix_z;
  net_mask_t   ports;

  int unsigned checks;
  int unsigned errors;

  kz_route_minimal u_dut (
    .self_i   (self_node),
    .dest_i   (dest_node),
    .radix_x_i(radix_x),
    .radix_y_i(radix_y),
    .radix_z_i(radix_z),
    .ports_o  (ports)
  );

  task automatic check(input node_t from, input node_t to, input int unsigned kx,
                       input int unsigned ky, input int unsigned kz);
    net_mask_t expected;
    self_node = from;
    dest_node = to;
    radix_x   = radix_t'(kx);
    radix_y   = radix_t'(ky);
    radix_z   = radix_t'(kz);
    #1;
    expected = kz_tb_common_pkg::minimal_ports(from, to, kx, ky, kz);
    checks++;
    if (ports !== expected) begin
      errors++;
      $error("self %h dest %h radix %0d/%0d/%0d: ports %b, expected %b", from, to, kx, ky, kz,
             ports, expected);
    end
  endtask

  initial begin
    node_t       from;
    node_t       to;
    int unsigned kx;
    int unsigned ky;
    int unsigned kz;
    checks = 0;
    errors = 0;

    // Every pair in one dimension, the others held at a fixed node
    for (int unsigned dim = 0; dim < 3; dim++) begin
      for (int unsigned radix = 1; radix <= 16; radix++) begin
        for (int unsigned a = 0; a < radix; a++) begin
          for (int unsigned b = 0; b < radix; b++) begin
            from = '{z: 4'd0, y: 4'd0, x: 4'd0};
            to   = from;
            kx   = 4;
            ky   = 3;
            kz   = 1;
            case (dim)
              0: begin
                from.x = 4'(a);
                to.x = 4'(b);
                kx = radix;
              end
              1: begin
                from.y = 4'(a);
                to.y = 4'(b);
                ky = radix;
              end
              default: begin
                from.z = 4'(a);
                to.z = 4'(b);
                kz = radix;
              end
            endcase
            check(from, to, kx, ky, kz);
          end
        end
      end
    end

    // Random nodes and radices in all three dimensions
    for (int unsigned n = 0; n < 20000; n++) begin
      kx = $urandom_range(16, 1);
      ky = $urandom_range(16, 1);
      kz = $urandom_range(16, 1);
      from = '{
          z: 4'($urandom_range(kz - 1)),
          y: 4'($urandom_range(ky - 1)),
          x: 4'($urandom_range(kx - 1))
      };
      to = '{
          z: 4'($urandom_range(kz - 1)),
          y: 4'($urandom_range(ky - 1)),
          x: 4'($urandom_range(kx - 1))
      };
      check(from, to, kx, ky, kz);
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
