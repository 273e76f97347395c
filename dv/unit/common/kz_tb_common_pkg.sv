// Reference models and random numbers shared by the unit testbenches
package kz_tb_common_pkg;
  import kz_pkg::*;

  // Xorshift generator, so every simulator sees the same traffic
  class kz_tb_random;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    // Value in [low, high]
    function int range(int low, int high);
      return low + int'(next() % int'(high - low + 1));
    endfunction

    // True with a chance of percent in 100
    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  // Steps from one coordinate to another, one way round the ring
  function automatic int unsigned ring_walk(input int unsigned from, input int unsigned to,
                                            input int unsigned radix, input bit plus);
    int unsigned position = from;
    int unsigned steps = 0;
    while (position != to) begin
      position = plus ? (position + 1) % radix : (position + radix - 1) % radix;
      steps++;
    end
    return steps;
  endfunction

  // {minus, plus} for one dimension, both on a tie
  function automatic logic [1:0] ring_dirs(input int unsigned from, input int unsigned to,
                                           input int unsigned radix);
    int unsigned plus_steps;
    int unsigned minus_steps;
    if (radix <= 1 || from == to) begin
      return 2'b00;
    end
    plus_steps  = ring_walk(from, to, radix, 1'b1);
    minus_steps = ring_walk(from, to, radix, 1'b0);
    return {minus_steps <= plus_steps, plus_steps <= minus_steps};
  endfunction

  // Minimal network ports, bit i is port i+1
  function automatic net_mask_t minimal_ports(input node_t from, input node_t to,
                                              input int unsigned kx, input int unsigned ky,
                                              input int unsigned kz);
    return {
      ring_dirs(32'(from.z), 32'(to.z), kz),
      ring_dirs(32'(from.y), 32'(to.y), ky),
      ring_dirs(32'(from.x), 32'(to.x), kx)
    };
  endfunction

endpackage
