// Network controls and link statistics, one slot per link end (node index * 6 + port - 1)
interface kz_tb_net_if
  import kz_pkg::*;
(
  input logic clk_i
);
  localparam int unsigned MaxNodes = 64;
  localparam int unsigned MaxEnds = MaxNodes * NumNetPorts;

  int unsigned cycle;

  // Controls, set by the environment
  logic        fail    [MaxEnds];
  int unsigned skew    [MaxEnds];
  int unsigned latency [MaxEnds];

  // Cycles after a break before this end's link_up falls, 0 to 8
  int unsigned drop_skew [MaxEnds];

  // Break the link when this end sends the flit at beat trip_beat of a packet on trip_lane.
  // A new trip_id arms one break, and the link stays down trip_hold cycles after it.
  int          trip_lane [MaxEnds];
  int          trip_beat [MaxEnds];
  int unsigned trip_id   [MaxEnds];
  int unsigned trip_hold [MaxEnds];

  // Shown at this end's inputs while valid, whatever the link state, and not counted
  kz_flit_t    stray_flit   [MaxEnds];
  kz_credit_t  stray_credit [MaxEnds];

  // Seen at each end
  logic        link_up [MaxEnds];
  logic        built   [MaxEnds];

  // Credits held by the sender at this end, per lane, counted at the pins
  int          credits [MaxEnds][NumLanes];
  int unsigned flits   [MaxEnds];

  initial begin
    for (int i = 0; i < MaxEnds; i++) begin
      drop_skew[i] = 0;
      trip_lane[i] = -1;
      trip_beat[i] = 0;
      trip_id[i] = 0;
      trip_hold[i] = 0;
      stray_flit[i] = '0;
      stray_credit[i] = '0;
    end
  end
endinterface
