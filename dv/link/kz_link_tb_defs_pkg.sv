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

  // A down or spare set as it must look: kind, lane and marker, every other field 0. Built here
  // rather than with make_set, so that the check does not share the design's code.
  function automatic logic [47:0] bare_set(logic [1:0] kind, int lane);
    logic [39:0] fields;
    logic [7:0]  check;
    logic        feedback;
    fields = '0;
    fields[1:0] = kind;
    fields[3:2] = lane[1:0];
    fields[39:32] = 8'hB5;
    check = '0;
    for (int i = 39; i >= 0; i--) begin
      feedback = check[7] ^ fields[i];
      check = {check[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return {check ^ 8'hFF, fields};
  endfunction

endpackage
