// Network testbench with an all-reduce engine at every node

package kz_tb_ar_pkg;
  import kz_tb_pkg::*;
  import kz_ar_tb_pkg::kz_ar_tb_firmware;

  typedef class kz_tb_ar_env;

  // Set by the top before the environment is built
  virtual kz_ar_tb_node_if ar_vif[MaxNodes];

  // Bytes of every collective a test posted, by collective number
  int unsigned coll_bytes[int unsigned];

  // Engine flits of every engine packet in the network, by scoreboard id
  bit [127:0]  tunnel_beats[int unsigned][$];
  int unsigned tunnel_length_of[int unsigned];

  // Every engine packet the routers take, printed with +ar_trace=1
  bit trace = $test$plusargs("ar_trace");

  // Engine packets by node index
  int unsigned engine_sent[int];
  int unsigned engine_received[int];
  int unsigned engine_ejected[int];

  // Scoreboard ids of engine packets: odd, so that bit 48 stays set, and apart from the host's
  function automatic int unsigned tunnel_id(int index, int unsigned serial);
    return 32'h8000_0001 | ((serial & 32'h00FF_FFFF) << 7) | (32'(index & 63) << 1);
  endfunction

  function automatic bit engine_head(bit [127:0] data, bit reinject);
    return data[48] && !reinject;
  endfunction

  // Flits of an engine packet by its head: a data packet carries its piece, every other kind is
  // one flit. A piece of no posted collective gets the longest packet, so that its length is
  // checked at the tail.
  function automatic int tunnel_length(bit [127:0] head);
    int unsigned coll = head[67:52];
    int unsigned piece = head[122:99];
    int unsigned bytes;
    if (head[51:49] != 3'd0) return 1;
    if (!coll_bytes.exists(coll)) return kz_pkg::MaxPacketFlits;
    bytes = coll_bytes[coll];
    if (piece >= (bytes + 127) / 128) return kz_pkg::MaxPacketFlits;
    bytes -= 128 * piece;
    if (bytes > 128) bytes = 128;
    return 1 + (bytes + 15) / 16;
  endfunction

  // Head toward the router: the engine's header bits 47:0 under a scoreboard packet's payload
  function automatic bit [127:0] tunnel_head(int index, int unsigned id, bit [127:0] data,
                                             bit reinject);
    int length;
    if (!engine_head(data, reinject) || scoreboard == null) return data;
    length = tunnel_length(data);
    data[kz_tb_packet::IdLsb+:32] = id;
    data[kz_tb_packet::LengthLsb+:4] = 4'(length);
    data[kz_tb_packet::SourceLsb+:12] = 12'(scoreboard.node_of[index]);
    data[kz_tb_packet::ChecksumLsb+:32] = kz_tb_packet::checksum_of(id, length);
    return data;
  endfunction

  function automatic bit tunnel_known(bit [127:0] head);
    return head[48] && tunnel_beats.exists(head[kz_tb_packet::IdLsb+:32]);
  endfunction

  // Flit toward the engine: what the router wrote in bits 47:0 of the head, the engine's own bits
  // everywhere else
  function automatic bit [127:0] tunnel_restore(bit [127:0] data, int beat, int unsigned id);
    if (!tunnel_beats.exists(id) || beat >= tunnel_beats[id].size()) return data;
    if (beat == 0) return {tunnel_beats[id][0][127:48], data[47:0]};
    return tunnel_beats[id][beat];
  endfunction

  // The router took the head: the scoreboard follows the packet from here
  function automatic void tunnel_inject(int index, int unsigned id, bit [127:0] data);
    kz_tb_packet packet;
    int length = tunnel_length(data);
    packet = new(id, scoreboard.node_of[index], int'(data[11:0]), length, net_vif.cycle);
    scoreboard.packets[id] = packet;
    scoreboard.created++;
    tunnel_beats[id].delete();
    tunnel_beats[id].push_back(data);
    tunnel_length_of[id] = length;
    engine_sent[index] = engine_sent.exists(index) ? engine_sent[index] + 1 : 1;
    if (trace)
      $display("ar trace: cycle %0d %03h->%03h kind %0d coll %0d phase %0d fields %015h",
               net_vif.cycle, scoreboard.node_of[index], data[11:0], data[51:49], data[67:52],
               data[70:68], data[127:71]);
    scoreboard.on_inject(packet, index, net_vif.cycle);
  endfunction

  function automatic void tunnel_body(int unsigned id, bit [127:0] data);
    if (tunnel_beats.exists(id)) tunnel_beats[id].push_back(data);
  endfunction

  function automatic void tunnel_sent(int index, int unsigned id, int beats);
    if (!tunnel_length_of.exists(id) || tunnel_length_of[id] == beats) return;
    tb_error($sformatf("engine at node %03h: packet of %0d flits, its head %032h gives %0d",
                       scoreboard.node_of[index], beats, tunnel_beats[id][0],
                       tunnel_length_of[id]));
  endfunction

  // The engine took the tail. An engine packet that the router ejected is dropped by the
  // engine and never reinjected, which the scoreboard knows as a drop by the user, so the
  // reinjection store is shown full for the call.
  function automatic void tunnel_egress(int index, int unsigned id, bit [127:0] beats[$],
                                        kz_pkg::kz_axis_out_user_t users[$]);
    if (users[0].reinject) begin
      int depth = scoreboard.ingress[index].reinject_depth;
      engine_ejected[index] = engine_ejected.exists(index) ? engine_ejected[index] + 1 : 1;
      scoreboard.ingress[index].reinject_depth = 0;
      scoreboard.on_egress(index, beats, users, net_vif.cycle);
      scoreboard.ingress[index].reinject_depth = depth;
    end else begin
      engine_received[index] = engine_received.exists(index) ? engine_received[index] + 1 : 1;
      scoreboard.on_egress(index, beats, users, net_vif.cycle);
    end
    tunnel_beats.delete(id);
    tunnel_length_of.delete(id);
  endfunction

  function automatic int unsigned count_of(int unsigned counts[int], int index);
    return counts.exists(index) ? counts[index] : 0;
  endfunction

  `include "kz_tb_ar_env.svh"
  `include "kz_tb_tests_ar.svh"

endpackage
