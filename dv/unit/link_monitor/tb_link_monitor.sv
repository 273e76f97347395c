// Link monitor: receive and send windows after link_up rises, against the run-length rule
module tb_link_monitor;
  import kz_pkg::*;

  localparam time ClkPeriod = 10ns;

  // Default hold and settle, and a short pair so that the count saturates quickly
  localparam int unsigned NumDuts = 2;

  function automatic kz_cfg_t short_cfg();
    kz_cfg_t cfg;
    cfg = KzDefaultCfg;
    cfg.LinkHoldCycles = 3;
    cfg.LinkSettleCycles = 2;
    return cfg;
  endfunction

  localparam kz_cfg_t ShortCfg = short_cfg();

  logic clk;
  logic rst_n;
  logic enable;
  logic link_up;
  logic [NumDuts-1:0] rx_live;
  logic [NumDuts-1:0] tx_live;

  kz_link_monitor #(
    .Cfg(KzDefaultCfg)
  ) u_default (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .enable_i (enable),
    .link_up_i(link_up),
    .rx_live_o(rx_live[0]),
    .tx_live_o(tx_live[0])
  );

  kz_link_monitor #(
    .Cfg(ShortCfg)
  ) u_short (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .enable_i (enable),
    .link_up_i(link_up),
    .rx_live_o(rx_live[1]),
    .tx_live_o(tx_live[1])
  );

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  // Reference: the port receives once link_up and enable have been high for more
  // than the hold, and sends after the further settle time. The hold and settle
  // of the default configuration are the specification's 32 and 16 cycles.
  int unsigned hold_cycles[NumDuts] = '{32, 3};
  int unsigned settle_cycles[NumDuts] = '{16, 2};

  int unsigned run;
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned rx_rises[NumDuts];
  int unsigned tx_rises[NumDuts];
  int unsigned first_rx;
  int unsigned first_tx;
  logic [NumDuts-1:0] rx_last;
  logic [NumDuts-1:0] tx_last;

  kz_tb_common_pkg::kz_tb_random rng;

  function automatic bit expected_rx(int unsigned dut);
    return rst_n && run > hold_cycles[dut];
  endfunction

  function automatic bit expected_tx(int unsigned dut);
    return rst_n && run > hold_cycles[dut] + settle_cycles[dut];
  endfunction

  // Check the outputs of this cycle, then drive the inputs that the next edge samples
  task automatic step(input logic up, input logic en);
    @(negedge clk);
    for (int unsigned dut = 0; dut < NumDuts; dut++) begin
      checks++;
      if (rx_live[dut] !== expected_rx(dut) || tx_live[dut] !== expected_tx(dut)) begin
        errors++;
        $error("cycle %0d monitor %0d: rx %b tx %b after %0d cycles up, expected rx %b tx %b",
               cycle, dut, rx_live[dut], tx_live[dut], run, expected_rx(dut), expected_tx(dut));
      end
      if (rx_live[dut] && !rx_last[dut]) rx_rises[dut]++;
      if (tx_live[dut] && !tx_last[dut]) tx_rises[dut]++;
    end
    rx_last = rx_live;
    tx_last = tx_live;
    link_up = up;
    enable  = en;
    run     = (rst_n && up && en) ? run + 1 : 0;
    cycle++;
  endtask

  task automatic hold(input logic up, input logic en, input int unsigned cycles);
    repeat (cycles) step(up, en);
  endtask

  // Cycle of the first rise of both outputs of the default monitor after link_up
  // rises in cycle 0
  task automatic first_rise();
    first_rx = 0;
    first_tx = 0;
    for (int unsigned n = 0; n < 60; n++) begin
      step(1'b1, 1'b1);
      if (rx_live[0] && first_rx == 0) first_rx = n;
      if (tx_live[0] && first_tx == 0) first_tx = n;
    end
    checks++;
    if (first_rx != 33 || first_tx != 49) begin
      errors++;
      $error("link up in cycle 0: receives from cycle %0d and sends from %0d, expected 33 and 49",
             first_rx, first_tx);
    end
  endtask

  initial begin
    rng = new(32'h5eed_1001);
    checks = 0;
    errors = 0;
    cycle = 0;
    run = 0;
    rx_last = '0;
    tx_last = '0;
    rx_rises = '{default: 0};
    tx_rises = '{default: 0};
    rst_n = 1'b0;
    enable = 1'b0;
    link_up = 1'b0;
    hold(1'b0, 1'b0, 3);

    // Nothing while reset is held, whatever the link does
    hold(1'b1, 1'b1, 4);
    @(negedge clk);
    rst_n = 1'b1;
    link_up = 1'b0;
    run = 0;

    // Rise from reset, and the example of the specification
    hold(1'b0, 1'b1, 2);
    first_rise();

    // A break of one cycle restarts both windows
    hold(1'b0, 1'b1, 1);
    first_rise();

    // Enable low alone stops both from the next cycle
    hold(1'b1, 1'b0, 1);
    first_rise();

    // High for exactly the hold and then down, and one cycle more
    hold(1'b0, 1'b1, 1);
    hold(1'b1, 1'b1, 32);
    hold(1'b0, 1'b1, 1);
    hold(1'b1, 1'b1, 33);
    hold(1'b0, 1'b1, 2);

    // A long stretch keeps both live past the counter's end
    hold(1'b1, 1'b1, 400);

    // Asynchronous reset in mid-run clears both at once
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    checks++;
    if (rx_live !== '0 || tx_live !== '0) begin
      errors++;
      $error("reset asserted: rx %b tx %b, expected both low", rx_live, tx_live);
    end
    run = 0;
    hold(1'b1, 1'b1, 2);

    // Released with link_up high, which counts from the next edge
    @(negedge clk);
    rst_n = 1'b1;
    run = 1;
    cycle++;
    hold(1'b1, 1'b1, 60);

    // Random stretches of link_up and enable around both windows
    for (int unsigned n = 0; n < 300; n++) begin
      logic up;
      logic en;
      up = rng.chance(70);
      en = rng.chance(90);
      hold(up, en, rng.range(1, 70));
    end
    hold(1'b1, 1'b1, 80);

    // Every window opened on both monitors
    for (int unsigned dut = 0; dut < NumDuts; dut++) begin
      checks++;
      if (rx_rises[dut] < 10 || tx_rises[dut] < 10) begin
        errors++;
        $error("monitor %0d: %0d receive and %0d send windows opened, expected at least 10 each",
               dut, rx_rises[dut], tx_rises[dut]);
      end
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
