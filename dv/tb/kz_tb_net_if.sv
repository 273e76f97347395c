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

  // Seen at each end
  logic        link_up [MaxEnds];
  logic        built   [MaxEnds];

  // Credits held by the sender at this end, per lane, counted at the pins
  int          credits [MaxEnds][NumLanes];
  int unsigned flits   [MaxEnds];
endinterface
