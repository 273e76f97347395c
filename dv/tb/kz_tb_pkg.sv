// Network testbench classes

package kz_tb_pkg;

  localparam int unsigned MaxNodes = 64;
  localparam int unsigned MaxEnds = MaxNodes * kz_pkg::NumNetPorts;

  typedef class kz_tb_scoreboard;
  typedef class kz_tb_tests_epoch;
  typedef class kz_tb_tests_long;
  typedef class kz_tb_tests_cover;

  // Set by the top before the environment is built
  virtual kz_tb_node_if node_vif[MaxNodes];
  virtual kz_tb_net_if  net_vif;
  kz_tb_scoreboard      scoreboard;

  int unsigned error_count;
  int unsigned error_print_limit = 200;

  function automatic void tb_error(string text);
    error_count++;
    if (error_count <= error_print_limit) $error("cycle %0d: %s", net_vif.cycle, text);
    else if (error_count == error_print_limit + 1) $error("more errors follow, counted only");
  endfunction

  // Hooks of the link models. Reset is low from time zero with no falling edge, so the routers
  // only take it at a clock edge. The links are checked from the end of the first reset on.
  bit monitors_on;

  function automatic void link_dropped(int index, int port);
    if (scoreboard != null) scoreboard.on_link_dropped(index, port);
  endfunction

  function automatic void link_error(int index, int port, string text);
    int node = scoreboard != null ? scoreboard.node_of[index] : index;
    if (monitors_on) tb_error($sformatf("link from node %03h port %0d: %s", node, port, text));
  endfunction

  `include "kz_topology.svh"
  `include "kz_firmware.svh"
  `include "kz_route_model.svh"
  `include "kz_tb_packet.svh"
  `include "kz_tb_coverage.svh"
  `include "kz_tb_apb.svh"
  `include "kz_tb_axis.svh"
  `include "kz_tb_scoreboard.svh"
  `include "kz_tb_env.svh"
  `include "kz_tb_tests.svh"
  `include "kz_tb_tests_fault.svh"
  `include "kz_tb_tests_epoch.svh"
  `include "kz_tb_tests_long.svh"
  `include "kz_tb_tests_cover.svh"

endpackage
