// Design and patched send-order walkers side by side, driven as the transmitter drives its walker
module kz_ar_tx_walk_miter
  import kz_pkg::*;
  import kz_ar_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input kz_ar_phase_t phase_i,
  input logic         stop_i,
  // Remaining terms of take_new, for a walker piece of step 0 and of a later step
  input logic         take_first_i,
  input logic         take_later_i
);

  // Stream tracking, as in kz_ar_tx
  logic running;
  logic start;
  logic flush;
  logic active_q;

  assign running = phase_i.valid && !stop_i;
  assign start = running && !active_q;
  assign flush = !running || start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= running;
    end
  end

  // Walkers. The transmitter's take_new is active_q && walk_valid and a term
  // that depends on the walker only through first_step, so two free inputs
  // cover every value the transmitter can give it.
  logic   gold_valid;
  piece_t gold_piece;
  step_t  gold_step;
  logic   gold_last;
  logic   gold_take;
  logic   gate_valid;
  piece_t gate_piece;
  step_t  gate_step;
  logic   gate_last;
  logic   gate_take;

  assign gold_take = active_q && gold_valid && (gold_step == '0 ? take_first_i : take_later_i);
  assign gate_take = active_q && gate_valid && (gate_step == '0 ? take_first_i : take_later_i);

  kz_ar_tx_walk u_gold (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .phase_i(phase_i),
    .start_i(start),
    .flush_i(flush),
    .take_i (gold_take),
    .valid_o(gold_valid),
    .piece_o(gold_piece),
    .step_o (gold_step),
    .last_o (gold_last)
  );

  kz_ar_tx_walk u_gate (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .phase_i(phase_i),
    .start_i(start),
    .flush_i(flush),
    .take_i (gate_take),
    .valid_o(gate_valid),
    .piece_o(gate_piece),
    .step_o (gate_step),
    .last_o (gate_last)
  );

  // Reset at power-up, and equal power-up contents in the registers without reset
  logic power_up_q = 1'b1;

  always_ff @(posedge clk_i) begin
    power_up_q <= 1'b0;
  end

  always_comb begin
    if (power_up_q) begin
      assume (!rst_ni);
      assume (u_gold.base_plus_chunk_q == u_gate.base_plus_chunk_q);
      assume (u_gold.last_piece_q == u_gate.last_piece_q);
      assume (u_gold.low_step_q == u_gate.low_step_q);
      assume (u_gold.low_partial_q == u_gate.low_partial_q);
      assume (u_gold.high_partial_q == u_gate.high_partial_q);
      assume (u_gold.offset_step_q == u_gate.offset_step_q);
      assume (u_gold.offset_q == u_gate.offset_q);
      assume (u_gold.sum_step_q == u_gate.sum_step_q);
      assume (u_gold.sum_first_q == u_gate.sum_first_q);
      assume (u_gold.sum_bound_q == u_gate.sum_bound_q);
      assume (u_gold.range_q == u_gate.range_q);
    end
  end

  // Outputs. The transmitter reads the walker only in cycles with active_q,
  // and its piece, step and last only with valid_o: take_new needs valid_o,
  // and an issue entry loaded without a take has its valid bit clear. Without
  // a valid piece the two walkers can show different data after a gap, because
  // the patched one loads its piece registers from the head it kept.
  always_comb begin
    assert (gold_take == gate_take);
    if (active_q) begin
      assert (gold_valid == gate_valid);
      if (gold_valid) begin
        assert (gold_piece == gate_piece);
        assert (gold_step == gate_step);
        assert (gold_last == gate_last);
      end
    end
  end

  // Invariants for the induction. The range queue's pointers are equal
  // whenever active_q, and the walker's piece, bound, step and end flag
  // whenever valid_q. Every other register is equal at all times.
  always_comb begin
    assert (u_gold.gen_active_q == u_gate.gen_active_q);
    assert (u_gold.gen_step_q == u_gate.gen_step_q);
    assert (u_gold.gen_chunk_q == u_gate.gen_chunk_q);
    assert (u_gold.gen_left_q == u_gate.gen_left_q);
    assert (u_gold.base_plus_chunk_q == u_gate.base_plus_chunk_q);
    assert (u_gold.last_piece_q == u_gate.last_piece_q);
    assert (u_gold.low_valid_q == u_gate.low_valid_q);
    assert (u_gold.low_step_q == u_gate.low_step_q);
    assert (u_gold.low_partial_q == u_gate.low_partial_q);
    assert (u_gold.high_partial_q == u_gate.high_partial_q);
    assert (u_gold.offset_valid_q == u_gate.offset_valid_q);
    assert (u_gold.offset_step_q == u_gate.offset_step_q);
    assert (u_gold.offset_q == u_gate.offset_q);
    assert (u_gold.sum_valid_q == u_gate.sum_valid_q);
    assert (u_gold.sum_step_q == u_gate.sum_step_q);
    assert (u_gold.sum_first_q == u_gate.sum_first_q);
    assert (u_gold.sum_bound_q == u_gate.sum_bound_q);
    assert (u_gold.range_q == u_gate.range_q);
    assert (u_gold.valid_q == u_gate.valid_q);
    if (u_gold.valid_q) begin
      assert (u_gold.piece_q == u_gate.piece_q);
      assert (u_gold.bound_q == u_gate.bound_q);
      assert (u_gold.step_q == u_gate.step_q);
      assert (u_gold.end_q == u_gate.end_q);
    end
    if (active_q) begin
      assert (u_gold.write_q == u_gate.write_q);
      assert (u_gold.read_q == u_gate.read_q);
    end
  end

endmodule

config kz_ar_tx_walk_miter_cfg;
  design work.kz_ar_tx_walk_miter;
  instance kz_ar_tx_walk_miter.u_gold use gold.kz_ar_tx_walk;
  instance kz_ar_tx_walk_miter.u_gate use gate.kz_ar_tx_walk;
endconfig
