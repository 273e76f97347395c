// Link layer testbench classes

package kz_link_tb_pkg;

  import kz_pkg::*;
  import kz_ll_pkg::*;
  import kz_link_tb_defs_pkg::*;

  localparam int EndA = 0;
  localparam int EndB = 1;

  // Router port timing after a rise of link_up, counted in cycles with link_up high
  localparam int unsigned RxLiveRun = KzDefaultCfg.LinkHoldCycles + 2;
  localparam int unsigned TxLiveRun = KzDefaultCfg.LinkHoldCycles + KzDefaultCfg.LinkSettleCycles + 1;

  localparam int LaneDepth[NumLanes] = '{
    KzDefaultCfg.AdaptiveDepth,
    KzDefaultCfg.EscapeDepth,
    KzDefaultCfg.ControlDepth
  };

  localparam int unsigned MaxSkew = 8;

  // Counters, by bit of kz_ll_events_t
  localparam int CntCrcErrors = 0;
  localparam int CntNakSent = 1;
  localparam int CntNakReceived = 2;
  localparam int CntReplayNak = 3;
  localparam int CntReplayTimer = 4;
  localparam int CntRetrainLane = 5;
  localparam int CntRetrainError = 6;
  localparam int CntRetrainReplay = 7;
  localparam int CntRetrainFirmware = 8;
  localparam int CntRetrainPartner = 9;
  localparam int CntDownLanes = 10;
  localparam int CntDownTrainFailed = 11;
  localparam int CntDownRetrainLimit = 12;
  localparam int CntDownNotReady = 13;
  localparam int CntDownFirmware = 14;
  localparam int CntDownPartner = 15;
  localparam int CntWidthChanges = 16;
  localparam int CntFlitsSent = 17;
  localparam int CntFlitsReceived = 18;

  // Set by the top before the environment is built
  virtual kz_link_tb_if     tb_vif;
  virtual kz_link_tb_end_if end_vif [2];
  virtual kz_link_tb_phy_if phy_vif [2];

  int unsigned error_count = 0;
  int unsigned error_print_limit = 100;

  function automatic int unsigned now();
    return tb_vif.cycle;
  endfunction

  function automatic string end_name(int side);
    return side == EndA ? "A" : "B";
  endfunction

  function automatic void tb_error(string text);
    error_count++;
    if (error_count <= error_print_limit) $error("cycle %0d: %s", now(), text);
    else if (error_count == error_print_limit + 1) $error("more errors follow, counted only");
  endfunction

  function automatic string counter_name(int index);
    case (index)
      CntCrcErrors: return "CRC_ERRORS";
      CntNakSent: return "NAK_SENT";
      CntNakReceived: return "NAK_RECEIVED";
      CntReplayNak: return "REPLAY_NAK";
      CntReplayTimer: return "REPLAY_TIMER";
      CntRetrainLane: return "RETRAIN_LANE";
      CntRetrainError: return "RETRAIN_ERROR";
      CntRetrainReplay: return "RETRAIN_REPLAY";
      CntRetrainFirmware: return "RETRAIN_FIRMWARE";
      CntRetrainPartner: return "RETRAIN_PARTNER";
      CntDownLanes: return "DOWN_LANES";
      CntDownTrainFailed: return "DOWN_TRAIN_FAILED";
      CntDownRetrainLimit: return "DOWN_RETRAIN_LIMIT";
      CntDownNotReady: return "DOWN_NOT_READY";
      CntDownFirmware: return "DOWN_FIRMWARE";
      CntDownPartner: return "DOWN_PARTNER";
      CntWidthChanges: return "WIDTH_CHANGES";
      CntFlitsSent: return "FLITS_SENT";
      CntFlitsReceived: return "FLITS_RECEIVED";
      default: return $sformatf("counter %0d", index);
    endcase
  endfunction

  // Width and lanes that a good-lane mask gives
  function automatic width_e width_of(phy_mask_t mask);
    case ($countones(mask))
      4: return WidthX4;
      2, 3: return WidthX2;
      1: return WidthX1;
      default: return WidthNone;
    endcase
  endfunction

  function automatic phy_mask_t lanes_of(phy_mask_t mask);
    phy_mask_t lanes = '0;
    int taken = 0;
    int wanted;
    case (width_of(mask))
      WidthX4: wanted = 4;
      WidthX2: wanted = 2;
      WidthX1: wanted = 1;
      default: wanted = 0;
    endcase
    for (int lane = 0; lane < NumPhyLanes; lane++)
      if (mask[lane] && taken < wanted) begin
        lanes[lane] = 1'b1;
        taken++;
      end
    return lanes;
  endfunction

  typedef class kz_link_tb_scoreboard;
  typedef class kz_link_tb_cases;
  typedef class kz_link_tb_replay;

  `include "kz_link_tb_scoreboard.svh"
  `include "kz_link_tb_router.svh"
  `include "kz_link_tb_apb.svh"
  `include "kz_link_tb_env.svh"
  `include "kz_link_tb_tests.svh"
  `include "kz_link_tb_tests_cases.svh"
  `include "kz_link_tb_tests_replay.svh"
  // Last, because Verilator no longer finds std::semaphore once a covergroup precedes its use
  `include "kz_link_tb_coverage.svh"

  kz_link_tb_coverage coverage;

endpackage
