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

  initial
    for (int lane = 0; lane < NumPhyLanes; lane++) lane_mode[lane] = LaneAlive;
endinterface
