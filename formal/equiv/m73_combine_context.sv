// Combine path behind the scheduler's phase register, as the receiver has it
module kz_ar_combine_context
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  localparam int unsigned SlotWidth    = $clog2(KzArDefaultCfg.RecvSlots),
  localparam int unsigned BufAddrWidth = SlotWidth + FlitIdxWidth
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  kz_ar_phase_t                      phase_d_i,
  input  logic                              start_i,
  input  logic                              stop_i,
  input  logic                              head_stored_i,
  input  logic              [SlotWidth-1:0] head_slot_i,
  output logic                              consume_o,
  output logic                              buf_re_o,
  output logic           [BufAddrWidth-1:0] buf_raddr_o,
  input  logic              [DataWidth-1:0] buf_rdata_i,
  output step_t                             step_o,
  output logic                              recv_done_o,
  output kz_ar_flit_t                       fwd_o,
  output seq_t                              fwd_seq_o,
  output logic                              fwd_valid_o,
  input  logic                              fwd_ready_i,
  input  logic                              fwd_room_i,
  output seq_t                              produced_o,
  output kz_ar_rd_req_t                     rd_req_o,
  output logic                              rd_req_valid_o,
  input  logic                              rd_req_ready_i,
  input  kz_ar_rd_data_t                    rd_data_i,
  input  logic                              rd_data_valid_i,
  output logic                              rd_data_ready_o,
  output kz_ar_wr_req_t                     wr_req_o,
  output logic                              wr_req_valid_o,
  input  logic                              wr_req_ready_i,
  output kz_ar_wr_data_t                    wr_data_o,
  output logic                              wr_data_valid_o,
  input  logic                              wr_data_ready_i,
  input  logic                              wr_done_i
);

  // Phase register of the scheduler, its next value left free. The valid bit
  // is held apart so that the proof can leave it unmatched.
  logic         phase_valid_q;
  kz_ar_phase_t phase_fields_q;
  kz_ar_phase_t phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_valid_q  <= 1'b0;
      phase_fields_q <= '0;
    end else begin
      phase_valid_q  <= phase_d_i.valid;
      phase_fields_q <= phase_d_i;
    end
  end

  always_comb begin
    phase       = phase_fields_q;
    phase.valid = phase_valid_q;
  end

  kz_ar_combine u_combine (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .phase_i        (phase),
    .start_i        (start_i),
    .stop_i         (stop_i),
    .head_stored_i  (head_stored_i),
    .head_slot_i    (head_slot_i),
    .consume_o      (consume_o),
    .buf_re_o       (buf_re_o),
    .buf_raddr_o    (buf_raddr_o),
    .buf_rdata_i    (buf_rdata_i),
    .step_o         (step_o),
    .recv_done_o    (recv_done_o),
    .fwd_o          (fwd_o),
    .fwd_seq_o      (fwd_seq_o),
    .fwd_valid_o    (fwd_valid_o),
    .fwd_ready_i    (fwd_ready_i),
    .fwd_room_i     (fwd_room_i),
    .produced_o     (produced_o),
    .rd_req_o       (rd_req_o),
    .rd_req_valid_o (rd_req_valid_o),
    .rd_req_ready_i (rd_req_ready_i),
    .rd_data_i      (rd_data_i),
    .rd_data_valid_i(rd_data_valid_i),
    .rd_data_ready_o(rd_data_ready_o),
    .wr_req_o       (wr_req_o),
    .wr_req_valid_o (wr_req_valid_o),
    .wr_req_ready_i (wr_req_ready_i),
    .wr_data_o      (wr_data_o),
    .wr_data_valid_o(wr_data_valid_o),
    .wr_data_ready_i(wr_data_ready_i),
    .wr_done_i      (wr_done_i)
  );

endmodule
