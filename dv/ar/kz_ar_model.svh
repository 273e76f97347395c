// Collective reference model: every rank's destination bytes, reduced in ring order
//
// model = new(kx, ky, kz); model.set_input(rank, bytes) for each rank (rx + kx * (ry + ky * rz));
// model.run(dtype, op, count); model.result(rank) is the destination. expected_status() gives the
// outcome of a fault, whose origins are node numbers set with model.comm.set_node().

`ifndef KZ_AR_MODEL_SVH
`define KZ_AR_MODEL_SVH

typedef byte unsigned kz_ar_bytes_t[];

// Faults the status prediction knows
typedef enum int {
  FaultNone,
  // node never answers anything
  FaultSilent,
  // node reset in mid-collective and left disabled
  FaultReset,
  FaultMemory,
  FaultDescriptor,
  FaultFirmware
} kz_ar_fault_e;

// Outcome allowed at one node for the collective that the fault hits. Masks have bit n set for
// cause_e value n. A collective queued behind it ends with a cause in later_causes.
typedef struct {
  bit        record;
  bit [15:0] causes;
  bit [15:0] remote_causes;
  int        origins[$];
  bit [15:0] later_causes;
} kz_ar_expect_t;

// One rank's part of a phase, in pieces
typedef struct {
  phase_e      phase;
  int unsigned region_base;
  int unsigned region_end;
  int unsigned chunk;
  int unsigned send_total;
  int unsigned recv_total;
  int unsigned send_first;
} kz_ar_phase_plan_t;

typedef kz_ar_phase_plan_t kz_ar_plan_t[$];

// Ring sizes and the node number at every rank
class kz_ar_comm;
  int unsigned size[3];
  int          node_at[];

  function new(int unsigned kx, int unsigned ky, int unsigned kz);
    size = '{kx, ky, kz};
    node_at = new[kx * ky * kz];
    foreach (node_at[member]) node_at[member] = member;
  endfunction

  function int unsigned members();
    return size[0] * size[1] * size[2];
  endfunction

  function int unsigned stride(int unsigned dim);
    return (dim == 0) ? 1 : (dim == 1) ? size[0] : size[0] * size[1];
  endfunction

  function int unsigned rank_of_member(int unsigned member, int unsigned dim);
    return (member / stride(dim)) % size[dim];
  endfunction

  function int unsigned member_at(int unsigned rx, int unsigned ry, int unsigned rz);
    return rx + size[0] * (ry + size[1] * rz);
  endfunction

  function void set_node(int unsigned rx, int unsigned ry, int unsigned rz, int node);
    node_at[member_at(rx, ry, rz)] = node;
  endfunction

  function int member_of(int node);
    foreach (node_at[member]) if (node_at[member] == node) return member;
    return -1;
  endfunction

  // Member one step round the ring of a dimension, delta +1 or -1
  function int unsigned neighbour(int unsigned member, int unsigned dim, int delta);
    int unsigned rank = rank_of_member(member, dim);
    int unsigned next = (rank + size[dim] + delta) % size[dim];
    return member - rank * stride(dim) + next * stride(dim);
  endfunction

  // Register values of a node
  function int unsigned rank(int node, int unsigned dim);
    return rank_of_member(member_of(node), dim);
  endfunction

  function int succ(int node, int unsigned dim);
    return node_at[neighbour(member_of(node), dim, 1)];
  endfunction

  function int pred(int node, int unsigned dim);
    return node_at[neighbour(member_of(node), dim, -1)];
  endfunction
endclass

