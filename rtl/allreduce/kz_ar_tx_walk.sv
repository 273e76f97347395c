// Send order of one phase: step bounds and pieces
//
// A bounds pipeline turns each step of the phase into the piece range of its
// send chunk (a shift-and-add of the chunk size, then the region base and the
// clip) and queues the ranges a few steps ahead. The walker loads the ranges in
// order into its own registers and offers one piece per cycle from them,
// skipping empty chunks, so short steps never starve the transmitter and the
// offered piece comes straight from a register.
module kz_ar_tx_walk
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter kz_ar_cfg_t Cfg = KzArDefaultCfg
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  kz_ar_phase_t phase_i,
  input  logic         start_i,
  input  logic         flush_i,
  input  logic         take_i,
  output logic         valid_o,
  output piece_t       piece_o,
  output step_t        step_o,
  output logic         last_o
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned QueueCountWidth = $clog2(Depth + 1);
  localparam int unsigned StagesWidth = 2;

  typedef logic [PtrWidth:0] ptr_t;
  typedef logic [QueueCountWidth-1:0] count_t;

  typedef struct packed {
    step_t  step;
    piece_t first;
    piece_t bound;
    logic   empty;
    logic   single;
  } range_t;

  // Step generator
  logic   gen_active_q;
  step_t  gen_step_q;
  rank_t  gen_chunk_q;
  ring_t  gen_left_q;
  logic   gen_fire;
  piece_t base_plus_chunk_q;
  piece_t last_piece_q;

  // Bounds pipeline
  logic   low_valid_q;
  step_t  low_step_q;
  piece_t low_partial_q;
  piece_t high_partial_q;
  logic   offset_valid_q;
  step_t  offset_step_q;
  piece_t offset_q;
  logic   sum_valid_q;
  step_t  sum_step_q;
  piece_t sum_first_q;
  piece_t sum_bound_q;
  range_t sum_range;
  logic [StagesWidth-1:0] in_flight;

  // Range queue
  range_t [Depth-1:0] range_q;
  ptr_t   write_q;
  ptr_t   read_q;
  count_t count;
  logic   push;
  logic   pop;
  range_t head;

  // Walker
  logic   valid_q;
  piece_t piece_q;
  piece_t bound_q;
  step_t  step_q;
  logic   end_q;
  logic   head_ready;
  logic   advance;
  piece_t next_piece;

  // Step generator
  assign in_flight = StagesWidth'(low_valid_q) + StagesWidth'(offset_valid_q) +
      StagesWidth'(sum_valid_q);
  assign gen_fire = gen_active_q && gen_left_q != '0 &&
      (count + QueueCountWidth'(in_flight)) < QueueCountWidth'(Depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_active_q <= 1'b0;
      gen_step_q   <= '0;
      gen_chunk_q  <= '0;
      gen_left_q   <= '0;
    end else if (start_i) begin
      gen_active_q <= 1'b1;
      gen_step_q   <= '0;
      // All-gather starts one chunk above reduce-scatter
      if (phase_i.gather) begin
        gen_chunk_q <= (ring_t'(phase_i.rank) + 1'b1 == phase_i.k) ? '0 : phase_i.rank + 1'b1;
      end else begin
        gen_chunk_q <= phase_i.rank;
      end
      gen_left_q <= (phase_i.k > ring_t'(1)) ? phase_i.k - 1'b1 : '0;
    end else if (flush_i) begin
      gen_active_q <= 1'b0;
      gen_left_q   <= '0;
    end else if (gen_fire) begin
      gen_step_q  <= gen_step_q + 1'b1;
      gen_chunk_q <= (gen_chunk_q == '0) ? rank_t'(phase_i.k - 1'b1) : gen_chunk_q - 1'b1;
      gen_left_q  <= gen_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      base_plus_chunk_q <= phase_i.region_base + phase_i.chunk;
      last_piece_q      <= phase_i.num_pieces - 1'b1;
    end
  end

  // Bounds pipeline, first = base + j * chunk in two add levels, then the clip
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q    <= 1'b0;
      offset_valid_q <= 1'b0;
      sum_valid_q    <= 1'b0;
    end else if (start_i || flush_i) begin
      low_valid_q    <= 1'b0;
      offset_valid_q <= 1'b0;
      sum_valid_q    <= 1'b0;
    end else begin
      low_valid_q    <= gen_fire;
      offset_valid_q <= low_valid_q;
      sum_valid_q    <= offset_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    low_step_q <= gen_step_q;
    low_partial_q <= (gen_chunk_q[0] ? phase_i.chunk : '0) +
        (gen_chunk_q[1] ? phase_i.chunk << 1 : '0);
    high_partial_q <= (gen_chunk_q[2] ? phase_i.chunk << 2 : '0) +
        (gen_chunk_q[3] ? phase_i.chunk << 3 : '0);
    offset_step_q <= low_step_q;
    offset_q <= low_partial_q + high_partial_q;
    sum_step_q <= offset_step_q;
    sum_first_q <= phase_i.region_base + offset_q;
    sum_bound_q <= base_plus_chunk_q + offset_q;
  end

  always_comb begin
    sum_range.step   = sum_step_q;
    sum_range.first  = sum_first_q;
    sum_range.empty  = sum_first_q >= phase_i.region_end;
    sum_range.bound  = (sum_bound_q > phase_i.region_end) ? phase_i.region_end : sum_bound_q;
    sum_range.single = sum_first_q + 1'b1 == sum_range.bound;
  end

  // Range queue. The pointers carry a wrap bit and the count is their
  // difference, so the late pop only enables the read pointer's increment.
  assign push = sum_valid_q && !start_i && !flush_i;
  assign head = range_q[read_q[PtrWidth-1:0]];
  assign count = count_t'(write_q - read_q);

  always_ff @(posedge clk_i) begin
    if (push) begin
      range_q[write_q[PtrWidth-1:0]] <= sum_range;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
    end else if (start_i || flush_i) begin
      write_q <= '0;
      read_q  <= '0;
    end else begin
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
    end
  end

  // Walker. The range in the registers is replaced when its last piece is
  // taken, and an empty range at the head of the queue is dropped. The take
  // comes late in the cycle, so it only enables the registers, and whether
  // they load the head or the next piece is decided by registers.
  assign head_ready = count != '0 && !head.empty;
  assign advance = !valid_q || (take_i && end_q);
  assign pop = count != '0 && (head.empty || advance);
  assign next_piece = piece_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (start_i || flush_i) begin
      valid_q <= 1'b0;
    end else if (advance) begin
      valid_q <= head_ready;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_q <= '0;
      bound_q <= '0;
      step_q  <= '0;
      end_q   <= 1'b0;
    end else begin
      // The bound is not read once the last piece is offered, so it is loaded
      // without the take
      if (!valid_q || end_q) begin
        bound_q <= head.bound;
      end
      if (!valid_q || take_i) begin
        if (!valid_q || end_q) begin
          piece_q <= head.first;
          step_q  <= head.step;
          end_q   <= head.single;
        end else begin
          piece_q <= next_piece;
          end_q   <= next_piece + 1'b1 == bound_q;
        end
      end
    end
  end

  assign valid_o = valid_q;
  assign piece_o = piece_q;
  assign step_o = step_q;
  assign last_o = piece_q == last_piece_q;

  // Only the region, ring and size fields of the phase are used here
  /* verilator lint_off UNUSEDSIGNAL */
  kz_ar_phase_t phase_unused;
  kz_ar_cfg_t   cfg_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign phase_unused = phase_i;
  assign cfg_unused = Cfg;

  // Assertions
`ifndef SYNTHESIS
  piece_t range_first_q;
  piece_t range_bound_q;

  // Range of the offered piece, whose bound bound_q leaves early
  always_ff @(posedge clk_i) begin
    if (!valid_q || (take_i && end_q)) begin
      range_first_q <= head.first;
      range_bound_q <= head.bound;
    end
  end

  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> valid_o);
  a_queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= count_t'(Depth));
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> count < count_t'(Depth) || pop);
  a_range_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count != '0 && !head.empty |-> head.first < head.bound);
  a_piece_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> piece_q >= range_first_q && piece_q < range_bound_q);
  a_range_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> end_q == (next_piece == range_bound_q));
`endif

endmodule
