// Input port unit test: a network port and the local port side by side
module tb_input_port;

  localparam time ClockPeriod = 10ns;
  localparam time Timeout = 20ms;

  logic        clk;
  logic        network_done;
  logic        local_done;
  int unsigned network_errors;
  int unsigned local_errors;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  tb_input_port_env #(
    .PortIndex(3)
  ) u_network (
    .clk_i   (clk),
    .done_o  (network_done),
    .errors_o(network_errors)
  );

  tb_input_port_env #(
    .PortIndex(0)
  ) u_local (
    .clk_i   (clk),
    .done_o  (local_done),
    .errors_o(local_errors)
  );

  initial begin
    wait (network_done === 1'b1 && local_done === 1'b1);
    if (network_errors == 0 && local_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", network_errors + local_errors);
    end
    $finish;
  end

  initial begin
    #(Timeout);
    $error("timeout");
    $finish;
  end

endmodule
