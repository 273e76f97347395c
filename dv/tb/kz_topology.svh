// Torus shape of the network under test, with its failed links and nodes

`ifndef KZ_TOPOLOGY_SVH
`define KZ_TOPOLOGY_SVH

class kz_topology;
  int kx, ky, kz;

  // Existing node ids in ascending order
  int nodes[$];

  // Failed link ends, keyed by node * 8 + port, and dead nodes
  bit failed[int];
  bit dead[int];

  function new(int kx, int ky, int kz);
    this.kx = kx;
    this.ky = ky;
    this.kz = kz;
    if (kx < 1 || kx > 16 || ky < 1 || ky > 16 || kz < 1 || kz > 16)
      $error("topology: radices %0d x %0d x %0d out of 1..16", kx, ky, kz);
    for (int z = 0; z < kz; z++)
      for (int y = 0; y < ky; y++)
        for (int x = 0; x < kx; x++)
          nodes.push_back(node_id(x, y, z));
  endfunction

  function int num_nodes();
    return kx * ky * kz;
  endfunction

  function int node_id(int x, int y, int z);
    return (z << 8) | (y << 4) | x;
  endfunction

  function void coords(int id, output int x, output int y, output int z);
    x = id & 15;
    y = (id >> 4) & 15;
    z = (id >> 8) & 15;
  endfunction

  // Dimension helpers, dimension 0 = x
  function int radix(int dim);
    case (dim)
      0: return kx;
      1: return ky;
      default: return kz;
    endcase
  endfunction

  function int coord(int id, int dim);
    return (id >> (4 * dim)) & 15;
  endfunction

  function int with_coord(int id, int dim, int value);
    return (id & ~(15 << (4 * dim))) | (value << (4 * dim));
  endfunction

  static function int port_dim(int port);
    return (port - 1) / 2;
  endfunction

  static function bit port_plus(int port);
    return port[0];
  endfunction

  static function int opposite(int port);
    return port[0] ? port + 1 : port - 1;
  endfunction

  function bit exists(int id);
    if (id < 0 || id > 4095) return 0;
    return coord(id, 0) < kx && coord(id, 1) < ky && coord(id, 2) < kz;
  endfunction

  function bit alive(int id);
    return exists(id) && !dead.exists(id);
  endfunction

  // Radix 2 gives X+ and X- the same neighbour over two distinct links
  function int neighbour(int node, int port);
    int dim, k, c;
    if (!exists(node) || port < 1 || port > 6) return -1;
    dim = port_dim(port);
    k = radix(dim);
    if (k < 2) return -1;
    c = coord(node, dim);
    c = port_plus(port) ? (c + 1) % k : (c + k - 1) % k;
    return with_coord(node, dim, c);
  endfunction

  // Faults
  function void fail_link(int node, int port);
    int other = neighbour(node, port);
    if (other < 0) begin
      $error("topology: node %03h has no link on port %0d", node, port);
      return;
    end
    failed[node * 8 + port] = 1;
    failed[other * 8 + opposite(port)] = 1;
  endfunction

  function void restore_link(int node, int port);
    int other = neighbour(node, port);
    if (other < 0) return;
    failed.delete(node * 8 + port);
    failed.delete(other * 8 + opposite(port));
  endfunction

  function void fail_node(int node);
    if (!exists(node)) $error("topology: node %03h is outside the radices", node);
    else dead[node] = 1;
  endfunction

  function void restore_node(int node);
    dead.delete(node);
  endfunction

  function bit link_ok(int node, int port);
    int other = neighbour(node, port);
    if (other < 0) return 0;
    return alive(node) && alive(other) && !failed.exists(node * 8 + port);
  endfunction

  // A channel that is built but cannot carry flits
  function bit channel_failed(int node, int port);
    return neighbour(node, port) >= 0 && !link_ok(node, port);
  endfunction

  // Bit i = network port i+1
  function bit [5:0] live_mask(int node);
    bit [5:0] mask = '0;
    for (int port = 1; port <= 6; port++) mask[port-1] = link_ok(node, port);
    return mask;
  endfunction

  // Minimal torus directions per dimension, both on a tie at k/2
  function bit [5:0] minimal_ports(int node, int dest);
    bit [5:0] mask = '0;
    for (int dim = 0; dim < 3; dim++) begin
      int k = radix(dim);
      int offset;
      if (k < 2) continue;
      offset = (coord(dest, dim) - coord(node, dim) + k) % k;
      if (offset == 0) continue;
      if (2 * offset <= k) mask[2*dim] = 1;
      if (2 * offset >= k) mask[2*dim+1] = 1;
    end
    return mask;
  endfunction

  function int torus_distance(int a, int b);
    int total = 0;
    for (int dim = 0; dim < 3; dim++) begin
      int k = radix(dim);
      int offset = (coord(b, dim) - coord(a, dim) + k) % k;
      total += (2 * offset <= k) ? offset : k - offset;
    end
    return total;
  endfunction

  function kz_topology copy();
    kz_topology twin = new(kx, ky, kz);
    twin.failed = failed;
    twin.dead = dead;
    return twin;
  endfunction
endclass

`endif
