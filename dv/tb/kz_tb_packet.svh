// Test packet: identity, route state seen by the monitors, and its payload

typedef enum int {
  PacketQueued,
  PacketInFlight,
  PacketDelivered,
  PacketEjected,
  PacketLost
} kz_tb_packet_state_e;

class kz_tb_packet;
  // Payload fields of the head, above the header
  localparam int unsigned IdLsb = 48;
  localparam int unsigned LengthLsb = 80;
  localparam int unsigned SourceLsb = 84;
  localparam int unsigned ChecksumLsb = 96;

  int unsigned id;
  int          src;
  int          dest;
  int          length;
  bit          reinject;
  kz_tb_packet_state_e state = PacketQueued;

  int unsigned create_cycle;
  int unsigned inject_cycle;
  int unsigned deliver_cycle;

  // Where the head is by the monitors, and what it carried on arrival
  int          at_node;
  int          in_lane;
  bit          phase;
  bit          went_down;
  int          hops;
  bit          by_link;
  int unsigned arrive_cycle;
  int          path[$];
  int          lanes[$];
  int          recovered_at = -1;

  // Injected while its source had no current bank, so it carries no epoch
  bit          no_epoch;

  // Control message: the payload it was sent with, and the neighbour port when it has one
  bit          control;
  bit          neighbour;
  int          nbr_port;
  bit          fixed_payload;
  bit [79:0]   payload;

  function new(int unsigned id, int src, int dest, int length, int unsigned cycle);
    this.id = id;
    this.src = src;
    this.dest = dest;
    this.length = length;
    create_cycle = cycle;
    at_node = src;
    in_lane = int'(kz_pkg::LaneAdaptive);
    path.push_back(src);
  endfunction

  static function bit [31:0] mix(bit [31:0] value);
    value ^= value >> 16;
    value *= 32'h7feb_352d;
    value ^= value >> 15;
    value *= 32'h846c_a68b;
    value ^= value >> 16;
    return value;
  endfunction

  // Body beat 1..length-1, a function of the id alone
  static function bit [127:0] body_beat(int unsigned id, int beat);
    bit [127:0] data;
    for (int word = 0; word < 4; word++)
      data[32*word+:32] = mix(id * 32'h9e37_79b9 + 32'(beat * 4 + word + 1));
    return data;
  endfunction

  static function bit [31:0] checksum_of(int unsigned id, int length);
    bit [31:0] sum = mix(id ^ 32'(length << 24));
    for (int beat = 1; beat < length; beat++) begin
      bit [127:0] data = body_beat(id, beat);
      for (int word = 0; word < 4; word++) sum = mix(sum ^ data[32*word+:32]);
    end
    return sum;
  endfunction

  // Bits the router never touches
  function bit [127:48] head_payload();
    bit [127:0] data = '0;
    if (fixed_payload) return payload;
    data[IdLsb+:32] = id;
    data[LengthLsb+:4] = 4'(length);
    data[SourceLsb+:12] = 12'(src);
    data[ChecksumLsb+:32] = checksum_of(id, length);
    return data[127:48];
  endfunction

  // Fields the router fills in are sent with junk, which it must overwrite
  function bit [127:0] head_beat();
    bit [127:0] data;
    data[127:48] = head_payload();
    data[47:42] = '0;
    data[41:12] = 30'(mix(id ^ 32'h5a5a_0f0f));
    data[11:0] = 12'(dest);
    return data;
  endfunction

  function bit [127:0] beat_data(int beat);
    return beat == 0 ? head_beat() : body_beat(id, beat);
  endfunction

  function string describe();
    string text = $sformatf("packet %0d %03h->%03h len %0d", id, src, dest, length);
    text = {text, " path"};
    foreach (path[i]) text = {text, $sformatf(" %03h", path[i])};
    return text;
  endfunction
endclass
