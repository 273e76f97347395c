// Link layers of the network: their register ports, PHY controls and link state history

// Set by the link blocks at time 0, by link end (node index * 6 + port - 1). The PHY of an end
// is the direction it sends on.
virtual kz_tb_link_end_if link_vif[MaxEnds];
virtual kz_link_tb_phy_if phy_vif[MaxEnds];

// Edges of link_up at each end
int unsigned link_rises[MaxEnds];
int unsigned link_falls[MaxEnds];
int unsigned link_rise_cycle[MaxEnds];
int unsigned link_fall_cycle[MaxEnds];
int unsigned link_rise_skew_max;
int unsigned link_fall_skew_max;

// Router-pin to router-pin latency of the heads that cross a link layer, less the PHY's share,
// and the PHY latency of the same hops
bit          link_latency_on;
int unsigned link_latency_share[int];
int unsigned link_latency_phy[int];

// Arrival cycles at the receiver of one direction, named by its sending end
int          link_watch_end = -1;
int unsigned link_watch_cycles[$];

function automatic void link_layer_edge(int link_end, int far_end, bit rise);
  int unsigned now = net_vif.cycle;
  if (rise) begin
    link_rises[link_end]++;
    link_rise_cycle[link_end] = now;
    if (link_rises[far_end] == link_rises[link_end]) begin
      int unsigned skew = now - link_rise_cycle[far_end];
      if (skew > link_rise_skew_max) link_rise_skew_max = skew;
      if (skew > 8 && monitors_on)
        tb_error($sformatf("link ends %0d and %0d: link_up rose %0d cycles apart", link_end, far_end, skew));
    end
  end else begin
    link_falls[link_end]++;
    link_fall_cycle[link_end] = now;
    if (link_falls[far_end] == link_falls[link_end]) begin
      int unsigned skew = now - link_fall_cycle[far_end];
      if (skew > link_fall_skew_max) link_fall_skew_max = skew;
    end
  end
endfunction

