// Network tests on link layers, selected by +test=NAME

class kz_tb_tests_link extends kz_tb_tests_long;
  // Link layer counters, by bit of kz_ll_events_t
  localparam int CntCrcErrors = 0;
  localparam int CntNakSent = 1;
  localparam int CntNakReceived = 2;
  localparam int CntReplayNak = 3;
  localparam int CntReplayTimer = 4;
  localparam int CntRetrainLane = 5;
  localparam int CntRetrainError = 6;
  localparam int CntRetrainPartner = 9;
  localparam int CntDownFirst = 10;
  localparam int CntDownLast = 15;
  localparam int CntWidthChanges = 16;

  // Defaults of TEST_TIME and of the specification's figures
  localparam int unsigned TestTime = 64;
  localparam int unsigned ResumeLimit = TestTime + 128;
  localparam int unsigned DropLimit = 64;

  kz_tb_link_layers links;

  function new(kz_tb_env env);
    super.new(env);
    links = env.links;
  endfunction

  static function bit has(string name);
    return name inside {"link_uniform", "link_latency", "link_lane_death", "link_lane_silent",
                        "link_bit_errors", "link_cable_death", "link_direction_death", "link_reset"};
  endfunction

  task run_link(string name);
    this.name = name;
    case (name)
      "link_uniform": link_uniform();
      "link_latency": link_latency();
      "link_lane_death": link_lane_death();
      "link_lane_silent": link_lane_silent();
      "link_bit_errors": link_bit_errors();
      "link_cable_death": link_fault("cable");
      "link_direction_death": link_fault("direction");
      "link_reset": link_fault("reset");
      default: kz_tb_pkg::tb_error($sformatf("no link test named '%s'", name));
    endcase
  endtask

  // Registers of one link layer, through the firmware's link tasks
  task link_status(int link_end, output bit [31:0] status);
    env.firmware.link_status(links.node_of_end[link_end], links.port_of_end[link_end],
                             links.apb[link_end], status);
  endtask

  task link_counter(int link_end, int counter, output int unsigned value);
    bit [31:0] data;
    env.firmware.link_counter(links.node_of_end[link_end], links.port_of_end[link_end],
                              links.apb[link_end], counter, data);
    value = data;
  endtask

  task counter_total(int counter, int ends[$], output longint unsigned total);
    links.counter_total(env.firmware, counter, ends, total);
  endtask

  function string end_text(int link_end);
    return $sformatf("%03h port %0d", links.node_of_end[link_end], links.port_of_end[link_end]);
  endfunction

  static function string width_text(bit [1:0] width);
    case (width)
      2'd3: return "x4";
      2'd2: return "x2";
      2'd1: return "x1";
      default: return "none";
    endcase
  endfunction

  // Width and lanes in use for a mask of good lanes, as the specification's width table gives
  static function bit [1:0] width_of(bit [3:0] mask);
    case ($countones(mask))
      4: return 2'd3;
      2, 3: return 2'd2;
      1: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  static function bit [3:0] lanes_of(bit [3:0] mask);
    bit [3:0] lanes = '0;
    int wanted = $countones(mask) == 3 ? 2 : $countones(mask);
    for (int lane = 0; lane < 4; lane++)
      if (mask[lane] && $countones(lanes) < wanted) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  // Link layer counters over the whole network, printed for the report
  task report_link_counters(string test);
    int every[$];
    longint unsigned crc, nak_sent, nak_received, replay_nak, replay_timer, retrain_lane,
        retrain_error, retrain_partner, widths, downs = 0;
    counter_total(CntCrcErrors, every, crc);
    counter_total(CntNakSent, every, nak_sent);
    counter_total(CntNakReceived, every, nak_received);
    counter_total(CntReplayNak, every, replay_nak);
    counter_total(CntReplayTimer, every, replay_timer);
    counter_total(CntRetrainLane, every, retrain_lane);
    counter_total(CntRetrainError, every, retrain_error);
    counter_total(CntRetrainPartner, every, retrain_partner);
    counter_total(CntWidthChanges, every, widths);
    for (int counter = CntDownFirst; counter <= CntDownLast; counter++) begin
      longint unsigned count;
      counter_total(counter, every, count);
      downs += count;
    end
    $display("RESULT %s link_counters crc_errors %0d nak_sent %0d nak_received %0d replay_nak %0d replay_timer %0d retrain_lane %0d retrain_error %0d retrain_partner %0d width_changes %0d downs %0d",
             test, crc, nak_sent, nak_received, replay_nak, replay_timer, retrain_lane,
             retrain_error, retrain_partner, widths, downs);
    $display("RESULT %s link_up skew largest at a rise %0d at a drop %0d", test,
             kz_tb_pkg::link_rise_skew_max, kz_tb_pkg::link_fall_skew_max);
  endtask

  function int unsigned falls_total();
    int unsigned total = 0;
    foreach (links.apb[link_end]) total += kz_tb_pkg::link_falls[link_end];
    return total;
  endfunction

  // Uniform random traffic with no fault, measured over a window as the throughput test does
  task link_uniform();
    int warmup = plusarg("warmup", 1000);
    int window = plusarg("window", 2000);
    real offered, accepted, mean_latency;
    start();
    env.set_gaps(0);
    env.set_ready(100);
    env.load_milli = plusarg("load", 500);
    env.generating = 1;
    env.wait_cycles(warmup);
    scoreboard.window_flits = 0;
    scoreboard.window_packets = 0;
    scoreboard.window_latency_sum = 0;
    scoreboard.window_latency_max = 0;
    scoreboard.measuring = 1;
    env.wait_cycles(window);
    scoreboard.measuring = 0;
    offered = env.load_milli / 1000.0;
    accepted = real'(scoreboard.window_flits) / (env.count * window);
    mean_latency = scoreboard.window_packets == 0 ? 0.0 :
        real'(scoreboard.window_latency_sum) / scoreboard.window_packets;
    $display("RESULT link_uniform offered %0.3f accepted %0.3f target %0.3f mean_latency %0.1f max_latency %0d",
             offered, accepted, offered, mean_latency, scoreboard.window_latency_max);
    if (accepted < offered)
      kz_tb_pkg::tb_error($sformatf("link_uniform: accepted %0.3f flits/node/cycle at %0.3f offered",
                                    accepted, offered));
    env.finish_traffic(20000);
    report_link_counters("link_uniform");
    if (falls_total() != 0)
      kz_tb_pkg::tb_error($sformatf("link_uniform: link_up fell %0d times without a fault", falls_total()));
    links.check_status(env.firmware);
  endtask

  // One packet at a time. The router's share of a hop is checked at 4 cycles, given the link's
  // 3 + P, and the link layer's share is measured at the pins.
  task link_latency();
    int unsigned plain = 0, share_total = 0, phy_total = 0, hops = 0;
    real share_mean, phy_mean;
    start();
    env.set_gaps(0);
    env.set_ready(100);
    scoreboard.check_hop_latency = 1;
    kz_tb_pkg::link_latency_on = 1;
    repeat (plusarg("packets", 40)) begin
      int src, dest;
      kz_tb_packet packet;
      do begin
        src = env.topo.nodes[$urandom_range(env.count - 1)];
        dest = env.topo.nodes[$urandom_range(env.count - 1)];
      end while (env.topo.torus_distance(src, dest) < 2);
      packet = env.send(env.index(src), dest, $urandom_range(9, 1));
      wait_finished(packet, 2000);
      env.wait_cycles(8);
    end
    kz_tb_pkg::link_latency_on = 0;

    foreach (scoreboard.hop_latency_plain[l]) plain += scoreboard.hop_latency_plain[l];
    foreach (kz_tb_pkg::link_latency_share[l]) begin
      hops += kz_tb_pkg::link_latency_share[l];
      share_total += l * kz_tb_pkg::link_latency_share[l];
    end
    foreach (kz_tb_pkg::link_latency_phy[p]) phy_total += p * kz_tb_pkg::link_latency_phy[p];
    share_mean = hops == 0 ? 0.0 : real'(share_total) / hops;
    phy_mean = hops == 0 ? 0.0 : real'(phy_total) / hops;
    $display("RESULT link_latency router_hops %0d router:%s link_layer:%s phy:%s",
             plain, scoreboard.latency_text(scoreboard.hop_latency_plain),
             scoreboard.latency_text(kz_tb_pkg::link_latency_share),
             scoreboard.latency_text(kz_tb_pkg::link_latency_phy));
    $display("RESULT link_latency per_hop router 4 link_layer %0.2f phy %0.2f total %0.2f",
             share_mean, phy_mean, 4.0 + share_mean + phy_mean);
    if (plain < 10) kz_tb_pkg::tb_error($sformatf("link_latency: only %0d hops measured", plain));
    foreach (kz_tb_pkg::link_latency_share[l])
      if (l != 3)
        kz_tb_pkg::tb_error($sformatf("link_latency: %0d heads crossed a link layer in %0d cycles plus the PHY's, expected 3",
                                      kz_tb_pkg::link_latency_share[l], l));
    env.finish_traffic(2000);
  endtask

  // The direction that carried the most flits over the given cycles
  task busiest_end(int unsigned cycles, output int busiest);
    int unsigned counted[int];
    int unsigned most = 0;
    foreach (links.apb[link_end]) counted[link_end] = env.net.flits[link_end];
    env.wait_cycles(cycles);
    busiest = -1;
    foreach (links.apb[link_end])
      if (env.net.flits[link_end] - counted[link_end] >= most) begin
        most = env.net.flits[link_end] - counted[link_end];
        busiest = link_end;
      end
  endtask

  function int far_end(int link_end);
    int port = link_end % kz_pkg::NumNetPorts + 1;
    int peer = env.topo.neighbour(env.topo.nodes[link_end / kz_pkg::NumNetPorts], port);
    return env.link_end(env.index(peer), kz_topology::opposite(port));
  endfunction

  // The longest pause in arrivals after the cycle given ends with the first flit at the new
  // width
  function int unsigned resume_after(int unsigned death_cycle);
    int unsigned last = death_cycle;
    int unsigned longest = 0;
    int unsigned resume = 0;
    foreach (kz_tb_pkg::link_watch_cycles[k]) begin
      int unsigned at = kz_tb_pkg::link_watch_cycles[k];
      if (at < death_cycle) continue;
      if (at - last > longest) begin
        longest = at - last;
        resume = at;
      end
      last = at;
    end
    return resume > death_cycle ? resume - death_cycle : 0;
  endfunction

  // Lanes of one direction of a busy link die loudly, one after another, under traffic. The
  // link retrains at the narrower width and the routers see nothing of it.
  task link_lane_death();
    int deaths = plusarg("lanes", 2);
    int unsigned gap = plusarg("gap", 600);
    int sender, receiver;
    bit [3:0] good = 4'hF;
    bit [1:0] width_before = 2'd3;
    int unsigned width_changes_expected = 0;
    int unsigned longest_resume = 0;
    int live_ends = 0;
    start_epoch();
    traffic(plusarg("load", 300), 90, 10);
    busiest_end(plusarg("warmup", 500), sender);
    receiver = far_end(sender);
    kz_tb_pkg::link_watch_end = sender;
    $display("lane death: direction from %s to %s, the busiest over the warmup", end_text(sender),
             end_text(receiver));

    for (int k = 0; k < deaths; k++) begin
      bit [31:0] sender_status, receiver_status;
      int lane;
      int unsigned death_cycle, resume, waited = 0;
      int unsigned changes_sender, changes_receiver;

      // The first lane at random, later ones among the lanes in use, so that each forces a retrain
      link_status(sender, sender_status);
      do lane = $urandom_range(3);
      while (!good[lane] || (k > 0 && !sender_status[8+lane]));
      death_cycle = env.net.cycle;
      kz_tb_pkg::phy_vif[sender].lane_mode[lane] = kz_link_tb_defs_pkg::LaneLoud;
      good[lane] = 1'b0;
      if (width_of(good) != width_before) width_changes_expected++;
      width_before = width_of(good);

      // Until both ends are Active on the lanes left
      do begin
        env.wait_cycles(16);
        waited += 16;
        link_status(sender, sender_status);
        link_status(receiver, receiver_status);
      end while (waited < 2000 && !(sender_status[2:0] == 3'd3 && receiver_status[2:0] == 3'd3 &&
                                   sender_status[11:8] == lanes_of(good)));
      env.wait_cycles(gap);
      link_counter(sender, CntWidthChanges, changes_sender);
      link_counter(receiver, CntWidthChanges, changes_receiver);
      resume = resume_after(death_cycle);
      if (resume > longest_resume) longest_resume = resume;
      $display("RESULT link_lane_death lane %0d died at cycle %0d, traffic at %0s on lanes %04b after %0d cycles (limit %0d), STATUS %08h and %08h, WIDTH_CHANGES %0d and %0d",
               lane, death_cycle, width_text(sender_status[5:4]), sender_status[11:8], resume,
               ResumeLimit, sender_status, receiver_status, changes_sender, changes_receiver);
      if (sender_status[5:4] != width_of(good) || sender_status[11:8] != lanes_of(good) ||
          receiver_status[7:6] != width_of(good) || receiver_status[15:12] != lanes_of(good))
        kz_tb_pkg::tb_error($sformatf("link_lane_death: STATUS %08h at the sender and %08h at the receiver, expected %0s on lanes %04b",
                                      sender_status, receiver_status, width_text(width_of(good)),
                                      lanes_of(good)));
      if (sender_status[7:6] != 2'd3 || receiver_status[5:4] != 2'd3)
        kz_tb_pkg::tb_error($sformatf("link_lane_death: the reverse direction left x4, STATUS %08h and %08h",
                                      sender_status, receiver_status));
      if (changes_sender != width_changes_expected || changes_receiver != width_changes_expected)
        kz_tb_pkg::tb_error($sformatf("link_lane_death: WIDTH_CHANGES %0d at the sender and %0d at the receiver, expected %0d",
                                      changes_sender, changes_receiver, width_changes_expected));
      if (resume == 0 || resume > ResumeLimit)
        kz_tb_pkg::tb_error($sformatf("link_lane_death: traffic came back %0d cycles after the lane died, limit %0d",
                                      resume, ResumeLimit));
    end

    kz_tb_pkg::link_watch_end = -1;
    finish_epoch(20000, 0);
    report_link_counters("link_lane_death");
    $display("RESULT link_lane_death lanes %0d longest_resume %0d delivered %0d lost %0d truncated %0d drained %0d reports %0d link_up_falls %0d",
             deaths, longest_resume, scoreboard.delivered, scoreboard.lost,
             scoreboard.truncations, scoreboard.drains, scoreboard.reports, falls_total());

    // The bring-up gives one link-up report per live link end, and nothing after it may report
    foreach (links.apb[link_end])
      if (env.topo.link_ok(links.node_of_end[link_end], links.port_of_end[link_end])) live_ends++;
    if (scoreboard.truncations != 0 || scoreboard.drains != 0 || scoreboard.reports != live_ends ||
        reports_of(links.node_of_end[sender], links.port_of_end[sender], kz_pkg::ReportLinkDown, 0) != 0)
      kz_tb_pkg::tb_error($sformatf("link_lane_death: %0d packets truncated, %0d drained, %0d fault reports for %0d live link ends",
                                    scoreboard.truncations, scoreboard.drains, scoreboard.reports,
                                    live_ends));
    if (kz_tb_pkg::link_falls[sender] != 0 || kz_tb_pkg::link_falls[receiver] != 0)
      kz_tb_pkg::tb_error($sformatf("link_lane_death: link_up fell %0d times at the sender and %0d at the receiver",
                                    kz_tb_pkg::link_falls[sender], kz_tb_pkg::link_falls[receiver]));
  endtask

  // One lane of a busy direction dies silently under traffic, with garbage on it and valid and
  // lane_ok high. The receiver finds it by its error rate and retrains at the narrower width,
  // and the routers see nothing of it.
  task link_lane_silent();
    int unsigned limit = plusarg("limit", 4000);
    int unsigned gap = plusarg("gap", 600);
    int sender, receiver, lane;
    bit [3:0] good = 4'hF;
    bit [31:0] sender_status, receiver_status;
    int unsigned death_cycle, resume, waited = 0;
    int unsigned changes_sender, changes_receiver, retrain_error, retrain_partner, crc_errors;
    int live_ends = 0;
    start_epoch();
    traffic(plusarg("load", 300), 90, 10);
    busiest_end(plusarg("warmup", 500), sender);
    receiver = far_end(sender);
    kz_tb_pkg::link_watch_end = sender;
    lane = $urandom_range(3);
    $display("silent lane death: lane %0d of the direction from %s to %s, the busiest over the warmup",
             lane, end_text(sender), end_text(receiver));

    death_cycle = env.net.cycle;
    kz_tb_pkg::phy_vif[sender].lane_mode[lane] = kz_link_tb_defs_pkg::LaneSilent;
    good[lane] = 1'b0;

    // Until both ends are Active on the lanes left
    do begin
      env.wait_cycles(16);
      waited += 16;
      link_status(sender, sender_status);
      link_status(receiver, receiver_status);
    end while (waited < limit && !(sender_status[2:0] == 3'd3 && receiver_status[2:0] == 3'd3 &&
                                 sender_status[11:8] == lanes_of(good)));
    env.wait_cycles(gap);
    link_status(sender, sender_status);
    link_status(receiver, receiver_status);
    link_counter(sender, CntWidthChanges, changes_sender);
    link_counter(receiver, CntWidthChanges, changes_receiver);
    link_counter(receiver, CntRetrainError, retrain_error);
    link_counter(sender, CntRetrainPartner, retrain_partner);
    link_counter(receiver, CntCrcErrors, crc_errors);
    resume = resume_after(death_cycle);
    $display("RESULT link_lane_silent lane %0d died at cycle %0d, traffic at %0s on lanes %04b after %0d cycles (limit %0d), STATUS %08h and %08h, WIDTH_CHANGES %0d and %0d, RETRAIN_ERROR %0d at the receiver, RETRAIN_PARTNER %0d at the sender, CRC_ERRORS %0d at the receiver",
             lane, death_cycle, width_text(sender_status[5:4]), sender_status[11:8], resume,
             ResumeLimit, sender_status, receiver_status, changes_sender, changes_receiver,
             retrain_error, retrain_partner, crc_errors);
    if (sender_status[5:4] != width_of(good) || sender_status[11:8] != lanes_of(good) ||
        receiver_status[7:6] != width_of(good) || receiver_status[15:12] != lanes_of(good))
      kz_tb_pkg::tb_error($sformatf("link_lane_silent: STATUS %08h at the sender and %08h at the receiver, expected %0s on lanes %04b",
                                    sender_status, receiver_status, width_text(width_of(good)),
                                    lanes_of(good)));
    if (sender_status[7:6] != 2'd3 || receiver_status[5:4] != 2'd3)
      kz_tb_pkg::tb_error($sformatf("link_lane_silent: the reverse direction left x4, STATUS %08h and %08h",
                                    sender_status, receiver_status));
    if (changes_sender != 1 || changes_receiver != 1)
      kz_tb_pkg::tb_error($sformatf("link_lane_silent: WIDTH_CHANGES %0d at the sender and %0d at the receiver, expected 1",
                                    changes_sender, changes_receiver));
    if (retrain_error != 1 || retrain_partner != 1)
      kz_tb_pkg::tb_error($sformatf("link_lane_silent: RETRAIN_ERROR %0d at the receiver and RETRAIN_PARTNER %0d at the sender, expected 1 each",
                                    retrain_error, retrain_partner));
    if (resume == 0 || resume > ResumeLimit)
      kz_tb_pkg::tb_error($sformatf("link_lane_silent: traffic came back %0d cycles after the lane died, limit %0d",
                                    resume, ResumeLimit));

    kz_tb_pkg::link_watch_end = -1;
    finish_epoch(20000, 0);
    report_link_counters("link_lane_silent");
    $display("RESULT link_lane_silent delivered %0d lost %0d truncated %0d drained %0d reports %0d link_up_falls %0d",
             scoreboard.delivered, scoreboard.lost, scoreboard.truncations, scoreboard.drains,
             scoreboard.reports, falls_total());

    // The bring-up gives one link-up report per live link end, and nothing after it may report
    foreach (links.apb[link_end])
      if (env.topo.link_ok(links.node_of_end[link_end], links.port_of_end[link_end])) live_ends++;
    if (scoreboard.truncations != 0 || scoreboard.drains != 0 || scoreboard.reports != live_ends ||
        reports_of(links.node_of_end[sender], links.port_of_end[sender], kz_pkg::ReportLinkDown, 0) != 0)
      kz_tb_pkg::tb_error($sformatf("link_lane_silent: %0d packets truncated, %0d drained, %0d fault reports for %0d live link ends",
                                    scoreboard.truncations, scoreboard.drains, scoreboard.reports,
                                    live_ends));
    if (falls_total() != 0)
      kz_tb_pkg::tb_error($sformatf("link_lane_silent: link_up fell %0d times, %0d at the sender and %0d at the receiver",
                                    falls_total(), kz_tb_pkg::link_falls[sender],
                                    kz_tb_pkg::link_falls[receiver]));
  endtask

  // Random bit errors on every direction under traffic: replays hide every one of them. Each
  // PHY model draws the errors of its direction from its own random stream.
  task link_bit_errors();
    int unsigned ppm = plusarg("flit_error_ppm", 1000);
    int unsigned cycles = plusarg("cycles", 3000);
    int every[$];
    longint unsigned crc, replay_nak, replay_timer;
    int unsigned corrupted = 0;
    start_epoch();
    traffic(plusarg("load", 300), 90, 10);
    foreach (links.apb[link_end]) kz_tb_pkg::phy_vif[link_end].flit_error_ppm = ppm;
    env.wait_cycles(cycles);
    foreach (links.apb[link_end]) kz_tb_pkg::phy_vif[link_end].flit_error_ppm = 0;
    env.wait_cycles(100);
    finish_epoch(20000, 0);
    foreach (links.apb[link_end]) corrupted += kz_tb_pkg::phy_vif[link_end].corrupted_flits;
    counter_total(CntCrcErrors, every, crc);
    counter_total(CntReplayNak, every, replay_nak);
    counter_total(CntReplayTimer, every, replay_timer);
    report_link_counters("link_bit_errors");
    $display("RESULT link_bit_errors flit_error_ppm %0d corrupted_flits %0d crc_errors %0d replay_nak %0d replay_timer %0d delivered %0d lost %0d link_up_falls %0d",
             ppm, corrupted, crc, replay_nak, replay_timer, scoreboard.delivered, scoreboard.lost,
             falls_total());
    if (crc != corrupted)
      kz_tb_pkg::tb_error($sformatf("link_bit_errors: CRC_ERRORS %0d over the network, the PHY models corrupted %0d flits",
                                    crc, corrupted));
    if (corrupted > 0 && replay_nak + replay_timer == 0)
      kz_tb_pkg::tb_error("link_bit_errors: no replay counted");
    if (falls_total() != 0)
      kz_tb_pkg::tb_error($sformatf("link_bit_errors: link_up fell %0d times", falls_total()));
    links.check_status(env.firmware);
  endtask

  // Until both ends of the link show this link_up, or the limit; returns the cycles waited
  task wait_link_up(int link_end, bit up, int unsigned limit, output int unsigned waited);
    waited = 0;
    while (waited < limit && !(env.net.link_up[link_end] === up &&
                               env.net.link_up[far_end(link_end)] === up)) begin
      env.wait_cycles(1);
      waited++;
    end
  endtask

  // Fault reports of this link that reached the firmware's node since the cycle given
  function int reports_of(int node, int port, bit [3:0] kind, int unsigned since);
    int peer = env.topo.neighbour(node, port);
    int count = 0;
    foreach (fw.inbox[k]) begin
      kz_fw_message message = fw.inbox[k];
      if (message.cycle < since || message.kind() != kind) continue;
      if ((message.report_node() == node && message.report_port() == port) ||
          (message.report_node() == peer && message.report_port() == kz_topology::opposite(port)))
        count++;
    end
    return count;
  endfunction

  // A cable dies (or one direction of it, or one link layer is reset) at a random cycle under
  // traffic. Firmware learns it from the routers' fault reports and takes the link out of the
  // tables, and takes it back when the cable returns.
  task link_fault(string kind);
    int cycles = plusarg("cycles", 3000);
    int unsigned hold = plusarg("hold", 200);
    int unsigned fault_cycle, fall_wait, return_cycle, rise_wait;
    int unsigned changes_before, falls_before[2], rises_before[2];
    int down_reports, up_reports;
    int fall_skew, rise_skew;
    int node, port, index, near_end, other_end;
    int unsigned longest_commit, longest_retire;
    int wraps;
    start_epoch();
    traffic(plusarg("load", 300), 90, 10);
    env.wait_cycles($urandom_range(plusarg("fault_after", 1000), 300));

    if (!pick_link(node, port)) begin
      kz_tb_pkg::tb_error("link_fault: no link can fail without splitting the network");
      return;
    end
    index = env.index(node);
    near_end = env.link_end(index, port);
    other_end = far_end(near_end);
    falls_before = '{kz_tb_pkg::link_falls[near_end], kz_tb_pkg::link_falls[other_end]};
    rises_before = '{kz_tb_pkg::link_rises[near_end], kz_tb_pkg::link_rises[other_end]};

    // The fault
    fault_cycle = env.net.cycle;
    note_event("link_down");
    $display("cycle %0d: %0s fault on the link from %s to %s", fault_cycle, kind,
             end_text(near_end), end_text(other_end));
    case (kind)
      "cable": fail_link(node, port);
      "direction": begin
        env.topo.fail_link(node, port);
        for (int lane = 0; lane < 4; lane++)
          kz_tb_pkg::phy_vif[near_end].lane_mode[lane] = kz_link_tb_defs_pkg::LaneLoud;
      end
      default: begin
        env.topo.fail_link(node, port);
        kz_tb_pkg::link_vif[near_end].rst_n <= 1'b0;
      end
    endcase
    wait_link_up(near_end, 1'b0, 1000, fall_wait);
    if (fall_wait > DropLimit)
      kz_tb_pkg::tb_error($sformatf("link_fault: link_up low at both ends %0d cycles after the fault, limit %0d",
                                    fall_wait, DropLimit));

    // While one direction still works, the two ends drop within the specification's skew. The
    // link monitors record an edge at the clock edge after it, so the skew is read a cycle later.
    env.wait_cycles(1);
    fall_skew = int'(kz_tb_pkg::link_fall_cycle[near_end]) - int'(kz_tb_pkg::link_fall_cycle[other_end]);
    if (fall_skew < 0) fall_skew = -fall_skew;
    if (kind != "cable" && fall_skew > 8)
      kz_tb_pkg::tb_error($sformatf("link_fault: link_up fell %0d cycles apart at the two ends", fall_skew));
    changes_before = fw.changes_done;
    if (kind == "reset") begin
      env.wait_cycles(hold);
      kz_tb_pkg::link_vif[near_end].rst_n <= 1'b1;
      env.wait_cycles(1);
    end
    wait_learned(plusarg("settle_limit", 20000));
    if (fw.changes_done == changes_before)
      kz_tb_pkg::tb_error("link_fault: firmware made no change for the link that went down");

    // The cable comes back
    return_cycle = env.net.cycle;
    note_event("link_up");
    $display("cycle %0d: the link from %s comes back", return_cycle, end_text(near_end));
    case (kind)
      "cable": restore_link(node, port);
      "direction": begin
        env.topo.restore_link(node, port);
        for (int lane = 0; lane < 4; lane++)
          kz_tb_pkg::phy_vif[near_end].lane_mode[lane] = kz_link_tb_defs_pkg::LaneAlive;
      end
      default: begin
        env.topo.restore_link(node, port);
        env.firmware.enable_link(node, port, links.apb[near_end]);
      end
    endcase
    wait_link_up(near_end, 1'b1, 4000, rise_wait);
    if (env.net.link_up[near_end] !== 1'b1 || env.net.link_up[other_end] !== 1'b1)
      kz_tb_pkg::tb_error($sformatf("link_fault: link_up not back at both ends %0d cycles after the return",
                                    rise_wait));
    env.wait_cycles(1);
    rise_skew = int'(kz_tb_pkg::link_rise_cycle[near_end]) - int'(kz_tb_pkg::link_rise_cycle[other_end]);
    if (rise_skew < 0) rise_skew = -rise_skew;
    wait_learned(plusarg("settle_limit", 20000));
    if (env.net.cycle < cycles) env.wait_cycles(cycles - env.net.cycle);

    finish_epoch(20000, 1);
    check_current_banks();
    report_changes(name, longest_commit, longest_retire, wraps);
    report_link_counters(name);
    down_reports = reports_of(node, port, kz_pkg::ReportLinkDown, fault_cycle);
    up_reports = reports_of(node, port, kz_pkg::ReportLinkUp, return_cycle);
    $display("RESULT %s %0s at cycle %0d link_up low at both ends after %0d cycles (skew %0d), back %0d cycles after the return (skew %0d), reports down %0d up %0d, changes %0d, to_last_commit %0d to_retire %0d, delivered %0d lost %0d (truncated %0d drained %0d)",
             name, kind, fault_cycle, fall_wait, fall_skew, rise_wait, rise_skew, down_reports, up_reports,
             fw.changes_done, longest_commit, longest_retire, scoreboard.delivered,
             scoreboard.lost, scoreboard.truncations, scoreboard.drains);
    if (down_reports == 0 || up_reports == 0)
      kz_tb_pkg::tb_error($sformatf("link_fault: %0d link-down and %0d link-up reports of the link reached the firmware's node",
                                    down_reports, up_reports));
    if (fw.changes_done < 2)
      kz_tb_pkg::tb_error($sformatf("link_fault: %0d changes, expected one for the drop and one for the return",
                                    fw.changes_done));
    if (!fw.view.link_ok(node, port))
      kz_tb_pkg::tb_error("link_fault: the link that came back is still out of the tables");
    if (kz_tb_pkg::link_falls[near_end] - falls_before[0] != 1 ||
        kz_tb_pkg::link_falls[other_end] - falls_before[1] != 1 ||
        kz_tb_pkg::link_rises[near_end] - rises_before[0] != 1 ||
        kz_tb_pkg::link_rises[other_end] - rises_before[1] != 1)
      kz_tb_pkg::tb_error($sformatf("link_fault: link_up fell %0d and %0d times and rose %0d and %0d times, expected once each",
                                    kz_tb_pkg::link_falls[near_end] - falls_before[0],
                                    kz_tb_pkg::link_falls[other_end] - falls_before[1],
                                    kz_tb_pkg::link_rises[near_end] - rises_before[0],
                                    kz_tb_pkg::link_rises[other_end] - rises_before[1]));
    if (falls_total() != kz_tb_pkg::link_falls[near_end] + kz_tb_pkg::link_falls[other_end])
      kz_tb_pkg::tb_error("link_fault: link_up fell on another link");
  endtask
endclass
