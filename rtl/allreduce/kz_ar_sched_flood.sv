// Abort flood of the all-reduce scheduler
//
// An abort job (collective, cause, origin) becomes one abort packet to every
// distinct ring neighbour, that is the successor and predecessor of every
// dimension with a ring above one, with a node that appears twice sent to once.
// Jobs wait in a small queue and leave one packet per accepted control request.
module kz_ar_sched_flood
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter int unsigned Depth = 4
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  ring_t       [NumDims-1:0] size_i,
  input  node_t       [NumDims-1:0] succ_i,
  input  node_t       [NumDims-1:0] pred_i,
  input  logic                      job_valid_i,
  input  coll_t                     job_coll_i,
  input  cause_e                    job_cause_i,
  input  node_t                     job_origin_i,
  output logic                      job_ready_o,
  output logic                      job_spare_o,
  output kz_ar_ctrl_t               ctrl_o,
  output logic                      ctrl_valid_o,
  input  logic                      ctrl_ready_i
);

  localparam int unsigned NumTargets = 2 * NumDims;
  localparam int unsigned TargetWidth = $clog2(NumTargets);

  typedef struct packed {
    coll_t  coll;
    cause_e cause;
    node_t  origin;
  } job_t;

  // Neighbour list, successor then predecessor of x, y and z
  node_t [NumTargets-1:0] target;
  logic [NumTargets-1:0] target_used;
  logic [NumTargets-1:0] distinct;
  logic [NumTargets-1:0] distinct_q;

  // Jobs
  job_t job;
  job_t head;
  logic empty;
  logic full;
  logic pop;
  logic [$clog2(Depth + 1)-1:0] job_count;

  // Packet walk
  logic busy_q;
  node_t [NumTargets-1:0] target_q;
  logic [NumTargets-1:0] pending_q;
  logic [NumTargets-1:0] pick;
  logic [TargetWidth-1:0] pick_index;
  kz_ar_abort_fields_t fields;

  always_comb begin
    for (int unsigned d = 0; d < NumDims; d++) begin
      target[2*d]        = succ_i[d];
      target[2*d+1]      = pred_i[d];
      target_used[2*d]   = size_i[d] > ring_t'(1);
      target_used[2*d+1] = size_i[d] > ring_t'(1);
    end
  end

  always_comb begin
    distinct = target_used;
    for (int unsigned i = 1; i < NumTargets; i++) begin
      for (int unsigned j = 0; j < i; j++) begin
        if (target_used[j] && target[j] == target[i]) begin
          distinct[i] = 1'b0;
        end
      end
    end
  end

  // The comparators sit off the packet path because the communicator is
  // stable for the whole collective
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distinct_q <= '0;
    end else begin
      distinct_q <= distinct;
    end
  end

  assign job.coll   = job_coll_i;
  assign job.cause  = job_cause_i;
  assign job.origin = job_origin_i;

  kz_fifo #(
    .Depth (Depth),
    .data_t(job_t)
  ) u_jobs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (job_valid_i && !full),
    .wdata_i(job),
    .pop_i  (pop),
    .rdata_o(head),
    .empty_o(empty),
    .full_o (full),
    .count_o(job_count)
  );

  // Relays leave the last slot to the engine's own abort
  assign job_ready_o = !full;
  assign job_spare_o = int'(job_count) < int'(Depth) - 1;

  // Lowest pending neighbour first
  assign pick = pending_q & ~(pending_q - 1'b1);

  always_comb begin
    pick_index = '0;
    for (int unsigned i = 0; i < NumTargets; i++) begin
      if (pick[i]) begin
        pick_index = TargetWidth'(i);
      end
    end
  end

  assign pop = busy_q && (pending_q == '0 || (ctrl_ready_i && pending_q == pick));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      target_q  <= '0;
      pending_q <= '0;
    end else if (!busy_q) begin
      if (!empty) begin
        busy_q    <= 1'b1;
        target_q  <= target;
        pending_q <= distinct_q;
      end
    end else if (pop) begin
      busy_q    <= 1'b0;
      pending_q <= '0;
    end else if (ctrl_ready_i) begin
      pending_q <= pending_q & ~pick;
    end
  end

  always_comb begin
    fields        = '0;
    fields.origin = head.origin;
    fields.cause  = head.cause;
  end

  always_comb begin
    ctrl_o               = '0;
    ctrl_o.dest          = target_q[pick_index];
    ctrl_o.head.coll_bit = 1'b1;
    ctrl_o.head.kind     = KindAbort;
    ctrl_o.head.coll     = head.coll;
    ctrl_o.head.phase    = PhaseRsX;
    ctrl_o.head.fields   = KindFieldsWidth'(fields);
  end

  assign ctrl_valid_o = busy_q && pending_q != '0;

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  a_ctrl_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_valid_o && !ctrl_ready_i |=> ctrl_valid_o && $stable(ctrl_o));
  a_job_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(job_count) <= int'(Depth));
  a_pending_shrinks : assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q && !pop |=> (pending_q & ~$past(pending_q)) == '0);
  a_pop_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop |-> busy_q && !empty);
`endif
  // verilog_format: on

endmodule
