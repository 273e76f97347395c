// Directed tests from the counterexamples of the link models

class kz_link_tb_cases;
  kz_link_tb_env   env;
  kz_link_tb_tests tests;

  // An APB read of SEQUENCE takes three cycles, which is the error of a time taken from them
  localparam int unsigned ReadPeriod = 3;
  localparam int unsigned WindowBound = 27;

  typedef struct {
    seq_t        tx_next;
    seq_t        tx_ack;
    seq_t        rx_expect;
    int unsigned cycle;
  } sequence_t;

  function new(kz_link_tb_tests tests, kz_link_tb_env env);
    this.tests = tests;
    this.env = env;
  endfunction

  // SEQUENCE of one end, with the window bound checked on every read
  task read_sequence(int side, output sequence_t value);
    bit [31:0] data;
    env.apb[side].read(LlRegSequence, data);
    value.tx_next = data[5:0];
    value.tx_ack = data[13:8];
    value.rx_expect = data[21:16];
    value.cycle = env.apb[side].last_access;
    if (seq_t'(value.tx_next - value.tx_ack) > WindowBound)
      tb_error($sformatf("%s SEQUENCE: TX_NEXT %0d TX_ACK %0d, more than %0d flits in the replay buffer",
                         end_name(side), value.tx_next, value.tx_ack, WindowBound));
  endtask

  task read_both(output sequence_t at_a, output sequence_t at_b);
    fork
      read_sequence(EndA, at_a);
      read_sequence(EndB, at_b);
    join
  endtask

  // Ack ahead of tx_send after a resume
  task ack_beyond_send();
    localparam int unsigned Positions = 10;
    localparam seq_t FirstLost = 59;

    // One link-flit round trip, twice the latency target of 3 + P
    int unsigned round_trip = 2 * (3 + tests.phy_latency);

    env.min_flits = 500;
    tests.bring_up();

    // The 40 lost flits from B would otherwise start an error-rate retrain at A, and 40 retrains
    // would pass the retrain limit
    env.apb[EndA].write(LlRegErrorLimit, 255);
    env.write_both(LlRegRetrainLimit, 255);

    // One-flit packets from A on all its adaptive credits, every slot at B freed at once
    env.router[EndB].delay_min = 0;
    env.router[EndB].delay_max = 0;
    env.router[EndA].singles = 1000000;
    env.wait_cycles(300);

    for (int position = 0; position < Positions; position++)
      for (int round = 0; round < 4; round++) begin
        ack_round(seq_t'(FirstLost + position), round[0] ? EndA : EndB, round[1], round_trip);
        env.wait_cycles(300);
      end

    // Both ways to finish, so that B's direction carries traffic too
    env.router[EndA].singles = 0;
    env.traffic(50);
    env.wait_delivered(500, 5000, "after the rounds");
    env.quiesce();
    tests.expect_retrains(EndA, 0, 0, 0, 2 * Positions, 2 * Positions);
    tests.expect_retrains(EndB, 0, 0, 0, 2 * Positions, 2 * Positions);
    tests.expect_masks('1, '1);
    for (int side = 0; side < 2; side++) tests.expect_no_downs(side);
  endtask

  // With every flit from B lost, the credits of the flits before s are held back too, and B holds only
  // what A's router had left. With only the NAKs lost, B holds all that A's 16 credits allow.
  task ack_round(seq_t lost, int starter, bit nak_only, int unsigned round_trip);
    sequence_t at_a;
    sequence_t at_b;
    sequence_t first_ack;
    int unsigned lost_cycle;
    int unsigned start;
    int unsigned gap;
    string what = $sformatf("flit %0d lost, %s from B lost, retrain at %s", lost,
                            nak_only ? "NAKs" : "every flit", end_name(starter));

    // Flit s from A, then link flits from B for 40 cycles
    env.phy[EndA].corrupt_match = MatchSeq;
    env.phy[EndA].corrupt_value = lost;
    env.phy[EndA].corrupt_left = 1;
    tests.wait_until_corrupted(EndA, 500, what);
    lost_cycle = env.phy[EndA].last_corrupt_cycle;
    if (nak_only) begin
      env.phy[EndB].corrupt_match = MatchNak;
      env.phy[EndB].corrupt_left = 40;
      fork
        begin
          env.wait_cycles(40);
          env.phy[EndB].corrupt_left = 0;
        end
      join_none
    end else begin
      env.phy[EndB].burst_lanes = '1;
      env.phy[EndB].burst_left = 40;
    end

    // B still waits for s, holding what A sent after it
    while (now() - lost_cycle < 14) env.wait_cycles(1);
    read_both(at_a, at_b);
    $display("cycle %0d: %s, A TX_NEXT %0d TX_ACK %0d, B RX_EXPECT %0d", now(), what, at_a.tx_next,
             at_a.tx_ack, at_b.rx_expect);
    if (at_b.rx_expect != lost)
      tb_error($sformatf("%s: B RX_EXPECT %0d before the retrain, expected %0d", what, at_b.rx_expect, lost));
    while (now() - lost_cycle < 20) env.wait_cycles(1);
    env.request_retrain(starter == EndA, starter == EndB);

    // The first ack beyond s that B sends after the resume
    start = now();
    do begin
      read_both(at_a, at_b);
      if (now() - start > kz_link_tb_tests::RetrainWait + kz_link_tb_tests::ActiveLimit) begin
        tb_error($sformatf("%s: B RX_EXPECT still %0d after %0d cycles", what, lost, now() - start));
        return;
      end
    end while (at_b.rx_expect == lost);
    first_ack = at_b;

    // A's TX_ACK must reach it within one link-flit round trip
    while (seq_t'(at_a.tx_ack - lost) < seq_t'(first_ack.rx_expect - lost) &&
           at_a.cycle - first_ack.cycle <= 200)
      read_sequence(EndA, at_a);
    gap = at_a.cycle - first_ack.cycle;
    $display("cycle %0d: %s, B RX_EXPECT %0d at cycle %0d, A TX_ACK %0d at cycle %0d", now(), what,
             first_ack.rx_expect, first_ack.cycle, at_a.tx_ack, at_a.cycle);
    env.result($sformatf("ack_beyond_send_%0d_%s_%s", lost, nak_only ? "nak" : "all", end_name(starter)), gap,
               "cycles", round_trip, 1, 1, ReadPeriod);

    // Router A gets its credits back now, which is when a buffer that kept its old entries overflows
    repeat (20) read_sequence(EndA, at_a);
    env.wait_active(kz_link_tb_tests::ActiveLimit, what);
  endtask

  // Active on the partner's flag alone, flagged set lost
  task flag_lost();
    localparam int unsigned FlagCount = 8;
    int unsigned skew;

    env.min_flits = 800;
    env.write_both(LlRegFlagCount, FlagCount);

    // First training, with B enabled 10 cycles after A
    // Each enable counts from the end of its write, three cycles after the call
    lose_flagged_sets(FlagCount - 1);
    env.set_enable(EndA, 1);
    env.wait_cycles(7);
    env.set_enable(EndB, 1);
    if (env.apb[EndB].last_access - env.apb[EndA].last_access != 10)
      tb_error($sformatf("B enabled %0d cycles after A, expected 10",
                         env.apb[EndB].last_access - env.apb[EndA].last_access));
    tests.recover("first training");
    skew = env.router[EndA].rise_cycle > env.router[EndB].rise_cycle ?
        env.router[EndA].rise_cycle - env.router[EndB].rise_cycle :
        env.router[EndB].rise_cycle - env.router[EndA].rise_cycle;
    env.result("flag_lost_link_up_skew", skew, "cycles", MaxSkew, 1);
    check_flag_training(FlagCount - 1, "first_training");
    env.traffic(60);
    env.wait_cycles(600);

    // Retrains by A, by B and by both in one cycle
    for (int round = 0; round < 3; round++) begin
      bit at_a = round != 1;
      bit at_b = round != 0;
      string what = round == 0 ? "retrain_a" : (round == 1 ? "retrain_b" : "retrain_both");
      lose_flagged_sets(FlagCount - 1);
      env.request_retrain(at_a, at_b);
      env.wait_cycles(kz_link_tb_tests::RetrainWait);
      env.wait_active(kz_link_tb_tests::ActiveLimit, what);
      check_flag_training(FlagCount - 1, what);
      env.wait_cycles(600);
    end

    env.quiesce();
    tests.expect_retrains(EndA, 0, 0, 0, 2, 1);
    tests.expect_retrains(EndB, 0, 0, 0, 2, 1);
    tests.expect_masks('1, '1);
    for (int side = 0; side < 2; side++) tests.expect_no_downs(side);
  endtask

  // The next flagged config sets from A, in a row and on every lane
  function void lose_flagged_sets(int unsigned count);
    env.phy[EndA].corrupted_sets = 0;
    env.phy[EndA].corrupt_match = MatchFlagSet;
    env.phy[EndA].corrupt_left = count;
  endfunction

  // At x4 an end's last training set is the extra config set of its first Active cycle
  task check_flag_training(int unsigned lost, string what);
    int unsigned entry_a = env.phy[EndA].last_set_cycle;
    int unsigned entry_b = env.phy[EndB].last_set_cycle;
    if (env.phy[EndA].corrupted_sets != lost || env.phy[EndA].corrupt_left != 0)
      tb_error($sformatf("%s: %0d flagged sets from A corrupted, expected %0d", what, env.phy[EndA].corrupted_sets,
                         lost));
    env.phy[EndA].corrupt_left = 0;
    $display("cycle %0d: %s, last config set from A at cycle %0d, from B at cycle %0d", now(), what, entry_a,
             entry_b);
    env.result($sformatf("flag_lost_active_skew_%s", what), entry_a > entry_b ? entry_a - entry_b : entry_b - entry_a,
               "cycles", MaxSkew, 1);
  endtask
endclass
