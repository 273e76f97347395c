// Input port unit test: a network port, the local port and a network port of the
// reduced build side by side
module tb_input_port;

  import kz_pkg::*;

  localparam time ClockPeriod = 10ns;
  localparam time Timeout = 20ms;

  logic        clk;
  logic        network_done;
  logic        local_done;
  logic        reduced_done;
  int unsigned network_errors;
  int unsigned local_errors;
  int unsigned reduced_errors;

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

  // A network port of the build without the detour table and the control relay
  localparam kz_cfg_t ReducedCfg = '{
      AdaptiveDepth: KzDefaultCfg.AdaptiveDepth,
      EscapeDepth: KzDefaultCfg.EscapeDepth,
      ControlDepth: KzDefaultCfg.ControlDepth,
      EgressAdaptiveDepth: KzDefaultCfg.EgressAdaptiveDepth,
      EgressEscapeDepth: KzDefaultCfg.EgressEscapeDepth,
      LinkHoldCycles: KzDefaultCfg.LinkHoldCycles,
      LinkSettleCycles: KzDefaultCfg.LinkSettleCycles,
      MailboxDepth: KzDefaultCfg.MailboxDepth,
      EventDepth: KzDefaultCfg.EventDepth,
      BankEventBits: KzDefaultCfg.BankEventBits,
      DetourTable: 1'b0,
      ControlRelay: 1'b0
  };

  tb_input_port_env #(
    .PortIndex(5),
    .Cfg      (ReducedCfg)
  ) u_reduced (
    .clk_i   (clk),
    .done_o  (reduced_done),
    .errors_o(reduced_errors)
  );

  initial begin
    wait (network_done === 1'b1 && local_done === 1'b1 && reduced_done === 1'b1);
    if (network_errors == 0 && local_errors == 0 && reduced_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", network_errors + local_errors + reduced_errors);
    end
    $finish;
  end

  initial begin
    #(Timeout);
    $error("timeout");
    $finish;
  end

endmodule
