// Legal (port, lane) set of a head at one hop

`ifndef KZ_ROUTE_MODEL_SVH
`define KZ_ROUTE_MODEL_SVH

class kz_route_model;
  kz_topology topo;
  kz_fw_tables t;

  // Build without the detour table: the region flag is never consulted
  bit detour_table = 1;

  function new(kz_topology topo, kz_fw_tables t);
    this.topo = topo;
    this.t = t;
  endfunction

  static function int set_bit(int port, int lane);
    return port * 3 + lane;
  endfunction

  static function bit allows(bit [20:0] set, int port, int lane);
    return set[set_bit(port, lane)];
  endfunction

  function bit in_region(int node);
    return detour_table && t.in_region(node);
  endfunction

  // Live ports of a node: the topology's, unless the caller gives a mask
  function bit [5:0] live_ports(int node, int live);
    return live < 0 ? topo.live_mask(node) : 6'(live);
  endfunction

  // Every port with a neighbour, for checks that only ask whether a port was a legal choice
  function int built_ports(int node);
    int mask = 0;
    for (int port = 1; port <= 6; port++) if (topo.neighbour(node, port) >= 0) mask |= 1 << (port - 1);
    return mask;
  endfunction

  // Adaptive candidates before the recovery option
  function bit [5:0] adaptive_ports(int node, int dest, int live = -1);
    bit [5:0] ports = in_region(node) ? t.detour_mask(node, dest) : topo.minimal_ports(node, dest);
    return ports & live_ports(node, live);
  endfunction

  function bit [5:0] escape_ports(int node, int dest, bit phase, int live = -1);
    bit [5:0] ports = t.down_mask(node, dest);
    if (!phase) ports |= t.up_mask(node, dest);
    return ports & live_ports(node, live);
  endfunction

  // An escape or recovery head with no legal live port is ejected on its lane
  function bit [20:0] escape_set(int node, int dest, bit phase, int lane, int live = -1);
    bit [20:0] set = '0;
    bit [5:0] ports = escape_ports(node, dest, phase, live);
    if (ports == '0) set[set_bit(0, lane)] = 1;
    for (int port = 1; port <= 6; port++)
      if (ports[port-1]) set[set_bit(port, lane)] = 1;
    return set;
  endfunction

  function bit [20:0] legal_set(int node, int dest, int in_lane, bit phase, bit recovery_allowed,
                                int live = -1);
    bit [20:0] set = '0;
    if (dest == node) begin
      set[set_bit(0, in_lane)] = 1;
      return set;
    end
    if (in_lane == int'(kz_pkg::LaneAdaptive)) begin
      bit [5:0] ports = adaptive_ports(node, dest, live);
      for (int port = 1; port <= 6; port++)
        if (ports[port-1]) set[set_bit(port, int'(kz_pkg::LaneAdaptive))] = 1;
      if (recovery_allowed) set |= escape_set(node, dest, 1'b0, int'(kz_pkg::LaneEscape), live);
      return set;
    end
    return escape_set(node, dest, phase, in_lane, live);
  endfunction

  // Whether leaving on this port sets the header's phase bit
  function bit sets_phase(int node, int dest, int port);
    bit [5:0] mask = t.down_mask(node, dest);
    return port >= 1 && port <= 6 && mask[port-1];
  endfunction

  // Whether the route at this hop reads a table, and so the dead-node bitmap
  function bit uses_table(int node, int dest, int in_lane, bit recovery);
    if (dest == node) return 0;
    if (in_lane != int'(kz_pkg::LaneAdaptive)) return 1;
    return recovery || in_region(node);
  endfunction

  function bit dest_dead(int dest);
    return topo.exists(dest) && !topo.alive(dest);
  endfunction
endclass

`endif