class kz_ar_model;
  kz_ar_comm         comm;
  kz_ar_desc_t       desc;
  int unsigned       total_bytes;
  int unsigned       num_pieces;
  bit                in_place;
  int unsigned       model_errors;

  // By rank
  kz_ar_bytes_t      source[];
  kz_ar_bytes_t      dest[];
  bit                written[][];
  kz_ar_plan_t       plans[];
  int unsigned       region_base[];
  int unsigned       region_end[];

  function new(int unsigned kx, int unsigned ky, int unsigned kz);
    comm    = new(kx, ky, kz);
    source  = new[comm.members()];
    dest    = new[comm.members()];
    written = new[comm.members()];
    plans   = new[comm.members()];
    region_base = new[comm.members()];
    region_end  = new[comm.members()];
  endfunction

  function void model_error(string text);
    model_errors++;
    $error("all-reduce model: %s", text);
  endfunction

  // Source bytes of a rank, elements little-endian as in memory
  function void set_input(int unsigned rank, kz_ar_bytes_t bytes);
    source[rank] = bytes;
  endfunction

  // Destination bytes of a rank after run(), count times the element size
  function kz_ar_bytes_t result(int unsigned rank);
    return dest[rank];
  endfunction

  // Phases of a rank in order, empty for the copy
  function kz_ar_plan_t plan(int unsigned rank);
    return plans[rank];
  endfunction

  static function int unsigned wrap(int value, int unsigned k);
    return int'((value % int'(k) + int'(k)) % int'(k));
  endfunction

  static function int unsigned chunk_size(int unsigned base, int unsigned region_end,
                                          int unsigned k);
    return (region_end > base) ? (region_end - base + k - 1) / k : 0;
  endfunction

  // Pieces [low, high) of chunk j, empty where it starts at or past the region's end
  static function void chunk_bounds(int unsigned base, int unsigned region_end, int unsigned k,
                                    int unsigned j, output int unsigned low,
                                    output int unsigned high);
    int unsigned size = chunk_size(base, region_end, k);
    low  = base + j * size;
    high = low + size;
    if (high > region_end) high = region_end;
    if (low >= region_end) begin
      low  = region_end;
      high = region_end;
    end
  endfunction

  function int unsigned piece_bytes(int unsigned piece);
    return (piece == num_pieces - 1) ? total_bytes - 128 * piece : 128;
  endfunction

  // Bytes of pieces [low, high) from the source or the destination
  function kz_ar_bytes_t read_pieces(int unsigned member, int unsigned low, int unsigned high,
                                     bit from_source);
    kz_ar_bytes_t bytes;
    int unsigned  first = 128 * low;
    int unsigned  last = (high > low) ? 128 * (high - 1) + piece_bytes(high - 1) : first;
    bytes = new[last - first];
    for (int unsigned piece = low; piece < high; piece++)
      if (!(from_source && !in_place) && !written[member][piece])
        model_error($sformatf("node %03h reads piece %0d of the destination before it is written",
                              comm.node_at[member], piece));
    for (int unsigned i = 0; i < last - first; i++)
      bytes[i] = (from_source && !in_place) ? source[member][first+i] : dest[member][first+i];
    return bytes;
  endfunction

  function void write_pieces(int unsigned member, int unsigned low, int unsigned high,
                             kz_ar_bytes_t bytes);
    int unsigned first = 128 * low;
    foreach (bytes[i]) dest[member][first+i] = bytes[i];
    for (int unsigned piece = low; piece < high; piece++) written[member][piece] = 1'b1;
  endfunction

  // Received op own, element by element, little-endian
  function kz_ar_bytes_t reduce_bytes(kz_ar_bytes_t received, kz_ar_bytes_t own);
    kz_ar_bytes_t result = new[received.size()];
    int unsigned  size = elem_bytes(desc.dtype);
    logic [31:0]  a;
    logic [31:0]  b;
    logic [31:0]  c;
    for (int unsigned offset = 0; offset < received.size(); offset += size) begin
      a = '0;
      b = '0;
      for (int unsigned i = 0; i < size; i++) begin
        a[8*i+:8] = received[offset+i];
        b[8*i+:8] = own[offset+i];
      end
      c = reduce_element(desc.dtype, desc.op, a, b);
      for (int unsigned i = 0; i < size; i++) result[offset+i] = c[8*i+:8];
    end
    return result;
  endfunction

  // One phase along dim on every ring at once, step by step. Every send of a step is taken
  // before any result of the step is written.
  function void run_phase(phase_e phase, int unsigned dim, bit gather, bit from_source);
    int unsigned       k = comm.size[dim];
    int unsigned       members = comm.members();
    kz_ar_bytes_t      sent[] = new[members];
    kz_ar_bytes_t      got[] = new[members];
    int unsigned       sent_chunk[] = new[members];
    int unsigned       got_chunk[] = new[members];
    int unsigned       sends[] = new[members];
    int unsigned       receives[] = new[members];
    int unsigned       first_sends[] = new[members];
    int unsigned       rank;
    int unsigned       j;
    int unsigned       low;
    int unsigned       high;
    int unsigned       peer;
    kz_ar_phase_plan_t entry;

    for (int unsigned t = 0; t + 1 < k; t++) begin
      // sends
      for (int unsigned m = 0; m < members; m++) begin
        rank = comm.rank_of_member(m, dim);
        j = gather ? wrap(rank + 1 - t, k) : wrap(rank - t, k);
        chunk_bounds(region_base[m], region_end[m], k, j, low, high);
        if (t == 0) begin
          sent[m] = read_pieces(m, low, high, from_source);
          first_sends[m] = high - low;
        end else begin
          if (j != got_chunk[m])
            model_error($sformatf("phase %s step %0d: node %03h sends chunk %0d, received %0d",
                                  phase.name(), t, comm.node_at[m], j, got_chunk[m]));
          sent[m] = got[m];
        end
        sent_chunk[m] = j;
        sends[m] += high - low;
      end

      // receives
      for (int unsigned m = 0; m < members; m++) begin
        rank = comm.rank_of_member(m, dim);
        peer = comm.neighbour(m, dim, -1);
        j = gather ? wrap(rank - t, k) : wrap(rank - t - 1, k);
        chunk_bounds(region_base[m], region_end[m], k, j, low, high);
        if (region_base[peer] != region_base[m] || region_end[peer] != region_end[m] ||
            sent_chunk[peer] != j)
          model_error($sformatf("phase %s step %0d: node %03h expects chunk %0d of [%0d, %0d)",
                                phase.name(), t, comm.node_at[m], j, region_base[m],
                                region_end[m]));
        if (gather) got[m] = sent[peer];
        else got[m] = reduce_bytes(sent[peer], read_pieces(m, low, high, from_source));
        write_pieces(m, low, high, got[m]);
        got_chunk[m] = j;
        receives[m] += high - low;
      end
    end

    // plan of each rank, against the totals of the schedule
    for (int unsigned m = 0; m < members; m++) begin
      rank = comm.rank_of_member(m, dim);
      entry.phase       = phase;
      entry.region_base = region_base[m];
      entry.region_end  = region_end[m];
      entry.chunk       = chunk_size(region_base[m], region_end[m], k);
      entry.send_total  = sends[m];
      entry.recv_total  = receives[m];
      entry.send_first  = first_sends[m];
      plans[m].push_back(entry);

      chunk_bounds(region_base[m], region_end[m], k, wrap(rank + (gather ? 2 : 1), k), low, high);
      if (sends[m] != region_end[m] - region_base[m] - (high - low))
        model_error($sformatf("phase %s: node %03h sends %0d pieces", phase.name(),
                              comm.node_at[m], sends[m]));
      chunk_bounds(region_base[m], region_end[m], k, wrap(rank + (gather ? 1 : 0), k), low, high);
      if (receives[m] != region_end[m] - region_base[m] - (high - low))
        model_error($sformatf("phase %s: node %03h receives %0d pieces", phase.name(),
                              comm.node_at[m], receives[m]));
    end
  endfunction

  function void run(dtype_e dtype, op_e op, int unsigned count, bit in_place = 1'b0);
    kz_ar_desc_t desc = '0;
    desc.src   = 48'h1000;
    desc.dst   = in_place ? desc.src : 48'h2000;
    desc.count = count_t'(count);
    desc.dtype = dtype;
    desc.op    = op;
    run_desc(desc);
  endfunction

  // Only the element count, type, operation and src == dst matter
  function void run_desc(kz_ar_desc_t desc);
    int unsigned members = comm.members();
    int unsigned saved_base[3][];
    int unsigned saved_end[3][];
    int unsigned low;
    int unsigned high;
    bit          first_rs = 1'b1;

    this.desc   = desc;
    total_bytes = int'(desc.count) * elem_bytes(desc.dtype);
    num_pieces  = (total_bytes + 127) / 128;
    in_place    = desc.src == desc.dst;

    for (int unsigned m = 0; m < members; m++) begin
      if (source[m].size() < total_bytes) begin
        model_error($sformatf("node %03h has %0d source bytes of %0d", comm.node_at[m],
                              source[m].size(), total_bytes));
        source[m] = new[total_bytes] (source[m]);
      end
      dest[m] = new[total_bytes];
      written[m] = new[num_pieces];
      plans[m].delete();
      if (in_place) begin
        for (int unsigned i = 0; i < total_bytes; i++) dest[m][i] = source[m][i];
        for (int unsigned piece = 0; piece < num_pieces; piece++) written[m][piece] = 1'b1;
      end
      region_base[m] = 0;
      region_end[m]  = num_pieces;
    end

    // every ring of one: copy
    if (comm.members() == 1) begin
      if (!in_place) write_pieces(0, 0, num_pieces, read_pieces(0, 0, num_pieces, 1'b1));
      return;
    end

    // reduce-scatter X, Y, Z
    for (int unsigned dim = 0; dim < 3; dim++) begin
      if (comm.size[dim] == 1) continue;
      saved_base[dim] = region_base;
      saved_end[dim]  = region_end;
      run_phase(phase_e'(dim), dim, 1'b0, first_rs);
      first_rs = 1'b0;
      for (int unsigned m = 0; m < members; m++) begin
        chunk_bounds(region_base[m], region_end[m], comm.size[dim],
                     wrap(comm.rank_of_member(m, dim) + 1, comm.size[dim]), low, high);
        region_base[m] = low;
        region_end[m]  = high;
      end
    end

    // all-gather Z, Y, X on the regions of the matching reduce-scatter
    for (int dim = 2; dim >= 0; dim--) begin
      if (comm.size[dim] == 1) continue;
      region_base = saved_base[dim];
      region_end  = saved_end[dim];
      run_phase(phase_e'(5 - dim), dim, 1'b1, 1'b0);
    end
  endfunction

  // Outcome at a rank of the collective hit by a fault at the culprit ranks. Origins are node
  // numbers, as the engine records them. With late set the fault strikes after the collective
  // started, so any rank but a culprit may complete it before the abort reaches it.
  //   FaultSilent: culprits answer nothing and keep no record. A node with a culprit as ring
  //     successor may end with CauseRetryLimit, with one as predecessor with CauseProbeLimit,
  //     every live node with CauseAbortPkt from one of those.
  //   FaultReset: culprits are reset and left disabled, their neighbours get aborts with
  //     CauseDisabled, every live node ends with CauseAbortPkt.
  //   FaultMemory, FaultDescriptor, FaultFirmware: culprits end with their own cause (or an
  //     abort when there are several), everyone else with CauseAbortPkt from a culprit.
  // A descriptor error strikes at the start, so nobody completes. Node deaths in more than one
  // collective, and faults of different kinds together, are not covered.
  function kz_ar_expect_t expected_status(int unsigned rank, kz_ar_fault_e fault,
                                          int unsigned culprits[$], bit late = 1'b0);
    kz_ar_expect_t outcome;
    cause_e        own;
    bit            culprit;
    int            neighbours[$];

    outcome.record = 1'b1;
    outcome.causes = '0;
    outcome.remote_causes = '0;
    outcome.later_causes = (16'd1 << CauseFlushed) | (16'd1 << CauseAbortPkt);
    culprit = 0;
    foreach (culprits[i]) if (culprits[i] == rank) culprit = 1'b1;

    if (fault == FaultNone) begin
      outcome.causes = 16'd1 << CauseNone;
      outcome.later_causes = 16'd1 << CauseNone;
      return outcome;
    end

    if (fault == FaultSilent || fault == FaultReset) begin
      if (culprit) begin
        outcome.record = 1'b0;
        return outcome;
      end
      outcome.causes = 16'd1 << CauseAbortPkt;
      for (int unsigned dim = 0; dim < 3; dim++) begin
        if (comm.size[dim] == 1) continue;
        foreach (culprits[i]) begin
          if (fault == FaultSilent && comm.neighbour(rank, dim, 1) == culprits[i])
            outcome.causes |= 16'd1 << CauseRetryLimit;
          if (fault == FaultSilent && comm.neighbour(rank, dim, -1) == culprits[i])
            outcome.causes |= 16'd1 << CauseProbeLimit;
        end
      end
      if (fault == FaultSilent) begin
        outcome.remote_causes = (16'd1 << CauseRetryLimit) | (16'd1 << CauseProbeLimit);
        for (int unsigned m = 0; m < comm.members(); m++) begin
          if (m inside {culprits}) continue;
          for (int unsigned dim = 0; dim < 3; dim++) begin
            if (comm.size[dim] == 1) continue;
            if (comm.neighbour(m, dim, 1) inside {culprits} ||
                comm.neighbour(m, dim, -1) inside {culprits})
              neighbours.push_back(comm.node_at[m]);
          end
        end
        outcome.origins = neighbours.unique();
      end else begin
        outcome.remote_causes = 16'd1 << CauseDisabled;
        foreach (culprits[i]) outcome.origins.push_back(comm.node_at[culprits[i]]);
      end
      if (late) outcome.causes |= 16'd1 << CauseNone;
      return outcome;
    end

    own = (fault == FaultMemory) ? CauseMemory :
          (fault == FaultDescriptor) ? CauseDescriptor : CauseFirmware;
    outcome.remote_causes = 16'd1 << own;
    foreach (culprits[i]) outcome.origins.push_back(comm.node_at[culprits[i]]);
    if (culprit) begin
      outcome.causes = 16'd1 << own;
      if (culprits.size() > 1) outcome.causes |= (16'd1 << CauseAbortPkt) | (16'd1 << CauseFlushed);
      outcome.later_causes = 16'd1 << CauseFlushed;
      return outcome;
    end
    outcome.causes = 16'd1 << CauseAbortPkt;
    if (late && fault != FaultDescriptor) outcome.causes |= 16'd1 << CauseNone;
    return outcome;
  endfunction

  static function bit allowed(bit [15:0] mask, cause_e cause);
    return mask[cause];
  endfunction
endclass

`endif
