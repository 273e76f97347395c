// Crossbar and output port testbench
module tb_output_port;
  import kz_pkg::*;

  // Egress depths unlike the link depths, so port 0 shows its own
  localparam kz_cfg_t Cfg = '{
    AdaptiveDepth: 16,
    EscapeDepth: 10,
    ControlDepth: 1,
    EgressAdaptiveDepth: 12,
    EgressEscapeDepth: 6,
    EgressControlDepth: 2,
    LinkHoldCycles: 32,
    LinkSettleCycles: 16,
    MailboxDepth: 4,
    EventDepth: 16,
    DetourTable: 1'b1,
    ControlRelay: 1'b1
  };
  localparam int unsigned Cycles = 20000;
  localparam int None = -1;

  logic clk;
  logic rst_n;
  kz_flit_t [NumPorts-1:0] xbar_in;
  kz_xbar_sel_t [NumPorts-1:0] sel;
  kz_flit_t [NumPorts-1:0] xbar_out;
  kz_flit_t [NumPorts-1:0] out_flit;
  kz_credit_t [NumPorts-1:0] credit;
  logic [NumPorts-1:0] rx_live;
  logic [NumPorts-1:0] tx_live;
  logic [NumPorts-1:0][NumLanes-1:0] credit_take;
  kz_credit_state_t [NumPorts-1:0] credit_state;
  kz_resident_delta_t [NumPorts-1:0] held_count;
  kz_out_events_t [NumPorts-1:0] out_events;

  kz_crossbar #(
    .Cfg   (Cfg),
    .flit_t(kz_flit_t)
  ) u_xbar (
    .flit_i(xbar_in),
    .sel_i (sel),
    .flit_o(xbar_out)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_out
    kz_output_port #(
      .Cfg      (Cfg),
      .flit_t   (kz_flit_t),
      .credit_t (kz_credit_t),
      .PortIndex(p)
    ) u_out (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flit_i        (xbar_out[p]),
      .sel_i         (sel[p]),
      .flit_o        (out_flit[p]),
      .credit_i      (credit[p]),
      .rx_live_i     (rx_live[p]),
      .tx_live_i     (tx_live[p]),
      .credit_take_i (credit_take[p]),
      .credit_state_o(credit_state[p]),
      .count_o       (held_count[p]),
      .events_o      (out_events[p])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  kz_tb_common_pkg::kz_tb_random rng;
  int errors;
  int cycle;
  int count[NumPorts][NumLanes];
  kz_flit_t expected_flit[NumPorts];
  int settle[NumPorts];
  bit link_rx[NumPorts];
  bit link_tx[NumPorts];
  int heads_rewritten;
  int credits_seen;
  int zeroed;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic int lane_depth(int port, int lane);
    if (port == PortLocal) begin
      case (lane)
        0:       return Cfg.EgressAdaptiveDepth;
        1:       return Cfg.EgressEscapeDepth;
        default: return Cfg.EgressControlDepth;
      endcase
    end
    case (lane)
      0:       return Cfg.AdaptiveDepth;
      1:       return Cfg.EscapeDepth;
      default: return Cfg.ControlDepth;
    endcase
  endfunction

  function automatic logic [DataWidth-1:0] random_data();
    logic [DataWidth-1:0] data;
    for (int word = 0; word < DataWidth / 32; word++) begin
      data[word*32+:32] = rng.next();
    end
    if (rng.chance(10)) begin
      data[31:24] = 8'hFF;
    end
    return data;
  endfunction

  // Reference header rewrite
  function automatic kz_flit_t model_switch(int out, kz_flit_t flit, kz_xbar_sel_t setting);
    kz_flit_t result;
    logic [DataWidth-1:0] data;
    logic [HopWidth-1:0] hops;
    result = flit;
    result.lane = setting.lane;
    data = flit.data;
    if (flit.head) begin
      if (out != PortLocal) begin
        hops = data[31:24];
        data[31:24] = (hops == 8'hFF) ? hops : hops + 8'd1;
        data[32] = data[32] | setting.set_phase;
        if (setting.stamp) begin
          data[36:33] = setting.epoch;
        end
      end
      if (setting.eject) begin
        data[41:40] = setting.eject_cause;
      end
    end
    result.data = data;
    return result;
  endfunction

  task automatic run_cycle();
    int source[NumPorts];
    kz_flit_t next_expected[NumPorts];

    @(negedge clk);
    for (int out = 0; out < NumPorts; out++) begin
      rx_live[out] = link_rx[out];
      tx_live[out] = link_tx[out];
    end

    // Each output takes a distinct input or none
    for (int port = 0; port < NumPorts; port++) begin
      source[port]  = None;
      xbar_in[port] = '0;
    end
    for (int out = 0; out < NumPorts; out++) begin
      kz_xbar_sel_t setting;
      setting = '0;
      if (rng.chance(70)) begin
        int first;
        first = rng.range(0, NumPorts - 1);
        for (int step = 0; step < NumPorts; step++) begin
          int port;
          port = (first + step) % NumPorts;
          if (source[port] == None) begin
            source[port] = out;
            setting.valid = 1'b1;
            setting.in_port = port_index_t'(port);
            break;
          end
        end
      end
      if (setting.valid) begin
        setting.lane = lane_e'(rng.range(0, NumLanes - 1));
        setting.set_phase = rng.chance(30);
        setting.stamp = rng.chance(50);
        setting.epoch = epoch_t'(rng.range(0, 15));
        setting.eject = rng.chance(20);
        setting.eject_cause = eject_cause_e'(rng.range(1, 2));
      end
      sel[out] = setting;
    end
    for (int port = 0; port < NumPorts; port++) begin
      if (source[port] != None) begin
        xbar_in[port].valid  = 1'b1;
        xbar_in[port].lane   = lane_e'(rng.range(0, NumLanes - 1));
        xbar_in[port].head   = rng.chance(40);
        xbar_in[port].tail   = rng.chance(40);
        xbar_in[port].poison = rng.chance(5);
        xbar_in[port].data   = random_data();
      end
    end

    // Credit pulses only where the far end has room, takes only with a credit
    for (int out = 0; out < NumPorts; out++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        credit[out].credit[lane] = rng.chance(30) &&
          (!rx_live[out] || count[out][lane] < lane_depth(out, lane));
        credit_take[out][lane] = 1'b0;
      end
      if (rng.chance(50)) begin
        int lane;
        lane = rng.range(0, NumLanes - 1);
        if (count[out][lane] > 0) begin
          credit_take[out][lane] = 1'b1;
        end
      end
    end

    #4;

    // Output register shows last cycle's switched flit
    for (int out = 0; out < NumPorts; out++) begin
      if (out_flit[out] !== expected_flit[out]) begin
        fail($sformatf("output %0d flit %h, expected %h", out, out_flit[out], expected_flit[out]));
      end
      next_expected[out] = '0;
      if (sel[out].valid) begin
        next_expected[out] = model_switch(out, xbar_in[sel[out].in_port], sel[out]);
        next_expected[out].valid = tx_live[out];
        heads_rewritten += int'(xbar_in[sel[out].in_port].head && out != PortLocal);
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (int'(credit_state[out].count[lane]) != count[out][lane]) begin
          fail($sformatf(
               "output %0d lane %0d counts %0d credits, expected %0d",
               out,
               lane,
               credit_state[out].count[lane],
               count[out][lane]
               ));
        end
      end
    end

    // Model moves on
    for (int out = 0; out < NumPorts; out++) begin
      expected_flit[out] = next_expected[out];
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!rx_live[out]) begin
          zeroed += int'(count[out][lane] != 0);
          count[out][lane] = 0;
        end else begin
          count[out][lane] += int'(credit[out].credit[lane]) - int'(credit_take[out][lane]);
          credits_seen += int'(credit[out].credit[lane]);
        end
      end
    end
    cycle++;

    // Links: the send side follows the receive side after a settle time
    for (int out = 0; out < NumPorts; out++) begin
      if (link_rx[out] && rng.chance(1)) begin
        link_rx[out] = 1'b0;
        link_tx[out] = 1'b0;
        settle[out]  = None;
      end else if (!link_rx[out] && rng.chance(5)) begin
        link_rx[out] = 1'b1;
        settle[out]  = rng.range(1, 16);
      end else if (settle[out] > 0) begin
        settle[out]--;
        link_tx[out] = settle[out] == 0;
      end
    end
  endtask

  // Fill every lane to its depth, then drop the link
  task automatic test_fill_and_drop();
    for (int out = 0; out < NumPorts; out++) begin
      rx_live[out] = 1'b1;
      tx_live[out] = 1'b1;
      settle[out]  = None;
    end
    @(negedge clk);
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      for (int out = 0; out < NumPorts; out++) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          credit[out].credit[lane] = i < lane_depth(out, lane);
        end
      end
      sel = '0;
      xbar_in = '0;
      credit_take = '0;
    end
    @(negedge clk);
    credit = '0;
    #4;
    for (int out = 0; out < NumPorts; out++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (int'(credit_state[out].count[lane]) != lane_depth(out, lane)) begin
          fail($sformatf(
               "output %0d lane %0d filled to %0d, depth %0d",
               out,
               lane,
               credit_state[out].count[lane],
               lane_depth(
                 out, lane
               )
               ));
        end
      end
    end
    @(negedge clk);
    rx_live = '0;
    tx_live = '0;
    credit  = '1;
    repeat (2) @(negedge clk);
    #4;
    for (int out = 0; out < NumPorts; out++) begin
      if (credit_state[out] != '0) begin
        fail($sformatf("output %0d keeps credits while its link is down", out));
      end
    end
    credit = '0;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    heads_rewritten = 0;
    credits_seen = 0;
    zeroed = 0;
    rng = new(7);
    rst_n = 1'b0;
    sel = '0;
    xbar_in = '0;
    credit = '0;
    credit_take = '0;
    rx_live = '0;
    tx_live = '0;
    for (int out = 0; out < NumPorts; out++) begin
      expected_flit[out] = '0;
      settle[out] = None;
      link_rx[out] = 1'b0;
      link_tx[out] = 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        count[out][lane] = 0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_fill_and_drop();
    @(negedge clk);

    repeat (Cycles) run_cycle();
    $display("%0d heads rewritten, %0d credits counted, %0d counters zeroed by a drop",
             heads_rewritten, credits_seen, zeroed);
    if (heads_rewritten == 0 || credits_seen == 0 || zeroed == 0) begin
      fail("random run did not reach every case");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
