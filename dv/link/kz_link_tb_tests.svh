// Directed and random tests of the link layer, selected by +test=NAME

class kz_link_tb_tests;
  kz_link_tb_env env;
  kz_link_tb_cases cases;
  kz_link_tb_replay replay;
  int unsigned phy_latency;

  // Bounds of the testbench for waits that the specification does not time
  localparam int unsigned UpLimit = 6000;
  localparam int unsigned RetrainWait = 1000;
  localparam int unsigned ActiveLimit = 3000;

  function new(kz_link_tb_env env);
    this.env = env;
    cases = new(this, env);
    replay = new(this, env);
  endfunction

  static function bit known(string name);
    case (name)
      "link_smoke", "link_rate_x4", "link_rate_x2", "link_rate_x1", "link_latency_p1",
      "link_latency_p3", "link_crc_one", "link_error_rate", "link_error_burst", "link_nak_lost",
      "link_replay_timer", "link_seq_wrap", "link_lane_loud_a", "link_lane_loud_b",
      "link_lane_silent_a", "link_lane_silent_b", "link_lane_second", "link_lane_l4",
      "link_lane_back", "link_retrain_error_a", "link_retrain_error_b", "link_retrain_replay_a",
      "link_retrain_replay_b", "link_retrain_firmware_a", "link_retrain_firmware_b",
      "link_retrain_both", "link_retrain_during_replay", "link_cable_death",
      "link_direction_death_ab", "link_direction_death_ba", "link_drop_unacked", "link_reset_a",
      "link_reset_b", "link_not_ready", "link_disable", "link_retrain_limit",
      "link_train_timeout", "link_enable_skew", "link_regs", "link_irq", "link_random_1",
      "link_random_2", "link_random_3", "link_replay_count_timer", "link_replay_count_nak",
      "link_replay_count_mixed", "link_ack_beyond_send", "link_flag_lost", "link_retrain_x2",
      "link_retrain_x1", "link_nak_lost_range", "link_disable_train_a", "link_disable_train_b",
      "link_disable_retrain_a", "link_disable_retrain_b", "link_retrain_lane_a", "link_retrain_lane_b",
      "link_retrain_last_lane_a", "link_retrain_last_lane_b", "link_retrain_not_ready_a",
      "link_retrain_not_ready_b", "link_config_back_a", "link_config_back_b", "link_partner_restart_a",
      "link_partner_restart_b", "link_nak_wrap", "link_nak_timer_race", "link_retrain_replay_count",
      "link_spare_set", "link_nak_retrain":
        return 1;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    if (!$value$plusargs("phy_latency=%d", phy_latency)) phy_latency = $urandom_range(1, 3);
    case (name)
      "link_rate_x4", "link_rate_x2", "link_rate_x1", "link_error_rate":
        if (!$value$plusargs("phy_latency=%d", phy_latency)) phy_latency = 1;
      "link_latency_p1": phy_latency = 1;
      "link_latency_p3": phy_latency = 3;
      "link_ack_beyond_send": phy_latency = 1;
      "link_flag_lost": phy_latency = 3;
      default: ;
    endcase
    env.phy[EndA].latency = phy_latency;
    env.phy[EndB].latency = phy_latency;
    $display("test %s, PHY latency %0d", name, phy_latency);
    reset_both();

    case (name)
      "link_smoke": smoke();
      "link_rate_x4": rate(4'hF, 1.0);
      "link_rate_x2": rate(4'h3, 0.5);
      "link_rate_x1": rate(4'h1, 0.25);
      "link_latency_p1", "link_latency_p3": latency();
      "link_crc_one": crc_one();
      "link_error_rate": error_rate();
      "link_error_burst": error_burst();
      "link_nak_lost": nak_lost();
      "link_nak_lost_range": nak_lost_range();
      "link_replay_timer": replay_timer();
      "link_seq_wrap": seq_wrap();
      "link_replay_count_timer": replay_count_timer();
      "link_replay_count_nak": replay_count_nak();
      "link_replay_count_mixed": replay_count_mixed();
      "link_lane_loud_a": lane_death(EndA, LaneLoud);
      "link_lane_loud_b": lane_death(EndB, LaneLoud);
      "link_lane_silent_a": lane_death(EndA, LaneSilent);
      "link_lane_silent_b": lane_death(EndB, LaneSilent);
      "link_lane_second": lane_second();
      "link_lane_l4": lane_l4();
      "link_lane_back": lane_back();
      "link_retrain_error_a": retrain_error(EndA);
      "link_retrain_error_b": retrain_error(EndB);
      "link_retrain_replay_a": retrain_replay(EndA);
      "link_retrain_replay_b": retrain_replay(EndB);
      "link_retrain_firmware_a": retrain_firmware(EndA);
      "link_retrain_firmware_b": retrain_firmware(EndB);
      "link_retrain_both": retrain_both();
      "link_retrain_during_replay": retrain_during_replay();
      "link_retrain_x2": retrain_narrow(4'b0011);
      "link_retrain_x1": retrain_narrow(4'b0001);
      "link_cable_death": death(1, 1);
      "link_direction_death_ab": death(1, 0);
      "link_direction_death_ba": death(0, 1);
      "link_drop_unacked": drop_unacked();
      "link_reset_a": reset_one(EndA);
      "link_reset_b": reset_one(EndB);
      "link_not_ready": not_ready();
      "link_disable": disable_one();
      "link_retrain_limit": retrain_limit();
      "link_train_timeout": train_timeout();
      "link_enable_skew": enable_skew();
      "link_regs": regs();
      "link_irq": irq();
      "link_random_1": random_mix(12);
      "link_random_2": random_mix(16);
      "link_random_3": random_mix(20);
      "link_ack_beyond_send": cases.ack_beyond_send();
      "link_flag_lost": cases.flag_lost();
      "link_disable_train_a": disable_train(EndA);
      "link_disable_train_b": disable_train(EndB);
      "link_disable_retrain_a": disable_retrain(EndA);
      "link_disable_retrain_b": disable_retrain(EndB);
      "link_retrain_lane_a": retrain_lane(EndA);
      "link_retrain_lane_b": retrain_lane(EndB);
      "link_retrain_last_lane_a": retrain_last_lane(EndA);
      "link_retrain_last_lane_b": retrain_last_lane(EndB);
      "link_retrain_not_ready_a": retrain_not_ready(EndA);
      "link_retrain_not_ready_b": retrain_not_ready(EndB);
      "link_config_back_a": config_back(EndA);
      "link_config_back_b": config_back(EndB);
      "link_partner_restart_a": partner_restart(EndA);
      "link_partner_restart_b": partner_restart(EndB);
      "link_nak_wrap": replay.nak_wrap();
      "link_nak_timer_race": replay.nak_timer_race();
      "link_retrain_replay_count": replay.retrain_replay_count();
      "link_nak_retrain": replay.nak_retrain();
      "link_spare_set": spare_set();
      default: begin
        tb_error($sformatf("unknown test %s", name));
        return;
      end
    endcase
    env.finish(name);
  endtask

  // Common steps
  task reset_both();
    env.pins[EndA].rst_n <= 1'b0;
    env.pins[EndB].rst_n <= 1'b0;
    env.wait_cycles(8);
    env.pins[EndA].rst_n <= 1'b1;
    env.pins[EndB].rst_n <= 1'b1;
    env.wait_cycles(2);
  endtask

  // Enable at both ends in the same cycle, then wait until both routers send
  task bring_up(string what = "bring-up", bit check_target = 1);
    int unsigned enabled_cycle;
    int unsigned up_a;
    int unsigned up_b;
    env.enabled[EndA] = 1;
    env.enabled[EndB] = 1;
    fork
      env.write_ctrl(EndA);
      env.write_ctrl(EndB);
    join
    enabled_cycle = env.apb[EndA].last_access;
    env.wait_both_up(UpLimit, what);
    env.wait_cycles(MaxSkew + 1);
    if (check_target && env.router[EndA].up_q && env.router[EndB].up_q) begin
      up_a = env.router[EndA].rise_cycle - enabled_cycle;
      up_b = env.router[EndB].rise_cycle - enabled_cycle;
      env.result("enable_to_link_up_a", up_a, "cycles", env.test_time[EndA] + 128, 1);
      env.result("enable_to_link_up_b", up_b, "cycles", env.test_time[EndB] + 128, 1);
      env.result("enable_link_up_skew", up_a > up_b ? up_a - up_b : up_b - up_a, "cycles", MaxSkew, 1);
    end
    env.wait_sending(UpLimit, what);
  endtask

  // After a drop: up again and sending
  task recover(string what);
    env.wait_both_up(UpLimit, what);
    env.wait_sending(UpLimit, what);
  endtask

  task wait_until_corrupted(int from, int unsigned limit, string what);
    int unsigned start = now();
    while (env.phy[from].corrupt_left > 0) begin
      if (now() - start > limit) begin
        tb_error($sformatf("%s: the PHY model found nothing to corrupt in %0d cycles", what, limit));
        env.phy[from].corrupt_left = 0;
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // Until a count of the PHY model of one direction grows
  task wait_retrain_sets(int from, int unsigned limit, string what);
    int unsigned start = now();
    int unsigned base = env.phy[from].retrain_sets;
    while (env.phy[from].retrain_sets == base) begin
      if (now() - start > limit) begin
        tb_error($sformatf("%s: no retrain sets from %s in %0d cycles", what, end_name(from), limit));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_nak(int from, int unsigned limit, string what);
    int unsigned start = now();
    int unsigned base = env.phy[from].nak_flits;
    while (env.phy[from].nak_flits == base) begin
      if (now() - start > limit) begin
        tb_error($sformatf("%s: no NAK from %s in %0d cycles", what, end_name(from), limit));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task expect_retrains(int side, int unsigned lane, int unsigned error, int unsigned replay,
                       int unsigned firmware, int unsigned partner);
    env.expect_counter(side, CntRetrainLane, lane);
    env.expect_counter(side, CntRetrainError, error);
    env.expect_counter(side, CntRetrainReplay, replay);
    env.expect_counter(side, CntRetrainFirmware, firmware);
    env.expect_counter(side, CntRetrainPartner, partner);
  endtask

  task expect_no_downs(int side);
    for (int index = CntDownLanes; index <= CntDownPartner; index++) env.expect_counter(side, index, 0);
  endtask

  // Receive masks: into A is what B sends, so A's receive lanes are B's transmit lanes
  task expect_masks(phy_mask_t into_a, phy_mask_t into_b);
    env.expect_active(EndA, into_a, into_b);
    env.expect_active(EndB, into_b, into_a);
  endtask

  task revive_all();
    for (int from = 0; from < 2; from++)
      for (int lane = 0; lane < NumPhyLanes; lane++) env.phy[from].lane_mode[lane] = LaneAlive;
  endtask

  function void kill_direction(int from, lane_mode_e mode);
    for (int lane = 0; lane < NumPhyLanes; lane++) env.phy[from].lane_mode[lane] = mode;
  endfunction

  function phy_mask_t alive_mask(int from);
    phy_mask_t mask = '0;
    for (int lane = 0; lane < NumPhyLanes; lane++) mask[lane] = env.phy[from].lane_mode[lane] == LaneAlive;
    return mask;
  endfunction

  // Measured figures and the ordinary run
  task smoke();
    env.min_flits = 1500;
    bring_up();
    env.traffic(40);
    env.wait_cycles(4000);
    env.quiesce();
    for (int side = 0; side < 2; side++) begin
      env.expect_counter(side, CntCrcErrors, 0);
      env.expect_counter(side, CntNakSent, 0);
      env.expect_counter(side, CntReplayTimer, 0);
      expect_retrains(side, 0, 0, 0, 0, 0);
      expect_no_downs(side);
      env.expect_sequence(side);
    end
    expect_masks('1, '1);
  endtask

  task rate(phy_mask_t mask, real target);
    localparam int unsigned Window = 2000;
    int unsigned base [2];
    int unsigned count;
    env.min_flits = Window * target / 2;
    env.lane_mask[EndA] = mask;
    env.lane_mask[EndB] = mask;
    bring_up();
    expect_masks(mask, mask);
    env.saturate(3'b001);
    env.wait_cycles(400);
    for (int side = 0; side < 2; side++) base[side] = env.router[side].delivered;
    env.wait_cycles(Window);
    for (int side = 0; side < 2; side++) begin
      count = env.router[side].delivered - base[side];
      $display("rate %s to %s: %0d flits in %0d cycles", end_name(1 - side), end_name(side), count, Window);
      // A window that is not aligned to the flit slots may lose one flit at each edge
      env.result($sformatf("rate_x%0d_%s_to_%s", $countones(lanes_of(mask)), end_name(1 - side), end_name(side)),
                 real'(count) / Window, "flits per cycle", target, 0, 1, 2.0 / Window);
    end
  endtask

  task latency();
    int unsigned target = 3 + phy_latency;
    env.min_flits = 40;
    bring_up();
    env.scoreboard.reset_latency();
    for (int i = 0; i < 40; i++) begin
      env.router[EndA].singles++;
      env.router[EndB].singles++;
      env.wait_cycles(30);
    end
    env.wait_cycles(50);
    for (int from = 0; from < 2; from++) begin
      $display("latency %s to %s: %0d to %0d cycles", end_name(from), end_name(1 - from),
               env.scoreboard.latency_min[from], env.scoreboard.latency_max[from]);
      env.result($sformatf("latency_x4_p%0d_%s_to_%s", phy_latency, end_name(from), end_name(1 - from)),
                 env.scoreboard.latency_max[from], "cycles", target, 1);
    end
  endtask

  task crc_one();
    int unsigned clean;
    int unsigned tag;
    int unsigned extra;
    env.min_flits = 300;
    bring_up();
    env.scoreboard.log_tags = 1;
    for (int i = 0; i < 4; i++) begin
      env.router[EndA].singles++;
      env.wait_cycles(40);
    end
    clean = env.scoreboard.last_latency[EndA];

    // One data flit from A corrupted, with nothing else in flight
    tag = env.router[EndA].next_tag();
    env.phy[EndA].corrupt_match = MatchTag;
    env.phy[EndA].corrupt_value = tag;
    env.phy[EndA].corrupt_left = 1;
    env.router[EndA].singles++;
    wait_until_corrupted(EndA, 200, "corrupted flit");
    env.wait_cycles(200);
    if (!env.scoreboard.tag_latency.exists(tag)) begin
      tb_error($sformatf("corrupted flit %08h never delivered", tag));
    end else begin
      extra = env.scoreboard.tag_latency[tag] - clean;
      $display("clean latency %0d, corrupted flit %0d", clean, env.scoreboard.tag_latency[tag]);
      env.result($sformatf("crc_one_extra_delay_p%0d", phy_latency), extra, "cycles",
                 2 * (3 + phy_latency) + 4, 1);
    end
    env.expect_counter(EndB, CntCrcErrors, 1);
    env.expect_counter(EndB, CntNakSent, 1);
    env.expect_counter(EndA, CntNakReceived, 1);
    env.expect_counter(EndA, CntReplayNak, 1);
    env.expect_counter(EndA, CntReplayTimer, 0);
    env.expect_counter(EndA, CntCrcErrors, 0);

    // Three more under traffic
    env.traffic(50);
    env.wait_cycles(500);
    env.phy[EndA].corrupt_match = MatchData;
    env.phy[EndA].corrupt_left = 3;
    wait_until_corrupted(EndA, 500, "three corrupted flits");
    env.wait_cycles(1500);
    env.quiesce();
    env.expect_counter(EndB, CntCrcErrors, 4);
    env.expect_counter(EndA, CntCrcErrors, 0);
    expect_retrains(EndA, 0, 0, 0, 0, 0);
    expect_retrains(EndB, 0, 0, 0, 0, 0);
  endtask

  // Saturated adaptive streams, clean and then with one flit in 1,000 corrupted
  task error_rate();
    localparam int unsigned CleanWindow = 4000;
    localparam int unsigned ErrorWindow = 12000;
    int unsigned base [2];
    real clean [2];
    real noisy;
    env.min_flits = 5000;
    bring_up();
    env.saturate(3'b001);
    env.wait_cycles(400);
    for (int side = 0; side < 2; side++) base[side] = env.router[side].delivered;
    env.wait_cycles(CleanWindow);
    for (int side = 0; side < 2; side++) begin
      clean[side] = real'(env.router[side].delivered - base[side]) / CleanWindow;
      base[side] = env.router[side].delivered;
    end
    env.phy[EndA].flit_error_ppm = 1000;
    env.phy[EndB].flit_error_ppm = 1000;
    env.wait_cycles(ErrorWindow);
    env.phy[EndA].flit_error_ppm = 0;
    env.phy[EndB].flit_error_ppm = 0;
    for (int side = 0; side < 2; side++) begin
      noisy = real'(env.router[side].delivered - base[side]) / ErrorWindow;
      $display("%s to %s: %0.3f flits per cycle clean, %0.3f with %0d corrupted flits", end_name(1 - side),
               end_name(side), clean[side], noisy, env.phy[1 - side].corrupted_flits);
      env.result($sformatf("error_rate_ratio_%s_to_%s", end_name(1 - side), end_name(side)),
                 clean[side] > 0 ? noisy / clean[side] : 0, "of the clean rate", 0.95, 0);
    end
    env.quiesce();
    for (int side = 0; side < 2; side++) begin
      env.expect_counter(side, CntCrcErrors, env.phy[1 - side].corrupted_flits);
      expect_retrains(side, 0, 0, 0, 0, 0);
    end
  endtask

  task error_burst();
    int from;
    env.min_flits = 1000;
    bring_up();
    env.write_both(LlRegErrorLimit, 255);
    env.traffic(60);
    env.wait_cycles(500);
    for (int i = 0; i < 8; i++) begin
      from = $urandom_range(0, 1);
      env.phy[from].burst_lanes = $urandom_range(1, 15);
      env.phy[from].burst_left = $urandom_range(2, 8);
      env.wait_cycles($urandom_range(200, 500));
    end
    // One long burst that takes NAKs and replays with it
    env.phy[EndA].burst_lanes = '1;
    env.phy[EndA].burst_left = 40;
    env.wait_cycles(1500);
    env.quiesce();
    for (int side = 0; side < 2; side++) begin
      env.expect_counter(side, CntCrcErrors, env.phy[1 - side].corrupted_flits);
      expect_retrains(side, 0, 0, 0, 0, 0);
    end
  endtask

  // The NAK of a lost flit is lost too, and its repeat brings the replay
  task nak_lost();
    int unsigned tag;
    env.min_flits = 500;
    bring_up();
    env.scoreboard.log_tags = 1;
    tag = env.router[EndA].next_tag();
    env.phy[EndA].corrupt_match = MatchTag;
    env.phy[EndA].corrupt_value = tag;
    env.phy[EndA].corrupt_left = 1;
    env.phy[EndB].corrupt_match = MatchNak;
    env.phy[EndB].corrupt_left = 1;
    env.router[EndA].singles++;
    wait_until_corrupted(EndA, 200, "data flit");
    wait_until_corrupted(EndB, 200, "NAK");
    env.wait_cycles(400);
    if (!env.scoreboard.tag_latency.exists(tag)) tb_error($sformatf("flit %08h never delivered", tag));
    else $display("flit with a lost NAK delivered after %0d cycles", env.scoreboard.tag_latency[tag]);
    env.expect_counter(EndB, CntCrcErrors, 1);
    env.expect_counter(EndB, CntNakSent, 2);
    env.expect_counter(EndA, CntCrcErrors, 1);
    env.expect_counter(EndA, CntNakReceived, 1);
    env.expect_counter(EndA, CntReplayNak, 1);
    env.expect_counter(EndA, CntReplayTimer, 0);

    // Lost NAKs in both directions under traffic
    env.traffic(50);
    for (int i = 0; i < 6; i++) begin
      int from = i % 2;
      env.wait_cycles(300);
      env.phy[from].corrupt_match = MatchData;
      env.phy[from].corrupt_left = 1;
      env.phy[1 - from].corrupt_match = MatchNak;
      env.phy[1 - from].corrupt_left = 1;
      wait_until_corrupted(from, 500, "data flit");
      wait_until_corrupted(1 - from, 500, "NAK");
    end
    env.wait_cycles(600);
    env.quiesce();
    for (int side = 0; side < 2; side++) expect_retrains(side, 0, 0, 0, 0, 0);
  endtask

  // With the NAK lost and no repeat before it, the replay timer recovers the flit
  // Three flits in a row lost and their NAK lost too, in each direction, so that the
  // receiver repeats a NAK of three flits
  task nak_lost_range();
    env.min_flits = 500;
    bring_up();
    env.saturate(3'b001);
    for (int i = 0; i < 4; i++) begin
      int from = i % 2;
      env.wait_cycles(300);
      env.phy[from].corrupt_match = MatchData;
      env.phy[from].corrupt_left = 3;
      env.phy[1 - from].corrupt_match = MatchNak;
      env.phy[1 - from].corrupt_left = 1;
      wait_until_corrupted(from, 500, "data flits");
      wait_until_corrupted(1 - from, 500, "NAK");
    end
    env.wait_cycles(600);
    env.quiesce();
    for (int side = 0; side < 2; side++) begin
      env.expect_counter(side, CntNakReceived, 2);
      expect_retrains(side, 0, 0, 0, 0, 0);
    end
  endtask

  task replay_timer();
    int unsigned tag;
    int unsigned replays_base;
    env.min_flits = 500;
    bring_up();
    env.apb[EndB].write(LlRegNakRepeat, 4095);
    replays_base = env.phy[EndA].replayed_flits;
    env.scoreboard.log_tags = 1;
    tag = env.router[EndA].next_tag();
    env.phy[EndA].corrupt_match = MatchTag;
    env.phy[EndA].corrupt_value = tag;
    env.phy[EndA].corrupt_left = 1;
    env.phy[EndB].corrupt_match = MatchNak;
    env.phy[EndB].corrupt_left = 1;
    env.router[EndA].singles++;
    wait_until_corrupted(EndA, 200, "data flit");
    wait_until_corrupted(EndB, 200, "NAK");
    env.wait_cycles(KzLlDefaultCfg.ReplayTimeout + 200);
    if (!env.scoreboard.tag_latency.exists(tag)) begin
      tb_error($sformatf("flit %08h never delivered", tag));
    end else begin
      $display("flit replayed by the timer delivered after %0d cycles", env.scoreboard.tag_latency[tag]);
      if (env.scoreboard.tag_latency[tag] < KzLlDefaultCfg.ReplayTimeout)
        tb_error("flit delivered before the replay timer could expire, though its NAK was lost");
    end
    env.expect_counter(EndA, CntReplayTimer, 1);
    env.expect_counter(EndA, CntReplayNak, 0);
    env.expect_counter(EndA, CntNakReceived, 0);
    env.expect_counter(EndB, CntNakSent, 1);
    expect_replays(EndA, replays_base, 1);
    env.traffic(50);
    env.wait_cycles(1500);
    env.quiesce();
    for (int side = 0; side < 2; side++) expect_retrains(side, 0, 0, 0, 0, 0);
  endtask

  // Replay counters against the replays that one end's lanes show since a base count
  task expect_replays(int side, int unsigned replays_base, int unsigned expected);
    int unsigned seen = env.phy[side].replayed_flits - replays_base;
    if (seen != expected)
      tb_error($sformatf("%s replayed %0d flits on its lanes, expected %0d", end_name(side), seen, expected));
  endtask

  // Every link flit from B is lost for a while, so that no ack or NAK reaches A and A replays on
  // its timer alone. B sends no data, so its own counts stay at zero.
  task replay_count_timer();
    localparam int unsigned Timeout = 40;
    localparam int unsigned Expiries = 3;
    int unsigned replays_base;
    int unsigned start;
    env.min_flits = 500;
    bring_up();
    env.apb[EndA].write(LlRegReplayTimeout, Timeout);
    env.apb[EndA].write(LlRegReplayLimit, 15);
    env.apb[EndA].write(LlRegErrorWindow, 65535);
    env.apb[EndA].write(LlRegErrorLimit, 255);
    env.router[EndA].load = 60;
    env.router[EndA].traffic = 1;
    env.wait_cycles(300);

    replays_base = env.phy[EndA].replayed_flits;
    env.phy[EndB].burst_lanes = '1;
    env.phy[EndB].burst_left = 1000;
    start = now();
    while (env.phy[EndA].replayed_flits - replays_base < Expiries && now() - start < 1000) env.wait_cycles(1);

    // The loss ends half a timeout after the last replay, well clear of the next expiry
    env.wait_cycles(Timeout / 2);
    env.phy[EndB].burst_left = 0;
    env.wait_cycles(200);
    env.stop_traffic();
    env.quiesce();
    $display("timer replays from A: %0d, %0d link flits from B lost", env.phy[EndA].replayed_flits - replays_base,
             env.phy[EndB].corrupted_flits);
    expect_replays(EndA, replays_base, Expiries);
    env.expect_counter(EndA, CntReplayTimer, Expiries);
    env.expect_counter(EndA, CntReplayNak, 0);
    env.expect_counter(EndA, CntNakReceived, 0);
    env.expect_counter(EndA, CntCrcErrors, env.phy[EndB].corrupted_flits);
    env.expect_counter(EndB, CntCrcErrors, 0);
    env.expect_counter(EndB, CntNakSent, 0);
    env.expect_counter(EndB, CntReplayTimer, 0);
    env.expect_counter(EndB, CntReplayNak, 0);
    for (int side = 0; side < 2; side++) begin
      expect_retrains(side, 0, 0, 0, 0, 0);
      expect_no_downs(side);
    end
    env.traffic(50);
    env.wait_cycles(1500);
  endtask

  // Single data flits lost in turn from each end, each repaired by one NAK and one replay
  task replay_count_nak();
    localparam int unsigned Losses = 8;
    int unsigned replays_base [2];
    env.min_flits = 800;
    bring_up();
    env.traffic(50);
    env.wait_cycles(300);
    for (int side = 0; side < 2; side++) replays_base[side] = env.phy[side].replayed_flits;
    for (int i = 0; i < 2 * Losses; i++) begin
      int from = i % 2;
      env.phy[from].corrupt_match = MatchData;
      env.phy[from].corrupt_left = 1;
      wait_until_corrupted(from, 500, "data flit");
      env.wait_cycles(150);
    end
    env.quiesce();
    for (int side = 0; side < 2; side++) begin
      expect_replays(side, replays_base[side], Losses);
      env.expect_counter(side, CntCrcErrors, Losses);
      env.expect_counter(side, CntNakSent, Losses);
      env.expect_counter(side, CntNakReceived, Losses);
      env.expect_counter(side, CntReplayNak, Losses);
      env.expect_counter(side, CntReplayTimer, 0);
      expect_retrains(side, 0, 0, 0, 0, 0);
    end
    env.traffic(50);
    env.wait_cycles(1000);
  endtask

  // A's oldest flit is lost together with its NAK, so that only the timer can bring it back
  task lose_oldest_flit();
    int unsigned tag = env.router[EndA].next_tag();
    env.phy[EndA].corrupt_match = MatchTag;
    env.phy[EndA].corrupt_value = tag;
    env.phy[EndA].corrupt_left = 1;
    env.phy[EndB].corrupt_match = MatchNak;
    env.phy[EndB].corrupt_left = 1;
    env.router[EndA].singles++;
    wait_until_corrupted(EndA, 200, "oldest flit");
    wait_until_corrupted(EndB, 200, "NAK of the oldest flit");
  endtask

  // Timer and NAK replays together. The replay timer is stopped with the largest REPLAY_TIMEOUT
  // and made to expire at a chosen cycle by writing the smallest, because a write takes effect on
  // a running timer.
  task replay_count_mixed();
    localparam int unsigned RunLength = 12;
    int unsigned replays_base;
    int unsigned naks_base;
    int unsigned replays;
    int unsigned replays_at_expiry;
    int unsigned start;
    env.min_flits = 500;
    bring_up();
    env.apb[EndA].write(LlRegReplayTimeout, 4095);
    env.apb[EndB].write(LlRegNakRepeat, 4095);
    env.apb[EndB].write(LlRegErrorLimit, 255);
    replays_base = env.phy[EndA].replayed_flits;
    naks_base = env.phy[EndB].nak_flits;

    // Oldest flit lost, then a run of later flits lost and NAKed together
    lose_oldest_flit();
    env.wait_cycles(100);
    env.phy[EndA].corrupt_match = MatchData;
    env.phy[EndA].corrupt_left = RunLength;
    env.router[EndA].lanes = 3'b011;
    env.router[EndA].saturate = 1;
    env.router[EndA].traffic = 1;
    wait_until_corrupted(EndA, 500, "run of data flits");
    start = now();
    while (env.phy[EndA].replayed_flits == replays_base && now() - start < 500) env.wait_cycles(1);

    // Timer expiry while the NAK replays go out
    env.apb[EndA].write(LlRegReplayTimeout, 32);
    replays_at_expiry = env.phy[EndA].replayed_flits - replays_base;
    env.apb[EndA].write(LlRegReplayTimeout, 4095);
    env.router[EndA].saturate = 0;
    env.router[EndA].traffic = 0;
    if (replays_at_expiry == 0 || replays_at_expiry >= RunLength)
      tb_error($sformatf("timer expiry not amid the NAK replays: %0d flits replayed when it was forced",
                         replays_at_expiry));
    env.wait_cycles(300);
    env.quiesce();
    replays = env.phy[EndA].replayed_flits - replays_base;
    $display("timer forced after %0d of %0d replays", replays_at_expiry, replays);
    expect_replays(EndA, replays_base, RunLength + 1);
    env.expect_counter(EndA, CntReplayTimer, 1);
    env.expect_counter(EndA, CntReplayNak, RunLength);
    env.expect_counter(EndA, CntReplayNak, replays - 1);
    env.expect_counter(EndA, CntNakReceived, 1);
    env.expect_counter(EndA, CntCrcErrors, 1);
    env.expect_counter(EndB, CntNakSent, env.phy[EndB].nak_flits - naks_base);
    env.expect_counter(EndB, CntNakSent, 2);
    env.expect_counter(EndB, CntCrcErrors, RunLength + 1);

    // The same flit marked by the timer and by a repeated NAK, at several offsets between the two.
    // Which mark comes first is a race, so the replays on the lanes may be one or two. The counts
    // are fixed either way.
    for (int offset = 0; offset <= 8; offset += 2) begin
      env.clear_all_counters();
      replays_base = env.phy[EndA].replayed_flits;
      lose_oldest_flit();
      env.wait_cycles(100);
      fork
        begin
          env.apb[EndB].write(LlRegNakRepeat, 16);
          env.apb[EndB].write(LlRegNakRepeat, 4095);
        end
        begin
          env.wait_cycles(offset);
          env.apb[EndA].write(LlRegReplayTimeout, 32);
          env.apb[EndA].write(LlRegReplayTimeout, 4095);
        end
      join
      env.wait_cycles(200);
      replays = env.phy[EndA].replayed_flits - replays_base;
      $display("timer %0d cycles after the repeated NAK: %0d replays", offset, replays);
      if (replays < 1 || replays > 2)
        tb_error($sformatf("%0d replays of a flit marked by the timer and a NAK, expected one or two", replays));
      env.expect_counter(EndA, CntReplayTimer, 1);
      env.expect_counter(EndA, CntReplayNak, 1);
      env.expect_counter(EndA, CntNakReceived, 1);
      env.expect_counter(EndB, CntNakSent, 2);
    end
    for (int side = 0; side < 2; side++) begin
      expect_retrains(side, 0, 0, 0, 0, 0);
      expect_no_downs(side);
    end
    env.traffic(50);
    env.wait_cycles(1500);
  endtask

  // Many trips round the sequence space, with losses and a retrain next to the wrap
  task seq_wrap();
    int unsigned around [6] = '{62, 63, 0, 1, 31, 32};
    bit [31:0] sequence_value;
    env.min_flits = 3000;
    bring_up();
    env.traffic(70);
    for (int i = 0; i < 10; i++) begin
      int from = $urandom_range(0, 1);
      env.wait_cycles(400);
      env.phy[from].corrupt_match = MatchSeq;
      env.phy[from].corrupt_value = around[$urandom_range(0, 5)];
      env.phy[from].corrupt_left = $urandom_range(1, 2);
      wait_until_corrupted(from, 1000, "flit next to the wrap");
    end

    // Retrain while A's next number is close to the wrap
    for (int tries = 0; tries < 400; tries++) begin
      env.apb[EndA].read(LlRegSequence, sequence_value);
      if (sequence_value[5:0] >= 60) break;
    end
    env.request_retrain(1, 0);
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "retrain next to the wrap");
    env.wait_cycles(1000);
    env.quiesce();
    for (int side = 0; side < 2; side++) begin
      env.expect_counter(side, CntCrcErrors, env.phy[1 - side].corrupted_flits);
      env.expect_sequence(side);
    end
    expect_retrains(EndA, 0, 0, 0, 1, 0);
    expect_retrains(EndB, 0, 0, 0, 0, 1);
  endtask

  // Lanes
  task lane_death(int receiver, lane_mode_e mode);
    int sender = 1 - receiver;
    int unsigned start;
    phy_mask_t good = 4'b0111;
    env.min_flits = 1000;
    bring_up();
    env.traffic(60);
    env.wait_cycles(800);
    env.router[receiver].record = 1;
    start = now();
    env.phy[sender].lane_mode[3] = mode;
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "retrain after the lane death");
    env.wait_cycles(500);
    env.result($sformatf("lane_death_resume_%s", mode == LaneLoud ? "loud" : "silent"),
               env.resume_time(receiver, start), "cycles", env.test_time[receiver] + 128, 1);
    env.quiesce();
    if (receiver == EndA) expect_masks(good, '1);
    else expect_masks('1, good);
    if (mode == LaneLoud) begin
      expect_retrains(receiver, 1, 0, 0, 0, 0);
      env.expect_retrain_cause(receiver, RetrainLane);
    end else begin
      expect_retrains(receiver, 0, 1, 0, 0, 0);
      env.expect_retrain_cause(receiver, RetrainError);
      env.expect_counter(receiver, CntCrcErrors, KzLlDefaultCfg.ErrorLimit, 1000000);
    end
    expect_retrains(sender, 0, 0, 0, 0, 1);
    env.expect_retrain_cause(sender, RetrainPartner);
    env.expect_counter(sender, CntCrcErrors, 0);
    for (int side = 0; side < 2; side++) begin
      env.expect_counter(side, CntWidthChanges, 1);
      expect_no_downs(side);
    end

    // Traffic at the lower width
    env.traffic(50);
    env.wait_cycles(1000);
  endtask

  // Into A: lane 3 dies loudly, then lane 1 loudly, then lane 2 silently
  task lane_second();
    env.min_flits = 1000;
    bring_up();
    env.traffic(60);
    env.wait_cycles(600);
    env.phy[EndB].lane_mode[3] = LaneLoud;
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "first lane death");
    expect_masks(4'b0111, '1);
    env.wait_cycles(500);
    env.phy[EndB].lane_mode[1] = LaneLoud;
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "second lane death");
    expect_masks(4'b0101, '1);
    env.wait_cycles(500);
    env.phy[EndB].lane_mode[2] = LaneSilent;
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "third lane death");
    expect_masks(4'b0001, '1);
    env.wait_cycles(800);
    env.quiesce();
    expect_retrains(EndA, 2, 1, 0, 0, 0);
    expect_retrains(EndB, 0, 0, 0, 0, 3);
    for (int side = 0; side < 2; side++) begin
      // x2 on lanes 0 and 1 to x2 on lanes 0 and 2 keeps the width
      env.expect_counter(side, CntWidthChanges, 2);
      expect_no_downs(side);
    end
  endtask

  // Down to x1 on lane 0, lane 2 back but unused, then lane 0 dies: a retrain onto lane 2
  task lane_l4();
    env.min_flits = 800;
    bring_up();
    env.traffic(50);
    env.wait_cycles(600);
    for (int lane = 1; lane < NumPhyLanes; lane++) env.phy[EndA].lane_mode[lane] = LaneLoud;
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "three lanes lost");
    expect_masks('1, 4'b0001);
    env.phy[EndA].lane_mode[2] = LaneAlive;
    env.wait_cycles(600);
    expect_retrains(EndB, 1, 0, 0, 0, 0);
    env.phy[EndA].lane_mode[0] = LaneLoud;
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "active lane lost with lane 2 working");
    expect_masks('1, 4'b0100);
    env.wait_cycles(800);
    env.quiesce();
    expect_retrains(EndB, 2, 0, 0, 0, 0);
    expect_retrains(EndA, 0, 0, 0, 0, 2);
    for (int side = 0; side < 2; side++) expect_no_downs(side);
  endtask

  // B's receive mask is lanes 1 and 2, so A sends at x2 with spare sets on lanes 0 and 3. After a
  // drop, with down sets from both ends, the masks give x1 from A and x2 from B on lanes 1 and 3,
  // so both ends send spare sets. The environment checks the fields of every down and spare set.
  task spare_set();
    localparam int unsigned Window = 1000;
    int unsigned down_base [2][NumPhyLanes];
    env.min_flits = 300;
    env.drops_allowed = 1;
    if (bare_set(SetSpare, 0) != 48'hDAB500000003 || bare_set(SetDown, 3) != 48'hF9B50000000E)
      tb_error($sformatf("testbench set builder gives %012h and %012h", bare_set(SetSpare, 0),
                         bare_set(SetDown, 3)));

    env.lane_mask[EndB] = 4'b0110;
    bring_up();
    expect_masks(4'b1111, 4'b0110);
    env.traffic(50);
    expect_spare_lanes(Window, 4'b1001, 4'b0000);

    for (int side = 0; side < 2; side++)
      for (int lane = 0; lane < NumPhyLanes; lane++) down_base[side][lane] = env.phy[side].lane_down_sets[lane];
    env.set_enable(EndA, 0);
    env.wait_both_down(100, "A disabled");
    env.lane_mask[EndA] = 4'b1010;
    env.lane_mask[EndB] = 4'b0100;
    env.write_ctrl(EndB);
    env.wait_cycles(100);
    for (int side = 0; side < 2; side++)
      for (int lane = 0; lane < NumPhyLanes; lane++)
        if (env.phy[side].lane_down_sets[lane] - down_base[side][lane] != KzLlDefaultCfg.DownTime)
          tb_error($sformatf("%s sent %0d down sets on lane %0d, expected %0d", end_name(side),
                             env.phy[side].lane_down_sets[lane] - down_base[side][lane], lane,
                             KzLlDefaultCfg.DownTime));
    env.set_enable(EndA, 1);
    recover("after A's enable");
    expect_masks(4'b1010, 4'b0100);
    expect_spare_lanes(Window, 4'b1011, 4'b0101);
    env.wait_cycles(500);
  endtask

  // Over a window of Active cycles, a spare set in every cycle on the given lanes and none on the others
  task expect_spare_lanes(int unsigned window, phy_mask_t spare_a, phy_mask_t spare_b);
    int unsigned base [2][NumPhyLanes];
    int unsigned count;
    phy_mask_t spare [2];
    spare[EndA] = spare_a;
    spare[EndB] = spare_b;
    for (int side = 0; side < 2; side++)
      for (int lane = 0; lane < NumPhyLanes; lane++) base[side][lane] = env.phy[side].spare_sets[lane];
    env.wait_cycles(window);
    for (int side = 0; side < 2; side++)
      for (int lane = 0; lane < NumPhyLanes; lane++) begin
        count = env.phy[side].spare_sets[lane] - base[side][lane];
        if (spare[side][lane] ? (count + 1 < window || count > window + 1) : count != 0)
          tb_error($sformatf("%s sent %0d spare sets on lane %0d in %0d cycles, expected %0d", end_name(side), count,
                             lane, window, spare[side][lane] ? window : 0));
      end
  endtask

  // A lane comes back and rejoins at the next retrain
  task lane_back();
    env.min_flits = 1000;
    bring_up();
    env.traffic(60);
    env.wait_cycles(600);
    env.phy[EndB].lane_mode[2] = LaneLoud;
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "lane death");
    expect_masks(4'b1011, '1);
    env.wait_cycles(400);
    env.phy[EndB].lane_mode[2] = LaneAlive;
    env.wait_cycles(400);
    env.request_retrain(1, 0);
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "retrain with the lane back");
    expect_masks('1, '1);
    env.wait_cycles(600);
    env.quiesce();
    expect_retrains(EndA, 1, 0, 0, 1, 0);
    expect_retrains(EndB, 0, 0, 0, 0, 2);
    for (int side = 0; side < 2; side++) begin
      env.expect_counter(side, CntWidthChanges, 2);
      expect_no_downs(side);
    end
  endtask

  // Retrains started by one end
  task retrain_error(int starter);
    int sender = 1 - starter;
    env.min_flits = 800;
    bring_up();
    env.apb[starter].write(LlRegErrorLimit, 8);
    env.traffic(60);
    env.wait_cycles(600);
    env.phy[sender].burst_lanes = '1;
    env.phy[sender].burst_left = 12;
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "error-rate retrain");
    env.wait_cycles(800);
    env.quiesce();
    expect_retrains(starter, 0, 1, 0, 0, 0);
    expect_retrains(sender, 0, 0, 0, 0, 1);
    env.expect_retrain_cause(starter, RetrainError);
    env.expect_retrain_cause(sender, RetrainPartner);
    env.expect_counter(starter, CntCrcErrors, 8, 12);
    expect_masks('1, '1);
    for (int side = 0; side < 2; side++) begin
      env.expect_counter(side, CntWidthChanges, 0);
      expect_no_downs(side);
    end
  endtask

  // Every data flit from the starter is corrupted until its replay timer gives up. The far end's
  // error-rate rule is set out of reach, so that the replay limit is the only cause.
  task retrain_replay(int starter);
    int receiver = 1 - starter;
    env.min_flits = 800;
    bring_up();
    env.apb[receiver].write(LlRegErrorWindow, 16);
    env.apb[receiver].write(LlRegErrorLimit, 255);
    env.apb[starter].write(LlRegReplayTimeout, 32);
    env.traffic(50);
    env.wait_cycles(600);
    env.phy[starter].corrupt_match = MatchData;
    env.phy[starter].corrupt_left = 32'hFFFF_FFFF;
    wait_retrain_sets(starter, 3000, "replay limit");
    env.phy[starter].corrupt_left = 0;
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "replay-limit retrain");
    env.wait_cycles(800);
    env.quiesce();
    expect_retrains(starter, 0, 0, 1, 0, 0);
    expect_retrains(receiver, 0, 0, 0, 0, 1);
    env.expect_retrain_cause(starter, RetrainReplay);
    env.expect_retrain_cause(receiver, RetrainPartner);
    env.expect_counter(starter, CntReplayTimer, KzLlDefaultCfg.ReplayLimit);
    expect_masks('1, '1);
    for (int side = 0; side < 2; side++) expect_no_downs(side);
  endtask

  task retrain_firmware(int starter);
    bit [31:0] ctrl;
    env.min_flits = 800;
    bring_up();
    env.traffic(60);
    env.wait_cycles(600);
    env.request_retrain(starter == EndA, starter == EndB);
    env.apb[starter].read(LlRegCtrl, ctrl);
    if (ctrl != env.ctrl_value(starter, 0))
      tb_error($sformatf("%s CTRL reads %08h after a retrain request, expected %08h", end_name(starter), ctrl,
                         env.ctrl_value(starter, 0)));
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "firmware retrain");
    env.wait_cycles(800);
    env.quiesce();
    expect_retrains(starter, 0, 0, 0, 1, 0);
    expect_retrains(1 - starter, 0, 0, 0, 0, 1);
    env.expect_retrain_cause(starter, RetrainFirmware);
    env.expect_retrain_cause(1 - starter, RetrainPartner);
    expect_masks('1, '1);
    for (int side = 0; side < 2; side++) begin
      env.expect_counter(side, CntWidthChanges, 0);
      expect_no_downs(side);
    end
  endtask

  // Both ends at once with A's first flagged set lost, then A alone with B's first flagged set lost
  task retrain_both();
    env.min_flits = 800;
    bring_up();
    env.traffic(60);
    env.wait_cycles(600);
    env.phy[EndA].corrupt_match = MatchFlagSet;
    env.phy[EndA].corrupt_left = 1;
    env.request_retrain(1, 1);
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "retrain at both ends");
    if (env.phy[EndA].corrupted_sets != 1) tb_error("no flagged set from A was corrupted");
    env.wait_cycles(600);
    env.phy[EndB].corrupt_match = MatchFlagSet;
    env.phy[EndB].corrupt_left = 1;
    env.request_retrain(1, 0);
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "retrain at A");
    if (env.phy[EndB].corrupted_sets != 1) tb_error("no flagged set from B was corrupted");
    env.wait_cycles(600);
    env.quiesce();
    expect_retrains(EndA, 0, 0, 0, 2, 0);
    expect_retrains(EndB, 0, 0, 0, 1, 1);
    expect_masks('1, '1);
    for (int side = 0; side < 2; side++) expect_no_downs(side);
  endtask

  // A firmware retrain as soon as a NAK is on its way, in each direction
  task retrain_during_replay();
    env.min_flits = 800;
    bring_up();
    env.traffic(60);
    env.wait_cycles(600);
    for (int round = 0; round < 2; round++) begin
      int from = round;
      env.phy[from].corrupt_match = MatchData;
      env.phy[from].corrupt_left = 3;
      wait_nak(1 - from, 500, "NAK before the retrain");
      env.request_retrain(from == EndA, from == EndB);
      env.wait_cycles(RetrainWait);
      env.wait_active(ActiveLimit, "retrain during a replay");
      env.wait_cycles(600);
    end
    env.quiesce();
    expect_retrains(EndA, 0, 0, 0, 1, 1);
    expect_retrains(EndB, 0, 0, 0, 1, 1);
    for (int side = 0; side < 2; side++) expect_no_downs(side);
  endtask

  // Firmware, error-rate and replay-limit retrains from each end at x2 or x1. The PHY model
  // picks single flits only at x4, so the errors here are bursts on the lanes in use.
  task retrain_narrow(phy_mask_t mask);
    int unsigned cycles_per_flit = NumPhyLanes / $countones(mask);
    env.min_flits = 300;
    env.lane_mask[EndA] = mask;
    env.lane_mask[EndB] = mask;
    bring_up();

    // Up to ten retrains at an end, over the default limit of eight
    env.write_both(LlRegRetrainLimit, 32);
    expect_masks(mask, mask);
    env.traffic(40);
    env.wait_cycles(400);

    for (int starter = 0; starter < 2; starter++) begin
      int other = 1 - starter;

      // Firmware
      env.request_retrain(starter == EndA, starter == EndB);
      settle("firmware retrain");
      expect_causes(starter, RetrainFirmware);

      // Error rate, 12 flits corrupted
      env.apb[starter].write(LlRegErrorLimit, 8);
      env.phy[other].burst_lanes = mask;
      env.phy[other].burst_left = 12 * cycles_per_flit;
      settle("error-rate retrain");
      expect_causes(starter, RetrainError);
      env.apb[starter].write(LlRegErrorLimit, KzLlDefaultCfg.ErrorLimit);

      // Replay limit: nothing from the starter gets through until it retrains, and the far
      // end's error-rate rule is out of reach
      env.apb[other].write(LlRegErrorWindow, 16);
      env.apb[other].write(LlRegErrorLimit, 255);
      env.apb[starter].write(LlRegReplayTimeout, 64);
      env.phy[starter].burst_lanes = mask;
      env.phy[starter].burst_left = 32'hFFFF_FFFF;
      wait_retrain_sets(starter, 3000, "replay limit");
      env.phy[starter].burst_left = 0;
      settle("replay-limit retrain");
      expect_causes(starter, RetrainReplay);
      env.apb[other].write(LlRegErrorWindow, KzLlDefaultCfg.ErrorWindow);
      env.apb[other].write(LlRegErrorLimit, KzLlDefaultCfg.ErrorLimit);
      env.apb[starter].write(LlRegReplayTimeout, KzLlDefaultCfg.ReplayTimeout);
    end

    if (mask != 4'b0011) return;

    // Lane losses at each end, first at x2, then at x1 with the lost lane back but unused
    for (int starter = 0; starter < 2; starter++) begin
      int other = 1 - starter;
      env.phy[other].lane_mode[1] = LaneLoud;
      settle("lane 1 lost at x2");
      expect_causes(starter, RetrainLane);
      env.phy[other].lane_mode[1] = LaneAlive;
      env.wait_cycles(400);
      env.phy[other].lane_mode[0] = LaneLoud;
      settle("lane 0 lost at x1");
      expect_causes(starter, RetrainLane);
    end
    expect_masks(4'b0010, 4'b0010);
  endtask

  task settle(string what);
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, what);
    env.wait_cycles(300);
  endtask

  task expect_causes(int starter, retrain_cause_e cause);
    env.expect_retrain_cause(starter, cause);
    env.expect_retrain_cause(1 - starter, RetrainPartner);
  endtask

  // Loud death of one direction or of both. The lanes come back before the back-off ends.
  task death(bit a_to_b, bit b_to_a);
    int unsigned start;
    int unsigned fall [2];
    env.min_flits = 800;
    env.min_after_drop = 300;
    bring_up();
    env.traffic(60);
    env.wait_cycles(800);
    env.drops_allowed = 1;
    start = now();
    if (a_to_b) kill_direction(EndA, LaneLoud);
    if (b_to_a) kill_direction(EndB, LaneLoud);
    env.wait_both_down(200, "death");
    for (int side = 0; side < 2; side++) begin
      fall[side] = env.router[side].fall_cycle - start;
      env.result($sformatf("%s_down_%s", a_to_b && b_to_a ? "cable" : "direction", end_name(side)),
                 fall[side], "cycles", 64, 1);
    end
    env.result($sformatf("%s_down_skew", a_to_b && b_to_a ? "cable" : "direction"),
               fall[0] > fall[1] ? fall[0] - fall[1] : fall[1] - fall[0], "cycles", MaxSkew, 1);
    env.wait_cycles(100);
    revive_all();
    recover("after the death");
    env.wait_delivered(300, 4000, "after the death");
    if (a_to_b && b_to_a) begin
      for (int side = 0; side < 2; side++) begin
        env.expect_counter(side, CntDownLanes, 1);
        env.expect_down_cause(side, DownLanes);
      end
    end else begin
      int receiver = a_to_b ? EndB : EndA;
      env.expect_counter(receiver, CntDownLanes, 1);
      env.expect_down_cause(receiver, DownLanes);
      env.expect_counter(1 - receiver, CntDownPartner, 1);
      env.expect_down_cause(1 - receiver, DownPartner);
    end
    env.wait_cycles(600);
  endtask

  // A drop with flits unacknowledged and held, then numbering from zero after the new link-up
  task drop_unacked();
    env.min_flits = 800;
    env.min_after_drop = 500;
    bring_up();
    env.traffic(80);
    env.wait_cycles(800);
    env.drops_allowed = 1;
    env.phy[EndA].corrupt_match = MatchData;
    env.phy[EndA].corrupt_left = 2;
    wait_nak(EndB, 500, "NAK before the drop");
    kill_direction(EndA, LaneLoud);
    kill_direction(EndB, LaneLoud);
    env.wait_cycles(20);
    revive_all();

    // Counters are cleared before the routers send again, so that the flit counts match
    env.stop_traffic();
    recover("after the drop");
    env.clear_all_counters();
    env.traffic(80);
    env.wait_delivered(500, 5000, "after the drop");
    env.quiesce();
    for (int side = 0; side < 2; side++) begin
      env.expect_sequence(side);
      if (env.router[side].falls != 1)
        tb_error($sformatf("link_up fell %0d times at %s, expected once", env.router[side].falls,
                           end_name(side)));
      expect_retrains(side, 0, 0, 0, 0, 0);
      expect_no_downs(side);
    end
  endtask

  // Reset of one end alone in mid-traffic, with a transfer in the first cycle after it
  task reset_one(int side);
    bit [31:0] data;
    bit slverr;
    env.min_flits = 800;
    env.min_after_drop = 500;
    bring_up();
    env.traffic(60);
    env.wait_cycles(800);
    env.drops_allowed = 1;
    env.pins[side].rst_n <= 1'b0;
    env.enabled[side] = 0;
    env.lane_mask[side] = '1;
    env.wait_cycles(20);
    env.apb[side].transfer_at_release(1'b0, LlRegId, '0, data, slverr);
    if (slverr || data != LinkId)
      tb_error($sformatf("%s first read after reset: ID %08h PSLVERR %0d", end_name(side), data, slverr));

    // A second reset, with STATUS read in the first cycle after it
    env.pins[side].rst_n <= 1'b0;
    env.wait_cycles(4);
    env.apb[side].transfer_at_release(1'b0, LlRegStatus, '0, data, slverr);
    if (slverr || data != env.untrained_status(StateDisabled, env.router[side].ready, env.lane_ok_at(side)))
      tb_error($sformatf("%s first read after reset: STATUS %08h PSLVERR %0d, expected %08h", end_name(side), data,
                         slverr, env.untrained_status(StateDisabled, env.router[side].ready, env.lane_ok_at(side))));

    env.taken_base[side] = env.router[side].taken;
    env.delivered_base[side] = env.router[side].delivered;
    env.apb[side].read(LlRegCtrl, data);
    if (data != 32'h0000_00F0) tb_error($sformatf("%s CTRL after reset %08h, expected 000000f0", end_name(side), data));
    env.expect_counter(side, CntFlitsSent, 0);
    env.expect_counter(side, CntFlitsReceived, 0);
    env.set_enable(side, 1);
    recover("after the reset");
    env.wait_delivered(500, 5000, "after the reset");
    env.expect_counter(1 - side, CntDownLanes, 1);
    env.wait_cycles(300);
  endtask

  task not_ready();
    kz_link_tb_env::status_t status;
    env.min_flits = 800;
    env.min_after_drop = 500;
    bring_up();
    env.traffic(60);
    env.wait_cycles(800);
    env.drops_allowed = 1;
    env.router[EndA].ready = 0;
    env.wait_both_down(200, "router not ready");
    for (int i = 0; i < 15; i++) begin
      env.wait_cycles(100);
      env.expect_partner_ready(EndA, 0, "after its Down");
      env.expect_partner_ready(EndB, 0, "while A's router is not ready");
    end
    env.read_status(EndA, status);
    if (status.router_ready) tb_error("A STATUS.ROUTER_READY high while the router is not ready");
    env.router[EndA].ready = 1;
    recover("router ready again");
    env.wait_delivered(500, 5000, "router ready again");
    env.expect_counter(EndA, CntDownNotReady, 1);
    env.expect_counter(EndB, CntDownPartner, 1);
  endtask

  task disable_one();
    kz_link_tb_env::status_t status;
    env.min_flits = 800;
    env.min_after_drop = 500;
    bring_up();
    env.traffic(60);
    env.wait_cycles(800);
    env.drops_allowed = 1;
    env.set_enable(EndA, 0);
    env.wait_both_down(200, "disable");
    env.wait_cycles(100);
    env.read_status(EndA, status);
    if (status.state != StateDisabled) tb_error($sformatf("A in %s after disable", status.state.name()));
    check_read(EndA, LlRegStatus, env.untrained_status(StateDisabled, 1, env.lane_ok_at(EndA)), "STATUS after disable");
    env.expect_partner_ready(EndB, 0, "while A is disabled");
    env.wait_cycles(1000);
    if (env.router[EndA].up_q || env.router[EndB].up_q) tb_error("link_up high with A disabled");
    env.expect_counter(EndA, CntDownFirmware, 1);
    env.expect_counter(EndB, CntDownPartner, 1);
    env.expect_down_cause(EndA, DownFirmware);
    env.set_enable(EndA, 1);
    recover("enabled again");
    env.wait_delivered(500, 5000, "enabled again");
  endtask

  task retrain_limit();
    env.min_flits = 800;
    env.min_after_drop = 300;
    bring_up();
    env.apb[EndA].write(LlRegRetrainLimit, 2);
    env.traffic(50);
    env.wait_cycles(500);
    for (int i = 0; i < 2; i++) begin
      env.request_retrain(1, 0);
      env.wait_cycles(RetrainWait);
      env.wait_active(ActiveLimit, "retrain within the limit");
      env.wait_cycles(200);
    end
    env.drops_allowed = 1;
    env.request_retrain(1, 0);
    env.wait_both_down(200, "retrain past the limit");
    recover("after the retrain limit");
    env.wait_delivered(300, 5000, "after the retrain limit");
    env.expect_counter(EndA, CntRetrainFirmware, 2);
    env.expect_counter(EndA, CntDownRetrainLimit, 1);
    env.expect_down_cause(EndA, DownRetrainLimit);
    env.expect_counter(EndB, CntRetrainPartner, 2);
    env.expect_counter(EndB, CntDownPartner, 1);
  endtask

  // A alone fails its test phase, then both train with B's router not ready until the timeout
  task train_timeout();
    int unsigned enabled_cycle;
    int unsigned gap;
    env.min_flits = 500;
    env.drops_allowed = 1;
    env.phy[EndA].first_down_cycle = 0;
    env.set_enable(EndA, 1);
    enabled_cycle = env.apb[EndA].last_access;
    while (env.phy[EndA].first_down_cycle == 0 && now() - enabled_cycle < 4000) env.wait_cycles(1);
    gap = env.phy[EndA].first_down_cycle - enabled_cycle;
    $display("A alone: down sets %0d cycles after enable", gap);
    if (env.phy[EndA].first_down_cycle == 0) tb_error("A alone never went down");
    else if (gap < KzLlDefaultCfg.PhaseTimeout) tb_error("A alone gave up before the phase timeout");
    env.expect_counter(EndA, CntDownTrainFailed, 1, 100);
    env.set_enable(EndA, 0);
    env.wait_cycles(KzLlDefaultCfg.Backoff + 100);

    env.write_both(LlRegTrainTimeout, 256);
    env.clear_all_counters();
    env.phy[EndA].first_down_cycle = 0;
    env.enabled[EndA] = 1;
    env.enabled[EndB] = 1;
    fork
      env.write_ctrl(EndA);
      env.write_ctrl(EndB);
    join
    enabled_cycle = env.apb[EndA].last_access;
    env.wait_cycles(20);
    env.router[EndB].ready = 0;
    env.wait_cycles(20);
    while (env.phy[EndA].first_down_cycle == 0 && now() - enabled_cycle < 4000) begin
      env.expect_partner_ready(EndA, 0, "while B's router is not ready");
      env.wait_cycles(8);
    end
    gap = env.phy[EndA].first_down_cycle - enabled_cycle;
    $display("both enabled, B not ready: down sets from A %0d cycles after enable", gap);
    if (env.phy[EndA].first_down_cycle == 0) tb_error("A never went down with B not ready");
    else env.result("train_timeout_down", gap, "cycles", 256 + 64, 1);
    if (gap < 256) tb_error("A gave up before the training timeout");
    env.expect_counter(EndA, CntDownTrainFailed, 1, 100);
    if (env.router[EndA].rises != 0 || env.router[EndB].rises != 0) tb_error("link_up rose while B was not ready");
    env.router[EndB].ready = 1;
    recover("B ready");
    env.traffic(50);
    env.wait_delivered(500, 5000, "after the training timeouts");
  endtask

  task enable_skew();
    env.min_flits = 800;
    env.set_enable(EndA, 1);
    env.wait_cycles($urandom_range(100, 400));
    env.set_enable(EndB, 1);
    recover("enables apart");
    env.traffic(50);
    env.wait_cycles(2000);
  endtask

  // Register map, reset values, limits, errors and clearing
  task regs();
    typedef struct {
      bit [11:0]   addr;
      int unsigned width;
      int unsigned reset;
      int unsigned minimum;
    } setting_t;
    setting_t settings [13] = '{
      '{LlRegTestTime, TestTimeWidth, KzLlDefaultCfg.TestTime, 8},
      '{LlRegPhaseTimeout, PhaseTimeoutWidth, KzLlDefaultCfg.PhaseTimeout, 32},
      '{LlRegFlagCount, FlagCountWidth, KzLlDefaultCfg.FlagCount, 8},
      '{LlRegTrainTimeout, TrainTimeoutWidth, KzLlDefaultCfg.TrainTimeout, 256},
      '{LlRegDownTime, DownTimeWidth, KzLlDefaultCfg.DownTime, 8},
      '{LlRegBackoff, BackoffWidth, KzLlDefaultCfg.Backoff, 32},
      '{LlRegReplayTimeout, ReplayTimeoutWidth, KzLlDefaultCfg.ReplayTimeout, 32},
      '{LlRegReplayLimit, ReplayLimitWidth, KzLlDefaultCfg.ReplayLimit, 1},
      '{LlRegNakRepeat, NakRepeatWidth, KzLlDefaultCfg.NakRepeat, 16},
      '{LlRegErrorWindow, ErrorWindowWidth, KzLlDefaultCfg.ErrorWindow, 16},
      '{LlRegErrorLimit, ErrorLimitWidth, KzLlDefaultCfg.ErrorLimit, 1},
      '{LlRegRetrainWindow, RetrainWindowWidth, KzLlDefaultCfg.RetrainWindow, 1024},
      '{LlRegRetrainLimit, RetrainLimitWidth, KzLlDefaultCfg.RetrainLimit, 1}
    };
    bit [11:0] unlisted [9] = '{12'h01C, 12'h020, 12'h03C, 12'h074, 12'h0FC, 12'h14C, 12'h200, 12'hFFC, 12'h006};
    bit [11:0] read_only [4] = '{LlRegId, LlRegStatus, LlRegCause, LlRegSequence};
    bit [31:0] data;
    bit [31:0] previous;
    bit [31:0] unused;
    bit slverr;
    kz_link_tb_env::status_t status;
    env.min_flits = 500;

    for (int side = 0; side < 2; side++) begin
      check_read(side, LlRegId, LinkId, "ID");
      check_read(side, LlRegCtrl, 32'h0000_00F0, "CTRL at reset");
      check_read(side, LlRegCause, 0, "CAUSE at reset");
      check_read(side, LlRegSequence, 0, "SEQUENCE at reset");
      check_read(side, LlRegIrqStatus, 0, "IRQ_STATUS at reset");
      check_read(side, LlRegIrqEnable, 0, "IRQ_ENABLE at reset");
      env.read_status(side, status);
      if (status.state != StateDisabled || status.link_up || status.tx_width != WidthNone ||
          status.rx_width != WidthNone || !status.router_ready || status.lane_ok != 4'hF)
        tb_error($sformatf("%s STATUS at reset: state %s link_up %0d widths %s %s router ready %0d lane_ok %b",
                           end_name(side), status.state.name(), status.link_up, status.tx_width.name(),
                           status.rx_width.name(), status.router_ready, status.lane_ok));
      check_read(side, LlRegStatus, env.untrained_status(StateDisabled, 1, 4'hF), "STATUS at reset");
      for (int index = 0; index < NumCounters; index++) env.expect_counter(side, index, 0);

      // Settings: reset value, field width, minimum
      foreach (settings[i]) begin
        int unsigned mask = (1 << settings[i].width) - 1;
        string name = $sformatf("setting %03h", settings[i].addr);
        check_read(side, settings[i].addr, settings[i].reset, {name, " at reset"});
        env.apb[side].write(settings[i].addr, 32'hFFFF_FFFF);
        check_read(side, settings[i].addr, mask, {name, " written all ones"});
        env.apb[side].write(settings[i].addr, 0);
        check_read(side, settings[i].addr, settings[i].minimum, {name, " written 0"});
        env.apb[side].write(settings[i].addr, settings[i].minimum + 1);
        check_read(side, settings[i].addr, settings[i].minimum + 1, {name, " written its minimum plus 1"});
        env.apb[side].write(settings[i].addr, settings[i].reset);
      end
      env.apb[side].write(LlRegIrqEnable, 32'hFFFF_FFFF);
      check_read(side, LlRegIrqEnable, 32'hF, "IRQ_ENABLE written all ones");
      env.apb[side].write(LlRegIrqEnable, 0);
      env.apb[side].write(LlRegCtrl, 32'h0000_00A2);
      check_read(side, LlRegCtrl, 32'h0000_00A0, "CTRL with a retrain request while disabled");
      env.apb[side].write(LlRegCtrl, 32'h0000_00F0);

      // Read-only registers ignore writes without an error
      foreach (read_only[i]) begin
        env.apb[side].read(read_only[i], previous);
        env.apb[side].transfer(1'b1, read_only[i], 32'h5A5A_A5A5, unused, slverr);
        if (slverr) tb_error($sformatf("%s PSLVERR on a write to read-only %03h", end_name(side), read_only[i]));
        check_read(side, read_only[i], previous, "read-only register after a write");
      end

      // Addresses not in the map
      foreach (unlisted[i]) begin
        env.apb[side].transfer(1'b0, unlisted[i], '0, data, slverr);
        if (!slverr || data != 0)
          tb_error($sformatf("%s read of unlisted %03h: data %08h PSLVERR %0d", end_name(side), unlisted[i],
                             data, slverr));
        env.apb[side].transfer(1'b1, unlisted[i], 32'hFFFF_FFFF, data, slverr);
        if (!slverr) tb_error($sformatf("%s write to unlisted %03h without PSLVERR", end_name(side), unlisted[i]));
      end
      check_read(side, LlRegCtrl, 32'h0000_00F0, "CTRL after writes to unlisted addresses");
    end

    // Live values and clearing
    bring_up();
    env.traffic(50);
    env.wait_cycles(1000);
    env.quiesce();
    for (int side = 0; side < 2; side++) begin
      env.read_status(side, status);
      if (!status.partner_ready || !status.router_ready || status.lane_ok != 4'hF || !status.link_up)
        tb_error($sformatf("%s STATUS when active: partner ready %0d router ready %0d lane_ok %b link_up %0d",
                           end_name(side), status.partner_ready, status.router_ready, status.lane_ok,
                           status.link_up));
      env.expect_sequence(side);
      check_read(side, LlRegIrqStatus, 32'h2, "IRQ_STATUS after link-up");
      env.apb[side].write(LlRegIrqStatus, 32'h2);
      check_read(side, LlRegIrqStatus, 0, "IRQ_STATUS after clearing");
    end
    env.expect_flit_counters();
    env.apb[EndA].write(LlRegCounterBase + 4 * CntFlitsSent, 32'h1234_5678);
    env.expect_counter(EndA, CntFlitsSent, 0);
    env.taken_base[EndA] = env.router[EndA].taken;
    env.traffic(50);
    env.wait_cycles(500);
  endtask

  task check_read(int side, bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    env.apb[side].read(addr, data);
    if (data != expected)
      tb_error($sformatf("%s %s: %08h, expected %08h", end_name(side), what, data, expected));
  endtask

  task check_irq(bit [3:0] status_a, bit [3:0] status_b, bit pin_a, bit pin_b, string what);
    env.wait_cycles(3);
    check_read(EndA, LlRegIrqStatus, status_a, {"IRQ_STATUS ", what});
    check_read(EndB, LlRegIrqStatus, status_b, {"IRQ_STATUS ", what});
    if (env.pins[EndA].irq !== pin_a || env.pins[EndB].irq !== pin_b)
      tb_error($sformatf("irq %s: A %b B %b, expected %b %b", what, env.pins[EndA].irq, env.pins[EndB].irq,
                         pin_a, pin_b));
  endtask

  task clear_irqs();
    env.write_both(LlRegIrqStatus, 32'hF);
  endtask

  task irq();
    env.min_flits = 800;
    env.min_after_drop = 300;
    env.write_both(LlRegIrqEnable, 32'hF);
    check_irq(0, 0, 0, 0, "before enable");
    bring_up();
    check_irq(4'h2, 4'h2, 1, 1, "after link-up");
    clear_irqs();
    check_irq(0, 0, 0, 0, "cleared");
    env.traffic(40);
    env.request_retrain(1, 0);
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "retrain");
    check_irq(4'h8, 4'h8, 1, 1, "after a retrain");
    clear_irqs();
    env.phy[EndB].lane_mode[3] = LaneLoud;
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "lane death");
    check_irq(4'hC, 4'hC, 1, 1, "after a lane death");
    clear_irqs();
    env.phy[EndB].lane_mode[3] = LaneAlive;
    env.apb[EndB].write(LlRegIrqEnable, 32'h0);
    env.request_retrain(1, 0);
    env.wait_cycles(RetrainWait);
    env.wait_active(ActiveLimit, "retrain with the lane back");
    check_irq(4'hC, 4'hC, 1, 0, "after the lane rejoins, B masked");
    clear_irqs();
    env.apb[EndB].write(LlRegIrqEnable, 32'hF);
    env.drops_allowed = 1;
    env.set_enable(EndA, 0);
    env.wait_both_down(200, "disable");
    env.wait_cycles(50);
    check_irq(4'h1, 4'h1, 1, 1, "after the drop");
    clear_irqs();
    env.set_enable(EndA, 1);
    recover("enabled again");
    check_irq(4'h2, 4'h2, 1, 1, "after the second link-up");
    env.wait_delivered(300, 5000, "after the second link-up");
  endtask

  // Random mixes of errors, lane deaths, retrains and drops
  task random_mix(int unsigned events);
    env.min_flits = 2000;
    env.min_after_drop = 200;
    env.drops_allowed = 1;
    bring_up();
    random_traffic();
    for (int event_index = 0; event_index < events; event_index++) begin
      int from = $urandom_range(0, 1);
      int unsigned choice = $urandom_range(0, 10);
      env.wait_cycles($urandom_range(300, 900));
      $display("cycle %0d: event %0d, kind %0d from %s", now(), event_index, choice, end_name(from));
      case (choice)
        0: begin
          env.phy[from].burst_lanes = $urandom_range(1, 15);
          env.phy[from].burst_left = $urandom_range(1, 6);
        end
        1: begin
          env.phy[from].flit_error_ppm = 2000;
          env.wait_cycles(500);
          env.phy[from].flit_error_ppm = 0;
        end
        2: begin
          env.phy[from].corrupt_match = MatchData;
          env.phy[from].corrupt_left = 1;
          env.phy[1 - from].corrupt_match = MatchNak;
          env.phy[1 - from].corrupt_left = 1;
        end
        3, 4: begin
          if ($countones(alive_mask(from)) > 2) begin
            int lane = $urandom_range(0, NumPhyLanes - 1);
            env.phy[from].lane_mode[lane] = choice == 3 ? LaneLoud : LaneSilent;
          end
        end
        5: begin
          for (int lane = 0; lane < NumPhyLanes; lane++) env.phy[from].lane_mode[lane] = LaneAlive;
          env.request_retrain(from == EndB, from == EndA);
        end
        6: env.request_retrain($urandom_range(0, 1), $urandom_range(0, 1));
        7: begin
          lane_mode_e saved [2][NumPhyLanes];
          for (int side = 0; side < 2; side++)
            for (int lane = 0; lane < NumPhyLanes; lane++) saved[side][lane] = env.phy[side].lane_mode[lane];
          kill_direction(EndA, LaneLoud);
          kill_direction(EndB, LaneLoud);
          env.wait_cycles($urandom_range(10, 60));
          for (int side = 0; side < 2; side++)
            for (int lane = 0; lane < NumPhyLanes; lane++) env.phy[side].lane_mode[lane] = saved[side][lane];
        end
        8: begin
          // A garbage lane would look alive to the partner and turn the drop into a retrain
          revive_all();
          env.pins[from].rst_n <= 1'b0;
          env.wait_cycles($urandom_range(2, 30));
          env.pins[from].rst_n <= 1'b1;
          env.wait_cycles(1);
          env.taken_base[from] = env.router[from].taken;
          env.delivered_base[from] = env.router[from].delivered;
          env.lane_mask[from] = '1;
          env.set_enable(from, 1);
        end
        9: begin
          env.quiesce();
          random_traffic();
        end
        default: env.wait_cycles(200);
      endcase
      if (!(env.router[EndA].up_q && env.router[EndB].up_q)) env.wait_cycles(100);
      if (!(env.router[EndA].up_q && env.router[EndB].up_q)) recover("after a random event");
    end

    // Every lane back and rejoined before the end
    revive_all();
    env.request_retrain(1, 0);
    env.wait_cycles(RetrainWait);
    if (!(env.router[EndA].up_q && env.router[EndB].up_q)) recover("at the end");
    env.wait_active(ActiveLimit, "at the end");
    expect_masks('1, '1);
    env.traffic(50);
    env.wait_delivered(300, 5000, "at the end");
  endtask

  task random_traffic();
    bit [NumLanes-1:0] lanes = $urandom_range(0, 7) | 3'b001;
    env.traffic($urandom_range(20, 90), lanes, $urandom_range(0, 12));
  endtask

  // State controller arcs. Each case is checked against the states that the lanes of both ends
  // show, the causes and their counters, and link_up at both pins.

  // A config phase of at least this many cycles leaves room to act in it
  localparam int unsigned LongFlagCount = 64;

  // Cycles into a phase before a case acts: past the opening of the windows and the partner's
  // entry into the same phase, and well before the phase can end
  localparam int unsigned PhaseEntry = 20;

  // Longer than the range of the back-off counter
  localparam int unsigned LongHold = 66000;

  // From a router ready again to test sets seen from an end past its back-off: the router
  // model's drive, the state register, the lane register, the PHY model's sampling edge and the
  // cycle of the wait
  localparam int unsigned LeaveDownLimit = 5;

  task enable_both();
    env.enabled[EndA] = 1;
    env.enabled[EndB] = 1;
    fork
      env.write_ctrl(EndA);
      env.write_ctrl(EndB);
    join
  endtask

  function int unsigned apart(int unsigned first, int unsigned second);
    return first > second ? first - second : second - first;
  endfunction

  function void expect_link_up(int unsigned rises, int unsigned falls, string what);
    for (int side = 0; side < 2; side++)
      if (env.router[side].rises != rises || env.router[side].falls != falls)
        tb_error($sformatf("%s: link_up rose %0d and fell %0d times at %s, expected %0d and %0d", what,
                           env.router[side].rises, env.router[side].falls, end_name(side), rises, falls));
  endfunction

  // link_up stayed high at both ends up to the cycle a case acted in
  function void expect_fall_after(int unsigned acted, string what);
    for (int side = 0; side < 2; side++)
      if (env.router[side].fall_cycle < acted)
        tb_error($sformatf("%s: link_up fell at %s in cycle %0d, before the case acted in cycle %0d", what,
                           end_name(side), env.router[side].fall_cycle, acted));
  endfunction

  function void rise_skew(string name);
    env.result({name, "_rise_skew"}, apart(env.router[EndA].rise_cycle, env.router[EndB].rise_cycle), "cycles",
               MaxSkew, 1);
  endfunction

  function void fall_skew(string name);
    env.result({name, "_fall_skew"}, apart(env.router[EndA].fall_cycle, env.router[EndB].fall_cycle), "cycles",
               MaxSkew, 1);
  endfunction

  task expect_state(int side, link_state_e state, string what);
    kz_link_tb_env::status_t status;
    env.read_status(side, status);
    if (status.state != state)
      tb_error($sformatf("%s: %s STATUS.STATE is %s, expected %s", what, end_name(side), status.state.name(),
                         state.name()));
  endtask

  task expect_downs(int side, int unsigned lanes, int unsigned not_ready, int unsigned firmware,
                    int unsigned partner);
    env.expect_counter(side, CntDownLanes, lanes);
    env.expect_counter(side, CntDownTrainFailed, 0);
    env.expect_counter(side, CntDownRetrainLimit, 0);
    env.expect_counter(side, CntDownNotReady, not_ready);
    env.expect_counter(side, CntDownFirmware, firmware);
    env.expect_counter(side, CntDownPartner, partner);
  endtask

  // The new training after a drop, started once the partner is back in TrainTest
  task expect_new_training(int side, string what);
    link_state_e at_side [$] = '{StateDown, StateTrainTest, StateTrainConfig, StateActive};
    link_state_e at_other [$] = '{StateTrainTest, StateTrainConfig, StateActive};
    env.expect_trace(side, at_side, what);
    env.expect_trace(1 - side, at_other, what);
  endtask

  // ENABLE cleared at one end in TrainTest, then in TrainConfig of the next training. That end
  // finishes its down sets and is Disabled, and the partner goes Down on them. The end is enabled
  // again once the partner is back in TrainTest.
  task disable_train(int side);
    int other = 1 - side;
    env.min_flits = 500;
    env.write_both(LlRegFlagCount, LongFlagCount);
    for (int round = 0; round < 2; round++) begin
      bit in_config = round == 1;
      string what = $sformatf("ENABLE cleared at %s in %s", end_name(side), in_config ? "TrainConfig" : "TrainTest");
      link_state_e at_side [$];
      link_state_e at_other [$];

      env.clear_trace();
      at_side.push_back(env.shown[side]);
      if (round == 0) begin
        at_other.push_back(StateDisabled);
        enable_both();
      end else begin
        env.set_enable(side, 1);
      end
      env.wait_shown(side, in_config ? StateTrainConfig : StateTrainTest, UpLimit, what);
      env.wait_cycles(PhaseEntry);
      env.set_enable(side, 0);
      env.wait_cycles(KzLlDefaultCfg.DownTime + 40);
      expect_state(side, StateDisabled, what);
      env.wait_shown(other, StateTrainTest, KzLlDefaultCfg.Backoff + 200, what);

      at_side.push_back(StateTrainTest);
      at_other.push_back(StateTrainTest);
      if (in_config) begin
        at_side.push_back(StateTrainConfig);
        at_other.push_back(StateTrainConfig);
      end
      at_side.push_back(StateDown);
      at_other.push_back(StateDown);
      at_other.push_back(StateTrainTest);
      env.expect_trace(side, at_side, what);
      env.expect_trace(other, at_other, what);
      env.expect_down_cause(side, DownFirmware);
      env.expect_down_cause(other, DownPartner);
      expect_downs(side, 0, 0, round + 1, 0);
      expect_downs(other, 0, 0, 0, round + 1);
      expect_link_up(0, 0, what);
    end

    env.clear_trace();
    env.set_enable(side, 1);
    recover("enabled again");
    expect_new_training(side, "enabled again");
    expect_link_up(1, 0, "enabled again");
    rise_skew("disable_train");
    expect_masks('1, '1);
    env.traffic(60);
    env.wait_delivered(500, 5000, "enabled again");
    for (int index = 0; index < 2; index++) expect_retrains(index, 0, 0, 0, 0, 0);
  endtask

  // A firmware retrain at one end, and ENABLE cleared there in RetrainTest, then in
  // RetrainConfig of the next retrain. The retrain stays counted and both ends go Down.
  task disable_retrain(int side);
    int other = 1 - side;
    int unsigned acted;
    env.min_flits = 800;
    env.min_after_drop = 300;
    env.write_both(LlRegFlagCount, LongFlagCount);
    bring_up();
    env.traffic(60);
    env.wait_cycles(400);
    env.drops_allowed = 1;
    for (int round = 0; round < 2; round++) begin
      bit in_config = round == 1;
      string what = $sformatf("ENABLE cleared at %s in %s", end_name(side),
                              in_config ? "RetrainConfig" : "RetrainTest");
      link_state_e at_side [$] = '{StateActive, StateRetrainTest};
      link_state_e at_other [$] = '{StateActive, StateRetrainTest};

      env.clear_trace();
      env.request_retrain(side == EndA, side == EndB);
      env.wait_shown(side, in_config ? StateRetrainConfig : StateRetrainTest, RetrainWait, what);
      env.wait_cycles(PhaseEntry);
      acted = now();
      env.set_enable(side, 0);
      env.wait_both_down(200, what);
      expect_fall_after(acted, what);
      fall_skew("disable_retrain");
      env.wait_cycles(KzLlDefaultCfg.DownTime + 40);
      expect_state(side, StateDisabled, what);
      env.wait_shown(other, StateTrainTest, KzLlDefaultCfg.Backoff + 200, what);

      if (in_config) begin
        at_side.push_back(StateRetrainConfig);
        at_other.push_back(StateRetrainConfig);
      end
      at_side.push_back(StateDown);
      at_other.push_back(StateDown);
      at_other.push_back(StateTrainTest);
      env.expect_trace(side, at_side, what);
      env.expect_trace(other, at_other, what);
      env.expect_down_cause(side, DownFirmware);
      env.expect_down_cause(other, DownPartner);
      env.expect_retrain_cause(side, RetrainFirmware);
      env.expect_retrain_cause(other, RetrainPartner);
      expect_retrains(side, 0, 0, 0, round + 1, 0);
      expect_retrains(other, 0, 0, 0, 0, round + 1);
      expect_downs(side, 0, 0, round + 1, 0);
      expect_downs(other, 0, 0, 0, round + 1);
      expect_link_up(round + 1, round + 1, what);

      env.clear_trace();
      env.set_enable(side, 1);
      recover(what);
      expect_new_training(side, {what, ", enabled again"});
      expect_link_up(round + 2, round + 1, what);
      rise_skew("disable_retrain");
      env.wait_delivered(300, 5000, what);
    end
    expect_masks('1, '1);
  endtask

  // A firmware retrain at the partner, and this end's router not ready in RetrainTest, then in
  // RetrainConfig. This end stays Down until its router is ready again, which is once the
  // partner is back in TrainTest. In the last round both routers stay not ready for longer than
  // the back-off counter reaches, and both leave Down when they are ready.
  task retrain_not_ready(int side);
    int other = 1 - side;
    int unsigned acted;
    int unsigned ready_again;
    int unsigned down_sets [2];
    env.min_flits = 800;
    env.min_after_drop = 300;
    env.write_both(LlRegFlagCount, LongFlagCount);
    bring_up();
    env.traffic(60);
    env.wait_cycles(400);
    env.drops_allowed = 1;
    for (int round = 0; round < 3; round++) begin
      bit in_config = round > 0;
      bit long_hold = round == 2;
      string what = $sformatf("router at %s not ready in %s%s", end_name(side),
                              in_config ? "RetrainConfig" : "RetrainTest", long_hold ? " for long" : "");
      link_state_e at_side [$] = '{StateActive, StateRetrainTest};
      link_state_e at_other [$] = '{StateActive, StateRetrainTest};

      env.clear_trace();
      env.request_retrain(other == EndA, other == EndB);
      env.wait_shown(side, in_config ? StateRetrainConfig : StateRetrainTest, RetrainWait, what);
      env.wait_cycles(PhaseEntry);
      for (int index = 0; index < 2; index++) down_sets[index] = env.phy[index].down_sets;
      acted = now();
      env.router[side].ready = 0;
      env.wait_both_down(200, what);
      expect_fall_after(acted, what);
      fall_skew("retrain_not_ready");
      if (long_hold) env.router[other].ready = 0;
      env.wait_cycles(KzLlDefaultCfg.DownTime + 40);
      expect_state(side, StateDown, what);
      env.expect_partner_ready(other, 0, "after its Down");
      if (long_hold) begin
        env.wait_cycles(LongHold);
        expect_state(other, StateDown, what);
      end else begin
        env.wait_shown(other, StateTrainTest, KzLlDefaultCfg.Backoff + 200, what);
      end
      expect_state(side, StateDown, what);

      if (in_config) begin
        at_side.push_back(StateRetrainConfig);
        at_other.push_back(StateRetrainConfig);
      end
      at_side.push_back(StateDown);
      at_other.push_back(StateDown);
      if (!long_hold) at_other.push_back(StateTrainTest);
      env.expect_trace(side, at_side, what);
      env.expect_trace(other, at_other, what);
      env.expect_down_cause(side, DownNotReady);
      env.expect_down_cause(other, DownPartner);
      env.expect_retrain_cause(side, RetrainPartner);
      env.expect_retrain_cause(other, RetrainFirmware);
      expect_retrains(side, 0, 0, 0, 0, round + 1);
      expect_retrains(other, 0, 0, 0, round + 1, 0);
      expect_downs(side, 0, round + 1, 0, 0);
      expect_downs(other, 0, 0, 0, round + 1);
      expect_link_up(round + 1, round + 1, what);
      for (int index = 0; index < 2; index++)
        if (env.phy[index].down_sets - down_sets[index] != KzLlDefaultCfg.DownTime)
          tb_error($sformatf("%s: %s sent down sets in %0d cycles, expected %0d", what, end_name(index),
                             env.phy[index].down_sets - down_sets[index], KzLlDefaultCfg.DownTime));

      env.clear_trace();
      env.router[side].ready = 1;
      env.router[other].ready = 1;
      ready_again = now();
      env.wait_shown(side, StateTrainTest, 100, what);
      env.result($sformatf("retrain_not_ready_leave_down_%0d", round), now() - ready_again, "cycles",
                 LeaveDownLimit, 1);
      recover(what);
      if (long_hold) begin
        link_state_e both [$] = '{StateDown, StateTrainTest, StateTrainConfig, StateActive};
        env.expect_trace(side, both, {what, ", ready again"});
        env.expect_trace(other, both, {what, ", ready again"});
      end else begin
        expect_new_training(side, {what, ", ready again"});
      end
      expect_link_up(round + 2, round + 1, what);
      rise_skew("retrain_not_ready");
      env.wait_delivered(300, 5000, what);
    end
    expect_masks('1, '1);
  endtask

  // A lane into this end lost in RetrainTest of a retrain that the partner started, and the
  // retrain goes on at x2. With that lane back but unused, a lane of the own mask is lost in
  // RetrainConfig of the next one, which sends this end back to RetrainTest on lane_ok and the
  // partner back on its test sets. Nothing is lost and link_up stays high.
  task retrain_lane(int side);
    int other = 1 - side;
    phy_mask_t into_side [2] = '{4'b0111, 4'b1101};
    env.min_flits = 800;
    env.write_both(LlRegFlagCount, LongFlagCount);
    bring_up();
    env.traffic(60);
    env.wait_cycles(400);
    for (int round = 0; round < 2; round++) begin
      bit in_config = round == 1;
      string what = $sformatf("lane into %s lost in %s", end_name(side), in_config ? "RetrainConfig" : "RetrainTest");
      link_state_e states [$] = '{StateActive, StateRetrainTest, StateRetrainConfig, StateActive};
      if (in_config) states = '{StateActive, StateRetrainTest, StateRetrainConfig, StateRetrainTest,
                                StateRetrainConfig, StateActive};

      env.clear_trace();
      env.request_retrain(other == EndA, other == EndB);
      env.wait_shown(side, in_config ? StateRetrainConfig : StateRetrainTest, RetrainWait, what);
      env.wait_cycles(PhaseEntry);
      env.phy[other].lane_mode[in_config ? 1 : 3] = LaneLoud;
      settle(what);
      env.expect_trace(side, states, what);
      env.expect_trace(other, states, what);
      if (side == EndA) expect_masks(into_side[round], '1);
      else expect_masks('1, into_side[round]);
      expect_retrains(side, 0, 0, 0, 0, round + 1);
      expect_retrains(other, 0, 0, 0, round + 1, 0);
      expect_link_up(1, 0, what);
      if (!in_config) env.phy[other].lane_mode[3] = LaneAlive;
      env.wait_cycles(400);
    end
    env.quiesce();
    for (int index = 0; index < 2; index++) begin
      env.expect_counter(index, CntWidthChanges, 1);
      expect_no_downs(index);
    end
  endtask

  // The partner starts a retrain while this end receives at x1, and the last live lane into
  // this end is lost in RetrainTest, then in RetrainConfig. This end goes Down for lanes lost
  // and the partner on its down sets.
  task retrain_last_lane(int side);
    int other = 1 - side;
    int unsigned acted;
    env.min_flits = 800;
    env.min_after_drop = 300;
    env.write_both(LlRegFlagCount, LongFlagCount);
    bring_up();
    env.traffic(60);
    env.wait_cycles(400);
    for (int round = 0; round < 2; round++) begin
      bit in_config = round == 1;
      string what = $sformatf("last lane into %s lost in %s", end_name(side),
                              in_config ? "RetrainConfig" : "RetrainTest");
      link_state_e states [$] = '{StateActive, StateRetrainTest};

      for (int lane = 1; lane < NumPhyLanes; lane++) env.phy[other].lane_mode[lane] = LaneLoud;
      settle({what, ", three lanes lost first"});
      if (side == EndA) expect_masks(4'b0001, '1);
      else expect_masks('1, 4'b0001);

      env.drops_allowed = 1;
      env.clear_trace();
      env.request_retrain(other == EndA, other == EndB);
      env.wait_shown(side, in_config ? StateRetrainConfig : StateRetrainTest, RetrainWait, what);
      env.wait_cycles(PhaseEntry);
      acted = now();
      env.phy[other].lane_mode[0] = LaneLoud;
      env.wait_both_down(200, what);
      expect_fall_after(acted, what);
      fall_skew("retrain_last_lane");
      env.wait_cycles(KzLlDefaultCfg.DownTime + 40);
      if (in_config) states.push_back(StateRetrainConfig);
      states.push_back(StateDown);
      env.expect_trace(side, states, what);
      env.expect_trace(other, states, what);
      env.expect_down_cause(side, DownLanes);
      env.expect_down_cause(other, DownPartner);
      expect_retrains(side, round + 1, 0, 0, 0, round + 1);
      expect_retrains(other, 0, 0, 0, round + 1, round + 1);
      expect_downs(side, round + 1, 0, 0, 0);
      expect_downs(other, 0, 0, 0, round + 1);
      expect_link_up(round + 1, round + 1, what);

      revive_all();
      env.clear_trace();
      recover(what);
      states = '{StateDown, StateTrainTest, StateTrainConfig, StateActive};
      env.expect_trace(side, states, {what, ", lanes back"});
      env.expect_trace(other, states, {what, ", lanes back"});
      expect_link_up(round + 2, round + 1, what);
      rise_skew("retrain_last_lane");
      expect_masks('1, '1);
      env.drops_allowed = 0;
      env.wait_delivered(300, 5000, what);
    end
  endtask

  // First training: a lane into this end lost in TrainConfig sends this end back to TrainTest on
  // lane_ok, and the partner follows on its test sets. The link comes up once, at x2 into this end.
  task config_back(int side);
    int other = 1 - side;
    string what = $sformatf("lane into %s lost in TrainConfig", end_name(side));
    link_state_e states [$] = '{StateDisabled, StateTrainTest, StateTrainConfig, StateTrainTest, StateTrainConfig,
                                StateActive};
    env.min_flits = 500;
    env.write_both(LlRegFlagCount, LongFlagCount);
    env.clear_trace();
    enable_both();
    env.wait_shown(side, StateTrainConfig, UpLimit, what);
    env.wait_cycles(PhaseEntry);
    env.phy[other].lane_mode[2] = LaneLoud;
    recover(what);
    env.expect_trace(side, states, what);
    env.expect_trace(other, states, what);
    expect_link_up(1, 0, what);
    rise_skew("config_back");
    if (side == EndA) expect_masks(4'b1011, '1);
    else expect_masks('1, 4'b1011);
    env.traffic(60);
    env.wait_delivered(500, 5000, what);
    env.quiesce();
    for (int index = 0; index < 2; index++) begin
      expect_retrains(index, 0, 0, 0, 0, 0);
      expect_no_downs(index);
    end
  endtask

  // The partner restarts a first training while its lanes into this end carry garbage with
  // valid high, so this end sees neither its down sets nor a loss of valid, only the test sets
  // with retrain = 0 that follow. In Active four of them in a row, and in RetrainConfig the first
  // one, send this end Down (partner). The partner's back-off is cut to 32 cycles, which keeps
  // the garbage below this end's error limit. Its drop cannot reach this end within the skew of
  // 8 cycles, because the direction that would carry its down sets is the garbled one, so the
  // skew check is off and the gap is only printed.
  task partner_restart(int side);
    int other = 1 - side;
    int unsigned acted;
    env.min_flits = 800;
    env.min_after_drop = 300;
    env.write_both(LlRegFlagCount, LongFlagCount);
    bring_up();
    env.apb[side].write(LlRegErrorLimit, 255);
    env.traffic(60);
    env.wait_cycles(400);
    env.drops_allowed = 1;
    env.skew_check = 0;
    for (int round = 0; round < 2; round++) begin
      bit in_retrain = round == 1;
      string what = $sformatf("partner of %s restarts in %s", end_name(side), in_retrain ? "RetrainConfig" : "Active");
      link_state_e at_side [$] = '{StateActive};
      link_state_e at_other [$] = '{StateActive};

      env.apb[other].write(LlRegBackoff, 32);
      env.clear_trace();
      if (in_retrain) begin
        env.request_retrain(side == EndA, side == EndB);
        env.wait_shown(side, StateRetrainConfig, RetrainWait, what);
        env.wait_cycles(PhaseEntry);
      end
      acted = now();
      kill_direction(other, LaneSilent);
      env.router[other].ready = 0;
      env.wait_cycles(2);
      env.router[other].ready = 1;
      env.wait_shown(other, StateTrainTest, 200, what);
      kill_direction(other, LaneAlive);
      env.apb[other].write(LlRegBackoff, KzLlDefaultCfg.Backoff);
      env.wait_both_down(200, what);
      expect_fall_after(acted, what);
      $display("cycle %0d: %s, link_up fell %0d cycles apart", now(), what,
               apart(env.router[EndA].fall_cycle, env.router[EndB].fall_cycle));
      env.wait_cycles(KzLlDefaultCfg.DownTime + 40);

      if (in_retrain) begin
        at_side = '{StateActive, StateRetrainTest, StateRetrainConfig};
        at_other = '{StateActive, StateRetrainTest, StateRetrainConfig};
      end
      at_side.push_back(StateDown);
      at_other.push_back(StateDown);
      at_other.push_back(StateTrainTest);
      at_other.push_back(StateDown);
      env.expect_trace(side, at_side, what);
      env.expect_trace(other, at_other, what);
      env.expect_down_cause(side, DownPartner);
      env.expect_down_cause(other, DownPartner);
      expect_downs(side, 0, 0, 0, round + 1);
      expect_downs(other, 0, round + 1, 0, round + 1);
      expect_retrains(side, 0, 0, 0, round, 0);
      expect_retrains(other, 0, 0, 0, 0, round);
      expect_link_up(round + 1, round + 1, what);

      env.clear_trace();
      recover(what);
      at_side = '{StateDown, StateTrainTest, StateTrainConfig, StateActive};
      env.expect_trace(side, at_side, {what, ", trained again"});
      env.expect_trace(other, at_side, {what, ", trained again"});
      expect_link_up(round + 2, round + 1, what);
      rise_skew("partner_restart");
      env.wait_delivered(300, 5000, what);
    end
    env.skew_check = 1;
    expect_masks('1, '1);
  endtask
endclass
