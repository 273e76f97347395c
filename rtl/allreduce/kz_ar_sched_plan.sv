// Phase planner of the all-reduce scheduler
//
// For one phase on region [base, end) of a ring of k ranks we find the chunk size
// c = ceil((end - base) / k) with a restoring divider, one quotient bit per cycle
// once past the leading zeros of the region size, and then walk the chunks in
// order, one chunk every two cycles, to pick up the sizes of the two chunks that
// set the stream totals. A plan takes about 15 to 60 cycles. It sits between
// two phases, so it counts in the latency of a short collective.
module kz_ar_sched_plan
  import kz_pkg::*;
  import kz_ar_pkg::*;
(
  input  logic   clk_i,
  input  logic   rst_ni,
  input  logic   start_i,
  input  piece_t region_base_i,
  input  piece_t region_end_i,
  input  ring_t  k_i,
  input  rank_t  rank_i,
  input  logic   gather_i,
  output logic   busy_o,
  output logic   done_o,
  output piece_t chunk_o,
  output seq_t   send_total_o,
  output seq_t   recv_total_o,
  output seq_t   send_first_o,
  output piece_t next_base_o,
  output piece_t next_end_o
);

  localparam int unsigned OffsetWidth = PieceWidth + 1;
  localparam int unsigned RemWidth = RingWidth + 1;
  localparam int unsigned BitCountWidth = $clog2(PieceWidth);
  localparam int unsigned SkipBits = 4;

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [RemWidth-1:0] rem_t;

  typedef enum logic [3:0] {
    PlanIdle,
    PlanLoad,
    PlanSpan,
    PlanDivide,
    PlanRound,
    PlanWalkRemain,
    PlanWalkSize,
    PlanTotals,
    PlanEnd
  } plan_state_e;

  plan_state_e state_q;

  // Request
  piece_t base_q;
  piece_t end_q;
  ring_t k_q;
  rank_t rank_q;
  logic gather_q;
  ring_t own_chunk_q;
  ring_t next_chunk_q;

  // Division
  piece_t span_q;
  piece_t dividend_q;
  rem_t remainder_q;
  logic [BitCountWidth-1:0] bit_q;
  rem_t remainder_shifted;
  logic remainder_fits;
  logic leading_skip;
  piece_t chunk_q;

  // Chunk walk
  ring_t index_q;
  offset_t offset_q;
  offset_t remain_q;
  logic chunk_empty_q;
  logic chunk_short_q;
  piece_t walk_size;
  piece_t own_size_q;
  piece_t next_size_q;
  piece_t next_offset_q;

  // Results
  seq_t send_total_q;
  seq_t recv_total_q;
  seq_t send_first_q;
  piece_t next_base_q;
  logic done_q;

  // Region span, chunk, walk steps, totals and next base are registered from
  // adders of their own in every cycle, a cycle before the states that take
  // them. Sums taken only in some states would be shared by synthesis, with the
  // state decode in front of one ripple adder.
  piece_t span_sum_q;
  ring_t index_sum_q;
  logic index_last_q;
  offset_t offset_sum_q;
  offset_t remain_sum_q;
  piece_t send_total_sum_q;
  piece_t recv_total_sum_q;
  piece_t next_base_sum_q;

  // Ring index modulo k, for values below 2k
  function automatic ring_t wrap(input ring_t value, input ring_t k);
    return (value >= k) ? value - k : value;
  endfunction

  // The request holds from PlanLoad on, the span from PlanDivide on, the
  // quotient and remainder from PlanRound on, so that the chunk holds from the
  // walk's first state on, and the index, offset and remainder of the walk hold
  // from the state that sets them to PlanWalkSize, one cycle later. A chunk is
  // empty when it starts at or past the end of the region, and short when less
  // than a whole chunk of the region is left at its start.
  always_ff @(posedge clk_i) begin
    span_sum_q       <= end_q - base_q;
    own_chunk_q      <= wrap(ring_t'(rank_q) + ring_t'(gather_q), k_q);
    next_chunk_q     <= wrap(ring_t'(rank_q) + ring_t'(gather_q) + 1'b1, k_q);
    chunk_q          <= dividend_q + piece_t'(remainder_q != '0);
    index_sum_q      <= index_q + 1'b1;
    index_last_q     <= index_q == k_q - 1'b1;
    offset_sum_q     <= offset_q + offset_t'(chunk_q);
    remain_sum_q     <= remain_q - offset_t'(chunk_q);
    chunk_empty_q    <= offset_q >= offset_t'(span_q);
    chunk_short_q    <= remain_q < offset_t'(chunk_q);
    send_total_sum_q <= span_q - next_size_q;
    recv_total_sum_q <= span_q - own_size_q;
    next_base_sum_q  <= base_q + next_offset_q;
  end

  assign remainder_shifted = {remainder_q[RemWidth-2:0], dividend_q[PieceWidth-1]};
  assign remainder_fits = remainder_shifted >= rem_t'(k_q);
  assign leading_skip = remainder_q == '0 && dividend_q[PieceWidth-1-:SkipBits] == '0 &&
      bit_q <= BitCountWidth'(PieceWidth - SkipBits);

  always_comb begin
    if (chunk_empty_q) begin
      walk_size = '0;
    end else if (chunk_short_q) begin
      walk_size = piece_t'(remain_q);
    end else begin
      walk_size = chunk_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PlanIdle;
      base_q        <= '0;
      end_q         <= '0;
      k_q           <= '0;
      rank_q        <= '0;
      gather_q      <= 1'b0;
      span_q        <= '0;
      dividend_q    <= '0;
      remainder_q   <= '0;
      bit_q         <= '0;
      index_q       <= '0;
      offset_q      <= '0;
      remain_q      <= '0;
      own_size_q    <= '0;
      next_size_q   <= '0;
      next_offset_q <= '0;
      send_total_q  <= '0;
      recv_total_q  <= '0;
      send_first_q  <= '0;
      next_base_q   <= '0;
      done_q        <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        PlanIdle: begin
          if (start_i) begin
            base_q   <= region_base_i;
            end_q    <= region_end_i;
            k_q      <= k_i;
            rank_q   <= rank_i;
            gather_q <= gather_i;
            state_q  <= PlanLoad;
          end
        end

        PlanLoad: begin
          state_q <= PlanSpan;
        end

        PlanSpan: begin
          span_q       <= span_sum_q;
          dividend_q   <= span_sum_q;
          remainder_q  <= '0;
          bit_q        <= '0;
          state_q      <= PlanDivide;
        end

        // The dividend shifts out at the top into the remainder while the
        // quotient bits come in at the bottom. Leading zeros of a small region
        // go four at a time, because they only shift in zero quotient bits.
        PlanDivide: begin
          if (leading_skip) begin
            dividend_q <= dividend_q << SkipBits;
            bit_q      <= bit_q + BitCountWidth'(SkipBits);
            if (bit_q == BitCountWidth'(PieceWidth - SkipBits)) begin
              state_q <= PlanRound;
            end
          end else begin
            remainder_q <= remainder_fits ? remainder_shifted - rem_t'(k_q) : remainder_shifted;
            dividend_q  <= {dividend_q[PieceWidth-2:0], remainder_fits};
            bit_q       <= bit_q + 1'b1;
            if (bit_q == BitCountWidth'(PieceWidth - 1)) begin
              state_q <= PlanRound;
            end
          end
        end

        // The chunk settles from the final quotient and remainder, and the walk
        // starts at offset 0 with the whole region left
        PlanRound: begin
          index_q  <= '0;
          offset_q <= '0;
          remain_q <= offset_t'(span_q);
          state_q  <= PlanWalkRemain;
        end

        // The next index, offset and remainder, the last-chunk flag and the
        // empty and short flags of the chunk settle
        PlanWalkRemain: begin
          state_q <= PlanWalkSize;
        end

        PlanWalkSize: begin
          if (index_q == own_chunk_q) begin
            own_size_q <= walk_size;
          end
          // An empty chunk can start past the region, so its start is clipped
          if (index_q == next_chunk_q) begin
            next_size_q   <= walk_size;
            next_offset_q <= chunk_empty_q ? span_q : piece_t'(offset_q);
          end
          offset_q <= offset_sum_q;
          remain_q <= remain_sum_q;
          index_q  <= index_sum_q;
          state_q  <= index_last_q ? PlanTotals : PlanWalkRemain;
        end

        // The totals and the next base settle from the sizes and the offset
        // of the last chunk walked
        PlanTotals: begin
          state_q <= PlanEnd;
        end

        PlanEnd: begin
          send_total_q <= seq_t'(send_total_sum_q);
          recv_total_q <= seq_t'(recv_total_sum_q);
          send_first_q <= seq_t'(own_size_q);
          next_base_q  <= next_base_sum_q;
          done_q       <= 1'b1;
          state_q      <= PlanIdle;
        end

        default: state_q <= PlanIdle;
      endcase
    end
  end

  assign busy_o       = state_q != PlanIdle;
  assign done_o       = done_q;
  assign chunk_o      = chunk_q;
  assign send_total_o = send_total_q;
  assign recv_total_o = recv_total_q;
  assign send_first_o = send_first_q;
  assign next_base_o  = next_base_q;
  assign next_end_o   = next_base_q + next_size_q;

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  a_start_when_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> state_q == PlanIdle);
  a_region_ordered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> region_base_i <= region_end_i);
  a_ring_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> k_i >= ring_t'(2) && k_i <= ring_t'(16) && ring_t'(rank_i) < k_i);
  a_divide_bits : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == PlanDivide |-> 32'(bit_q) < PieceWidth);
  a_remainder_below_k : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == PlanRound |-> remainder_q < rem_t'(k_q));
  a_chunk_covers : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == PlanWalkRemain && index_q == '0 |->
      33'(chunk_q) * 33'(k_q) >= 33'(span_q) &&
      33'(chunk_q) * 33'(k_q) < 33'(span_q) + 33'(k_q));
  a_totals_in_region : assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_q |-> send_total_q <= seq_t'(end_q - base_q) && recv_total_q <= seq_t'(end_q - base_q) &&
      send_first_q <= send_total_q);
  a_next_inside : assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_q |-> next_base_o >= base_q && next_end_o <= end_q);
  a_done_pulse : assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_q |=> !done_q);
`endif
  // verilog_format: on

endmodule
