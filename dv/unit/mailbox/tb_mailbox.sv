// Mailbox: sends, fault reports and the RX FIFO with its credits, checked against a
// reference model
module tb_mailbox;
  import kz_pkg::*;

  localparam kz_cfg_t Cfg = KzDefaultCfg;
  localparam int unsigned Depth = Cfg.MailboxDepth;
  localparam time ClkPeriod = 10ns;
  localparam int unsigned KindDown = 0;
  localparam int unsigned KindUp = 1;

  typedef enum int unsigned {
    SeenRouted,
    SeenNeighbour,
    SeenReportDown,
    SeenReportUp,
    SeenBothPending,
    SeenSendOnClaim,
    SeenTxHeld,
    SeenRxFull,
    SeenRxHeldBack,
    SeenRxPoison,
    SeenPopAndPush,
    SeenEnableRiseFill,
    SeenEpochMove,
    NumSeen
  } seen_e;

  // Firmware message as the model expects it on port 0
  typedef struct packed {
    node_t                   dest;
    logic                    neighbour;
    port_index_t             port;
    logic [PayloadWidth-1:0] payload;
  } message_t;

  logic clk;
  logic rst_n;
  kz_node_cfg_t node_cfg;
  epoch_t current_epoch;
  net_mask_t link_live;
  kz_mbox_cmd_t cmd;
  kz_mbox_status_t status;
  kz_flit_t tx_flit;
  logic tx_ready;
  kz_flit_t rx_flit;
  logic rx_credit;
  kz_mbox_events_t events;

  kz_mailbox #(
    .Cfg     (Cfg),
    .flit_t  (kz_flit_t),
    .credit_t(kz_credit_t)
  ) u_mailbox (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .node_cfg_i     (node_cfg),
    .current_epoch_i(current_epoch),
    .link_live_i    (link_live),
    .cmd_i          (cmd),
    .status_o       (status),
    .tx_flit_o      (tx_flit),
    .tx_ready_i     (tx_ready),
    .rx_flit_i      (rx_flit),
    .rx_credit_o    (rx_credit),
    .events_o       (events)
  );

  // Receive FIFO and credit rules at the mailbox ports
  bind kz_mailbox kz_mailbox_checker #(
    .Depth(Depth)
  ) u_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_i     (enable),
    .rx_flit_i    (rx_flit_i),
    .rx_credit_i  (rx_credit_o),
    .pop_i        (cmd_i.pop),
    .status_i     (status_o),
    .pending_i    (pending_q),
    .watch_index_i('0)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  // Cycle watchdog, so a mailbox that never settles fails instead of hanging
  localparam int unsigned WatchdogCycles = 200_000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // Reference state
  message_t firmware_queue[$];
  logic [DataWidth-1:0] rx_queue[$];
  int unsigned edges[NumNetPorts][2];
  bit edge_since_arm[NumNetPorts];
  int last_report[NumNetPorts];
  net_mask_t live_model;
  int unsigned sender_credits;
  bit busy_last;
  int unsigned since_send;
  bit push_last;
  bit sent_last;
  bit report_last;
  bit enable_last;

  // Log of taken flits for the directed checks
  kz_flit_t taken_log[$];

  // Traffic settings
  int unsigned send_pct;
  int unsigned ready_pct;
  int unsigned rx_pct;
  int unsigned pop_pct;
  int unsigned link_pct;
  int unsigned epoch_pct;
  bit random_drive;

  int unsigned seen[NumSeen];
  int unsigned errors;
  int unsigned checked;

  function automatic void model_reset();
    firmware_queue.delete();
    rx_queue.delete();
    for (int p = 0; p < NumNetPorts; p++) begin
      edges[p][KindDown] = 0;
      edges[p][KindUp] = 0;
      edge_since_arm[p] = 1'b0;
      last_report[p] = -1;
    end
    live_model = '0;
    sender_credits = 0;
    busy_last = 1'b0;
    since_send = 2;
    push_last = 1'b0;
    sent_last = 1'b0;
    report_last = 1'b0;
    enable_last = 1'b0;
  endfunction

  function automatic kz_header_t header_of_flit(input kz_flit_t flit);
    return kz_header_t'(flit.data[HeaderWidth-1:0]);
  endfunction

  // A taken flit: the next firmware message, or a report the links made pending
  task automatic check_taken(input kz_flit_t flit);
    kz_header_t header;
    logic [PayloadWidth-1:0] payload;
    message_t want;
    int unsigned kind;
    int unsigned port;

    header  = header_of_flit(flit);
    payload = flit.data[DataWidth-1:HeaderWidth];
    checked++;
    taken_log.push_back(flit);

    if (flit.lane !== LaneControl || flit.head !== 1'b1 || flit.tail !== 1'b1 ||
        flit.poison !== 1'b0) begin
      $error("TX flit framing: lane %0d head %b tail %b poison %b", flit.lane, flit.head,
             flit.tail, flit.poison);
      errors++;
    end
    if (header.src !== node_cfg.self || header.hops !== '0 || header.phase !== 1'b0 ||
        header.epoch !== current_epoch || header.control !== 1'b1 || header.reinject !== 1'b0 ||
        header.eject_cause !== EjectNone || header.reserved !== '0) begin
      $error("TX header %p (epoch now %0d, self %h)", header, current_epoch, node_cfg.self);
      errors++;
    end

    // Firmware payloads have their top bit set, reports never do
    if (payload[PayloadWidth-1]) begin
      if (firmware_queue.size() == 0) begin
        $error("firmware message %h taken, none was sent", flit.data);
        errors++;
        return;
      end
      want = firmware_queue.pop_front();
      if (header.dest !== want.dest || header.neighbour !== want.neighbour ||
          header.nbr_port !== (want.neighbour ? want.port : 3'd0) || payload !== want.payload) begin
        $error("firmware message: got dest %h nbr %b port %0d payload %h, want %p", header.dest,
               header.neighbour, header.nbr_port, payload, want);
        errors++;
      end
      seen[want.neighbour?SeenNeighbour : SeenRouted]++;
      return;
    end

    if (firmware_queue.size() != 0) begin
      $error("report sent ahead of a firmware message");
      errors++;
    end
    kind = (payload[3:0] == ReportLinkDown) ? KindDown : KindUp;
    port = int'(payload[6:4]);
    if (!(payload[3:0] inside {ReportLinkDown, ReportLinkUp}) || port < 1 || port > NumNetPorts
        || payload[18:7] !== node_cfg.self || payload[PayloadWidth-1:19] !== '0 ||
        header.dest !== node_cfg.report_dest || header.neighbour !== 1'b0 ||
        header.nbr_port !== '0) begin
      $error("report layout: payload %h dest %h neighbour %b port %0d", payload, header.dest,
             header.neighbour, header.nbr_port);
      errors++;
      return;
    end
    if (edges[port-1][kind] == 0) begin
      $error("report kind %0d for port %0d with no edge to report", kind, port);
      errors++;
    end else begin
      edges[port-1][kind]--;
    end
    last_report[port-1] = int'(kind);
    seen[(kind==KindDown)?SeenReportDown : SeenReportUp]++;
  endtask

  // Late in every cycle
  task automatic monitor_cycle();
    bit armed;
    bit push;
    bit taken;

    if (!rst_n) return;

    // Status against the model
    if (status.rx_count !== 4'(rx_queue.size()) || status.rx_valid !== (rx_queue.size() != 0)
        || status.rx_data !== ((rx_queue.size() != 0) ? rx_queue[0] : '0)) begin
      $error("RX status: count %0d valid %b data %h, model holds %0d", status.rx_count,
             status.rx_valid, status.rx_data, rx_queue.size());
      errors++;
    end
    if ($isunknown(tx_flit.valid) || $isunknown(rx_credit) || $isunknown(status.tx_busy)) begin
      $error("unknown control output");
      errors++;
    end

    // Events of the cycle before, registered
    if (events.arrival !== push_last || events.sent !== sent_last ||
        events.report !== report_last) begin
      $error("events %b%b%b, want %b%b%b", events.arrival, events.sent, events.report,
             push_last, sent_last, report_last);
      errors++;
    end

    // TX
    if (tx_ready && !tx_flit.valid) begin
      $error("testbench took a flit that was not there");
      errors++;
    end
    taken = tx_flit.valid && tx_ready;
    sent_last = 1'b0;
    report_last = 1'b0;
    if (tx_flit.valid && !tx_ready) seen[SeenTxHeld]++;
    if (taken) begin
      report_last = !tx_flit.data[DataWidth-1];
      sent_last = tx_flit.data[DataWidth-1];
      check_taken(tx_flit);
    end
    if (!node_cfg.enable && !enable_last && tx_flit.valid) begin
      $error("TX flit offered while disabled");
      errors++;
    end

    // Firmware commands of this cycle
    if (cmd.send && node_cfg.enable) begin
      if (status.tx_busy && tx_flit.valid) begin
        $error("testbench sent while the holding register was full");
        errors++;
      end
      if (status.tx_busy) seen[SeenSendOnClaim]++;
      firmware_queue.push_back('{dest: cmd.dest, neighbour: cmd.neighbour, port: cmd.port,
                                 payload: cmd.payload});
    end
    if (cmd.pop && rx_queue.size() != 0) begin
      void'(rx_queue.pop_front());
      if (rx_flit.valid) seen[SeenPopAndPush]++;
    end

    // RX arrivals and credits
    push = rx_flit.valid && rx_flit.lane == LaneControl && !rx_flit.poison;
    if (push) rx_queue.push_back(rx_flit.data);
    if (rx_flit.valid && rx_flit.poison) seen[SeenRxPoison]++;
    push_last = push;
    if (rx_credit) begin
      if (!node_cfg.enable) begin
        $error("RX credit while disabled");
        errors++;
      end
      sender_credits++;
    end
    if (!node_cfg.enable) sender_credits = 0;
    if (sender_credits + rx_queue.size() > Depth) begin
      $error("credits %0d with %0d flits held, depth %0d", sender_credits, rx_queue.size(), Depth);
      errors++;
    end
    if (rx_queue.size() == Depth) seen[SeenRxFull]++;

    // Link edges while armed. Counts are an upper bound: a disarm or a disable
    // clears the RTL's pending bits, and two edges of one kind may merge.
    armed = node_cfg.enable && node_cfg.report_enable;
    for (int p = 0; p < NumNetPorts; p++) begin
      if (!armed) begin
        edge_since_arm[p] = 1'b0;
      end else if (live_model[p] && !link_live[p]) begin
        edges[p][KindDown]++;
        edge_since_arm[p] = 1'b1;
      end else if (!live_model[p] && link_live[p]) begin
        edges[p][KindUp]++;
        edge_since_arm[p] = 1'b1;
      end
      if (edges[p][KindDown] != 0 && edges[p][KindUp] != 0) seen[SeenBothPending]++;
    end
    live_model = link_live;

    // Disabling drops the held message and any message not yet taken
    if (!node_cfg.enable) firmware_queue.delete();
    if (node_cfg.enable && !enable_last && rx_queue.size() < Depth) seen[SeenEnableRiseFill]++;
    enable_last = node_cfg.enable;
    busy_last = status.tx_busy;
  endtask

  // Inputs of the next cycle, as the registers, port 0 and the links drive them
  task automatic drive_cycle();
    cmd = '0;
    cmd.payload = PayloadWidth'({$urandom(), $urandom(), $urandom()});
    cmd.dest = node_t'($urandom());
    cmd.port = port_index_t'($urandom());
    rx_flit = '0;
    rx_flit.data = {$urandom(), $urandom(), $urandom(), $urandom()};
    if (!random_drive) return;

    tx_ready = tx_flit.valid && ($urandom_range(99) < ready_pct);

    // A send decided on this cycle's status or on the one before, never closer
    // than two cycles to the last send, as APB spaces them
    since_send++;
    if (since_send >= 2 && $urandom_range(99) < send_pct &&
        (!status.tx_busy || ($urandom_range(1) == 0 && !busy_last))) begin
      firmware_send(node_t'($urandom()), $urandom_range(3) == 0, port_index_t'($urandom_range(1, 6)));
    end
    cmd.pop = status.rx_valid && ($urandom_range(99) < pop_pct);

    if (sender_credits > 0 && $urandom_range(99) < rx_pct) begin
      sender_credits--;
      rx_flit.valid  = 1'b1;
      rx_flit.lane   = LaneControl;
      rx_flit.head   = 1'b1;
      rx_flit.tail   = 1'b1;
      rx_flit.poison = $urandom_range(19) == 0;
    end else if (sender_credits == 0 && $urandom_range(99) < rx_pct) begin
      seen[SeenRxHeldBack]++;
    end

    if ($urandom_range(999) < link_pct) begin
      link_live[$urandom_range(NumNetPorts - 1)] ^= 1'b1;
    end
    if ($urandom_range(999) < epoch_pct) begin
      current_epoch = epoch_t'($urandom());
      seen[SeenEpochMove]++;
    end
  endtask

  task automatic firmware_send(input node_t dest, input bit neighbour, input port_index_t port);
    cmd.send = 1'b1;
    cmd.dest = dest;
    cmd.neighbour = neighbour;
    cmd.port = port;
    cmd.payload = PayloadWidth'({$urandom(), $urandom(), $urandom()});
    cmd.payload[PayloadWidth-1] = 1'b1;
    since_send = 0;
  endtask

  task automatic tick();
    #(ClkPeriod * 7 / 10);
    monitor_cycle();
    @(posedge clk);
    #(ClkPeriod / 10);
    drive_cycle();
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    cmd = '0;
    rx_flit = '0;
    tx_ready = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    #(ClkPeriod / 10);
    rst_n = 1'b1;
  endtask

  // Directed steps, entered just after a clock edge
  task automatic wait_taken(input int unsigned count, input int unsigned limit);
    int unsigned start;
    start = taken_log.size();
    for (int c = 0; c < limit && taken_log.size() < start + count; c++) begin
      tx_ready = tx_flit.valid;
      tick();
    end
    tx_ready = 1'b0;
    if (taken_log.size() < start + count) begin
      $error("%0d flits taken within %0d cycles, want %0d", taken_log.size() - start, limit,
             count);
      errors++;
    end
  endtask

  function automatic bit is_report(input kz_flit_t flit, input logic [3:0] kind,
                                   input int unsigned port);
    logic [PayloadWidth-1:0] payload;
    payload = flit.data[DataWidth-1:HeaderWidth];
    return !payload[PayloadWidth-1] && payload[3:0] == kind && payload[6:4] == 3'(port);
  endfunction

  task automatic expect_report(input int unsigned index, input logic [3:0] kind,
                               input int unsigned port, input string what);
    if (index >= taken_log.size() || !is_report(taken_log[index], kind, port)) begin
      $error("%s: flit %0d is not report %0d of port %0d", what, index, kind, port);
      errors++;
    end
  endtask

  // Position of the first report of one kind and port from a mark on
  function automatic int find_report(input int unsigned mark, input int unsigned port,
                                     input logic [3:0] kind);
    for (int i = mark; i < taken_log.size(); i++) begin
      if (is_report(taken_log[i], kind, port)) return i;
    end
    return -1;
  endfunction

  task automatic expect_order(input int unsigned mark, input int unsigned port,
                              input logic [3:0] first, input logic [3:0] last, input string what);
    int first_at;
    int last_at;
    first_at = find_report(mark, port, first);
    last_at  = find_report(mark, port, last);
    if (first_at < 0 || last_at < 0 || first_at > last_at) begin
      $error("%s: port %0d reports at %0d and %0d", what, port, first_at, last_at);
      errors++;
    end
  endtask

  task automatic expect_firmware(input int unsigned index, input string what);
    if (index >= taken_log.size() || !taken_log[index].data[DataWidth-1]) begin
      $error("%s: flit %0d is not a firmware message", what, index);
      errors++;
    end
  endtask

  task automatic quiet(input int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic rx_send(input bit poison, input kz_pkg::lane_e lane);
    if (sender_credits == 0 && lane == LaneControl) begin
      $error("directed RX send without a credit");
      errors++;
    end
    if (lane == LaneControl) sender_credits--;
    rx_flit.valid  = 1'b1;
    rx_flit.lane   = lane;
    rx_flit.head   = 1'b1;
    rx_flit.tail   = 1'b1;
    rx_flit.poison = poison;
    tick();
  endtask

  task automatic pop();
    cmd.pop = 1'b1;
    tick();
  endtask

  // At rest every report has gone out and the last one of a port gives its state
  task automatic check_settled();
    if (status.tx_busy || firmware_queue.size() != 0) begin
      $error("TX not settled: busy %b, %0d firmware messages left", status.tx_busy,
             firmware_queue.size());
      errors++;
    end
    for (int p = 0; p < NumNetPorts; p++) begin
      if (edge_since_arm[p] && last_report[p] != (link_live[p] ? KindUp : KindDown)) begin
        $error("port %0d is %s, last report kind %0d", p + 1, link_live[p] ? "up" : "down",
               last_report[p]);
        errors++;
      end
    end
    if (node_cfg.enable && sender_credits + rx_queue.size() != Depth) begin
      $error("credits %0d and %0d flits held at rest, depth %0d", sender_credits,
             rx_queue.size(), Depth);
      errors++;
    end
  endtask

  initial begin
    int unsigned mark;
    errors = 0;
    checked = 0;
    for (int s = 0; s < NumSeen; s++) seen[s] = 0;
    random_drive = 1'b0;
    node_cfg = '0;
    node_cfg.self = node_t'(12'h215);
    node_cfg.report_dest = node_t'(12'h000);
    current_epoch = 4'd5;
    link_live = '0;
    cmd = '0;
    rx_flit = '0;
    tx_ready = 1'b0;
    apply_reset();
    quiet(5);

    // Nothing moves while disabled
    if (tx_flit.valid || rx_credit || status.tx_busy) begin
      $error("mailbox active while disabled");
      errors++;
    end

    // Enable: the free slots come back as credits, one a cycle
    node_cfg.enable = 1'b1;
    quiet(Depth + 3);
    if (sender_credits != Depth) begin
      $error("%0d credits after enable, want %0d", sender_credits, Depth);
      errors++;
    end

    // Routed and neighbour messages
    mark = taken_log.size();
    firmware_send(node_t'(12'h321), 1'b0, 3'd4);
    tick();
    quiet(2);
    if (!status.tx_busy || !tx_flit.valid) begin
      $error("sent message not held");
      errors++;
    end
    wait_taken(1, 5);
    firmware_send(node_t'(12'h7A0), 1'b1, 3'd6);
    tick();
    wait_taken(1, 5);
    expect_firmware(mark, "routed message");
    expect_firmware(mark + 1, "neighbour message");

    // Reports only with report_enable
    link_live = 6'b111111;
    quiet(10);
    if (tx_flit.valid) begin
      $error("report without report_enable");
      errors++;
    end
    node_cfg.report_enable = 1'b1;
    quiet(2);
    mark = taken_log.size();
    link_live[2] = 1'b0;
    tick();
    wait_taken(1, 10);
    expect_report(mark, ReportLinkDown, 3, "link fall");
    link_live[2] = 1'b1;
    tick();
    wait_taken(1, 10);
    expect_report(mark + 1, ReportLinkUp, 3, "link rise");

    // A port that bounced reports its present state last
    mark = taken_log.size();
    link_live[0] = 1'b0;
    tick();
    link_live[0] = 1'b1;
    tick();
    link_live[5] = 1'b0;
    tick();
    tick();
    link_live[5] = 1'b1;
    tick();
    link_live[5] = 1'b0;
    quiet(3);
    wait_taken(4, 30);
    expect_order(mark, 1, ReportLinkDown, ReportLinkUp, "bounce that ends up");
    expect_order(mark, 6, ReportLinkUp, ReportLinkDown, "bounce that ends down");
    check_settled();

    // Firmware first: a send in the cycle the register frees, or one cycle later on
    // the status of that cycle, goes ahead of a pending report
    for (int lag = 0; lag < 2; lag++) begin
      mark = taken_log.size();
      firmware_send(node_t'(12'h111), 1'b0, 3'd0);
      tick();
      quiet(2);
      link_live[3] = 1'b0;
      tick();
      link_live[3] = 1'b1;
      quiet(4);
      tx_ready = 1'b1;
      tick();
      tx_ready = 1'b0;
      if (lag == 1) tick();
      firmware_send(node_t'(12'h222), 1'b0, 3'd0);
      tick();
      wait_taken(3, 20);
      expect_firmware(mark, "held message");
      expect_firmware(mark + 1, "send as the register frees");
      expect_report(mark + 2, ReportLinkDown, 4, "first pending report after the sends");
      expect_report(mark + 3, ReportLinkUp, 4, "last pending report after the sends");
    end
    check_settled();

    // RX: fill, full, held back, pop returns one credit
    for (int i = 0; i < Depth; i++) rx_send(1'b0, LaneControl);
    quiet(3);
    if (sender_credits != 0 || status.rx_count != 4'(Depth)) begin
      $error("full RX: count %0d, credits %0d", status.rx_count, sender_credits);
      errors++;
    end
    pop();
    quiet(3);
    if (sender_credits != 1) begin
      $error("%0d credits after one pop, want 1", sender_credits);
      errors++;
    end
    pop();
    rx_send(1'b0, LaneControl);
    quiet(2);
    rx_send(1'b1, LaneControl);
    quiet(3);
    pop();
    rx_send(1'b0, LaneAdaptive);
    quiet(4);
    if (sender_credits != 2 || status.rx_count != 4'(Depth - 2)) begin
      $error("after poison and pops: credits %0d count %0d", sender_credits, status.rx_count);
      errors++;
    end

    // Disable keeps the held flits, and enable gives back exactly the free slots
    node_cfg.enable = 1'b0;
    quiet(5);
    node_cfg.enable = 1'b1;
    quiet(Depth + 2);
    check_settled();
    while (status.rx_valid) pop();
    quiet(Depth + 2);
    check_settled();

    // Random traffic, links, enables and resets
    for (int round = 0; round < 40; round++) begin
      send_pct = $urandom_range(0, 60);
      ready_pct = $urandom_range(10, 100);
      rx_pct = $urandom_range(0, 100);
      pop_pct = $urandom_range(0, 100);
      link_pct = $urandom_range(0, 100);
      epoch_pct = $urandom_range(0, 50);
      node_cfg.report_enable = $urandom_range(3) != 0;
      node_cfg.report_dest = node_t'($urandom());
      node_cfg.self = node_t'($urandom());
      random_drive = 1'b1;
      if ($urandom_range(4) == 0) begin
        apply_reset();
        link_live = '0;
      end
      node_cfg.enable = 1'b1;
      quiet(300);
      if ($urandom_range(3) == 0) begin
        node_cfg.enable = 1'b0;
        quiet($urandom_range(1, 5));
        node_cfg.enable = 1'b1;
        quiet(200);
      end
      if ($urandom_range(3) == 0) begin
        node_cfg.report_enable = !node_cfg.report_enable;
        quiet(100);
      end

      // Settle: no more sends or arrivals, everything taken and popped
      send_pct = 0;
      rx_pct = 0;
      link_pct = 0;
      ready_pct = 100;
      pop_pct = 100;
      quiet(60);
      check_settled();
    end

    for (int s = 0; s < NumSeen; s++) begin
      seen_e kind;
      kind = seen_e'(s);
      if (seen[s] == 0) begin
        $error("case %s never seen", kind.name());
        errors++;
      end
    end
    $display("%0d TX flits checked", checked);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
