// Controls and statistics of the PHY model of one direction
interface kz_link_tb_phy_if
  import kz_ll_pkg::*;
  import kz_link_tb_defs_pkg::*;
(
  input logic clk_i
);
  // Controls
  int unsigned latency = 1;
  lane_mode_e  lane_mode [NumPhyLanes];
  int unsigned chunk_error_ppm = 0;
  int unsigned flit_error_ppm = 0;
  int unsigned burst_left = 0;
  phy_mask_t   burst_lanes = '1;
  int unsigned corrupt_left = 0;
  match_e      corrupt_match = MatchData;
  int unsigned corrupt_value = 0;

  // Statistics, counted at the sender's side of the model
  int unsigned corrupted_flits = 0;
  int unsigned corrupted_chunks = 0;
  int unsigned corrupted_sets = 0;
  int unsigned data_flits = 0;
  int unsigned nak_flits = 0;
  int unsigned test_sets = 0;
  int unsigned retrain_sets = 0;
  int unsigned config_sets = 0;
  int unsigned down_sets = 0;
  int unsigned last_corrupt_cycle = 0;
  int unsigned last_set_cycle = 0;
  int unsigned first_down_cycle = 0;

  // Replays of data flits, found at x4 from the numbers of in-order flits and idle flits
  int unsigned replayed_flits = 0;
  int unsigned last_replay_cycle = 0;

  // Per sequence number, the cycle of its last in-order send and its replays
  int unsigned sent_cycle [SeqSpace];
  int unsigned replays_of [SeqSpace];

  // Acks and NAKs put in place of the sender's at x4, with the CRC made good again. While
  // hold_ack is set every good link flit carries held_ack. The first good link flit from
  // nak_cycle on carries nak_value and nak_ack, and held_ack becomes nak_ack.
  logic        hold_ack = 1'b0;
  seq_t        held_ack = '0;
  logic        nak_pending = 1'b0;
  int unsigned nak_cycle = 0;
  kz_ll_nak_t  nak_value = '0;
  seq_t        nak_ack = '0;

  // Down and spare sets per lane, and those whose fields other than kind and lane are not 0
  int unsigned spare_sets [NumPhyLanes];
  int unsigned lane_down_sets [NumPhyLanes];
  int unsigned bad_sets = 0;
  chunk_t      first_bad_set = '0;
  int unsigned first_bad_lane = 0;
  int unsigned first_bad_cycle = 0;

  // Flagged config sets that went out in a row before the first link flit of each Active period
  int unsigned flag_run = 0;
  int unsigned active_entries = 0;
  int unsigned entry_flag_run = 0;
  int unsigned entry_cycle = 0;

  // Decode of the current cycle for the coverage: the sender's link flit at x4, the lanes
  // that carry link flit chunks, its first good set, and the flit after the model's errors
  logic        sent_good = 1'b0;
  kz_ll_flit_t sent = '0;
  int unsigned flit_lanes = 0;
  logic        set_seen = 1'b0;
  kz_ll_set_t  set = '0;
  logic        received_good = 1'b0;
  kz_ll_flit_t received = '0;

  initial begin
    for (int lane = 0; lane < NumPhyLanes; lane++) begin
      lane_mode[lane] = LaneAlive;
      spare_sets[lane] = 0;
      lane_down_sets[lane] = 0;
    end
    for (int seq = 0; seq < SeqSpace; seq++) begin
      sent_cycle[seq] = 0;
      replays_of[seq] = 0;
    end
  end
endinterface
