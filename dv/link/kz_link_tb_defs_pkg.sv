// Names shared by the PHY model and the test classes

package kz_link_tb_defs_pkg;

  typedef enum int {
    LaneAlive,
    LaneSilent,
    LaneLoud
  } lane_mode_e;

  // Link flits and sets that a targeted corruption picks
  typedef enum int {
    MatchData,
    MatchNak,
    MatchSeq,
    MatchTag,
    MatchFlagSet,
    MatchAnyFlit
  } match_e;

endpackage
