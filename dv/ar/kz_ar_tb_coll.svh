// Communicators and collectives as the tests post them

class kz_ar_tb_comm;
  int unsigned size[3];
  int          member[$];
  int          rank_of[int];
  int unsigned next_coll;

  // Members by rank, rank = x + kx * (y + ky * z)
  function new(int unsigned kx, int unsigned ky, int unsigned kz, int members[$], int unsigned first_coll);
    size[0] = kx;
    size[1] = ky;
    size[2] = kz;
    member = members;
    next_coll = first_coll;
    foreach (member[r]) rank_of[member[r]] = r;
    if (members.size() != kx * ky * kz)
      tb_error($sformatf("communicator %0dx%0dx%0d given %0d members", kx, ky, kz, members.size()));
  endfunction

  function int count();
    return member.size();
  endfunction

  function int unsigned coord(int rank, int dim);
    case (dim)
      0: return rank % size[0];
      1: return (rank / size[0]) % size[1];
      default: return rank / (size[0] * size[1]);
    endcase
  endfunction

  function int rank_at(int unsigned x, int unsigned y, int unsigned z);
    return x + size[0] * (y + size[1] * z);
  endfunction

  // Engine one step along a dimension, by rank
  function int neighbour(int rank, int dim, int delta);
    int unsigned c[3];
    for (int d = 0; d < 3; d++) c[d] = coord(rank, d);
    c[dim] = (c[dim] + size[dim] + delta) % size[dim];
    return member[rank_at(c[0], c[1], c[2])];
  endfunction

  function bit has(int engine);
    return rank_of.exists(engine);
  endfunction

  function string describe();
    return $sformatf("%0dx%0dx%0d", size[0], size[1], size[2]);
  endfunction
endclass

class kz_ar_tb_bytes;
  byte unsigned data[];
endclass

class kz_ar_tb_coll;
  kz_ar_tb_comm comm;
  int unsigned  number;
  dtype_e       dtype;
  op_e          op;
  int unsigned  count;
  bit [7:0]     tag;
  string        name;

  bit [47:0]     src     [int];
  bit [47:0]     dst     [int];
  kz_ar_tb_bytes inputs  [int];
  kz_ar_tb_bytes expected[int];

  // Causes that the completion record of each member may carry, as a mask
  int unsigned   allowed [int];
  bit            check_data = 1;

  // What happened
  bit            done      [int];
  cause_e        seen      [int];
  int unsigned   rung_at   [int];
  int unsigned   done_at   [int];
  int unsigned   failures;

  function int unsigned bytes();
    return count * type_bytes(dtype);
  endfunction

  function string describe();
    return $sformatf("collective %0d (%s, %s %s %s, %0d elements, tag %02h)", number, name, comm.describe(),
                     dtype.name(), op.name(), count, tag);
  endfunction

  function bit complete();
    foreach (comm.member[r]) if (!done.exists(comm.member[r])) return 0;
    return 1;
  endfunction
endclass