function automatic void link_layer_arrival(int link_end, kz_pkg::kz_flit_t flit, int unsigned cycles,
                                           int unsigned phy_cycles);
  if (link_latency_on && flit.head) begin
    link_latency_share[int'(cycles) - int'(phy_cycles)]++;
    link_latency_phy[int'(phy_cycles)]++;
  end
  if (link_end == link_watch_end) link_watch_cycles.push_back(net_vif.cycle);
endfunction

// APB4 master of one link layer. A transfer waits for the end of a reset of the link layer,
// and one cut by a reset starts again.
class kz_tb_link_apb extends kz_apb_port;
  virtual kz_tb_link_end_if vif;
  int link_end;
  semaphore lock;
  time last_end = -1;
  int unsigned wait_limit = 200;

  function new(virtual kz_tb_link_end_if vif, int link_end);
    this.vif = vif;
    this.link_end = link_end;
    lock = new(1);
  endfunction

  task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit slverr);
    int unsigned waited = 0;
    bit cut;
    kz_pkg::kz_apb_req_t req;
    lock.get(1);
    if (last_end != $time) @(posedge vif.clk_i);
    do begin
      cut = 0;
      while (vif.rst_n !== 1'b1) @(posedge vif.clk_i);
      req = '0;
      req.psel = 1'b1;
      req.pwrite = write;
      req.paddr = addr;
      req.pwdata = wdata;
      req.pstrb = write ? 4'hF : 4'h0;
      vif.apb_req <= req;
      @(posedge vif.clk_i);
      req.penable = 1'b1;
      vif.apb_req <= req;
      forever begin
        @(posedge vif.clk_i);
        if (vif.rst_n !== 1'b1) begin
          cut = 1;
          vif.apb_req <= '0;
          break;
        end
        if (vif.apb_rsp.pready === 1'b1) break;
        waited++;
        if (waited == wait_limit) begin
          tb_error($sformatf("apb: link end %0d gave no PREADY in %0d cycles at %03h", link_end,
                             wait_limit, addr));
          break;
        end
      end
    end while (cut);
    rdata = vif.apb_rsp.prdata;
    slverr = vif.apb_rsp.pslverr === 1'b1;
    vif.apb_req <= '0;
    last_end = $time;
    lock.put(1);
  endtask

  virtual task write(bit [11:0] addr, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    transfer(1'b1, addr, data, unused, slverr);
  endtask

  virtual task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    transfer(1'b0, addr, '0, data, slverr);
  endtask

  virtual function int unsigned now();
    return net_vif.cycle;
  endfunction

  virtual task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge vif.clk_i);
  endtask

  virtual function bit in_reset();
    return vif.rst_n !== 1'b1;
  endfunction
endclass

// Every link layer of the network, driven through the firmware's link tasks
class kz_tb_link_layers;
  kz_topology topo;
  virtual kz_tb_net_if net;
  kz_tb_link_apb apb[int];
  int node_of_end[int];
  int port_of_end[int];

  // Cycles from the later router enable to link_up at every live link: training and margin
  int unsigned train_limit = 4000;

  function new(kz_topology topo, virtual kz_tb_net_if net);
    this.topo = topo;
    this.net = net;
    foreach (topo.nodes[i])
      for (int port = 1; port <= kz_pkg::NumNetPorts; port++) begin
        int link_end = i * kz_pkg::NumNetPorts + port - 1;
        if (link_vif[link_end] == null) continue;
        apb[link_end] = new(link_vif[link_end], link_end);
        node_of_end[link_end] = topo.nodes[i];
        port_of_end[link_end] = port;
      end
  endfunction

  function void set_reset(bit active);
    foreach (apb[link_end]) link_vif[link_end].rst_n <= !active;
  endfunction

  // Every link layer at the node's ports
  task enable_node(kz_firmware firmware, int index);
    for (int port = 1; port <= kz_pkg::NumNetPorts; port++) begin
      int link_end = index * kz_pkg::NumNetPorts + port - 1;
      if (apb.exists(link_end)) firmware.enable_link(node_of_end[link_end], port, apb[link_end]);
    end
  endtask

  // Until every link the topology holds live is up at both ends
  task wait_trained(output int unsigned waited);
    waited = 0;
    while (waited < train_limit) begin
      bit all_up = 1;
      foreach (apb[link_end])
        if (topo.link_ok(node_of_end[link_end], port_of_end[link_end]) && net.link_up[link_end] !== 1'b1)
          all_up = 0;
      if (all_up) return;
      @(posedge net.clk_i);
      waited++;
    end
    foreach (apb[link_end])
      if (topo.link_ok(node_of_end[link_end], port_of_end[link_end]) && net.link_up[link_end] !== 1'b1)
        tb_error($sformatf("link layer at node %03h port %0d: no link_up %0d cycles after enable",
                           node_of_end[link_end], port_of_end[link_end], train_limit));
  endtask

  // STATUS of every link layer on a live link: Active, x4 both ways, both routers ready
  task check_status(kz_firmware firmware);
    fork
      begin
        foreach (apb[link_end]) begin
          fork
            automatic int e = link_end;
            begin
              bit [31:0] status;
              if (topo.link_ok(node_of_end[e], port_of_end[e])) begin
                firmware.link_status(node_of_end[e], port_of_end[e], apb[e], status);
                if (status[2:0] != 3'(kz_ll_pkg::StateActive) || !status[3] || status[5:4] != 2'(kz_ll_pkg::WidthX4) ||
                    status[7:6] != 2'(kz_ll_pkg::WidthX4) || !status[16] || !status[17])
                  tb_error($sformatf("link layer at node %03h port %0d: STATUS %08h, expected Active at x4 with both routers ready",
                                     node_of_end[e], port_of_end[e], status));
              end
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  // One counter summed over the link layers given, every one when the list is empty
  task counter_total(kz_firmware firmware, int counter, int ends[$], output longint unsigned total);
    longint unsigned sum = 0;
    if (ends.size() == 0) foreach (apb[link_end]) ends.push_back(link_end);
    fork
      begin
        foreach (ends[k]) begin
          fork
            automatic int e = ends[k];
            begin
              bit [31:0] value;
              firmware.link_counter(node_of_end[e], port_of_end[e], apb[e], counter, value);
              sum += value;
            end
          join_none
        end
        wait fork;
      end
    join
    total = sum;
  endtask
endclass
