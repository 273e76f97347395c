// Kolwezi-RTR all-reduce engine top level
//
// The port sits between the host streams and the router's local port and hands
// engine packets to the receiver and from the transmitter. The scheduler turns
// each descriptor into phases, the transmitter sends each phase's stream to the
// ring successor and the receiver combines what the predecessor sends, through
// the reduction unit, into memory. The memory master serves both over AXI4.
module kz_ar
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter kz_ar_cfg_t Cfg            = KzArDefaultCfg,
  parameter type        axis_in_req_t  = kz_axis_in_req_t,
  parameter type        axis_out_req_t = kz_axis_out_req_t,
  parameter type        axis_rsp_t     = kz_axis_rsp_t,
  parameter type        axi_req_t      = kz_ar_axi_req_t,
  parameter type        axi_rsp_t      = kz_ar_axi_rsp_t,
  parameter type        apb_req_t      = kz_apb_req_t,
  parameter type        apb_rsp_t      = kz_apb_rsp_t
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  axis_in_req_t  host_in_req_i,
  output axis_rsp_t     host_in_rsp_o,
  output axis_out_req_t host_out_req_o,
  input  axis_rsp_t     host_out_rsp_i,
  output axis_in_req_t  rtr_in_req_o,
  input  axis_rsp_t     rtr_in_rsp_i,
  input  axis_out_req_t rtr_out_req_i,
  output axis_rsp_t     rtr_out_rsp_o,
  output axi_req_t      axi_req_o,
  input  axi_rsp_t      axi_rsp_i,
  input  apb_req_t      apb_req_i,
  output apb_rsp_t      apb_rsp_o,
  output logic          irq_o
);

  localparam int unsigned NumReadClients = 2;
  localparam int unsigned ReadOperand = 0;
  localparam int unsigned ReadSend = 1;
  localparam int unsigned QueueCountWidth = $clog2(Cfg.DescDepth + 1);
  localparam int unsigned ComplCountWidth = $clog2(Cfg.ComplDepth + 1);

  // Registers and scheduler
  kz_ar_settings_t settings;
  logic fw_abort;
  logic halt_clear;
  coll_t coll_start;
  logic coll_start_valid;
  kz_ar_desc_t desc;
  logic desc_valid;
  logic desc_ready;
  kz_ar_compl_t compl;
  logic compl_valid;
  logic compl_pop;
  logic running;
  logic halted;
  logic busy;
  logic [QueueCountWidth-1:0] queue_count;
  logic [ComplCountWidth-1:0] compl_count;
  coll_t status_coll;
  phase_e status_phase;
  coll_t next_coll;
  logic err_valid;
  coll_t err_coll;
  phase_e err_phase;
  step_t err_step;
  cause_e err_cause;
  cause_e err_remote_cause;
  node_t err_peer;
  node_t err_origin;
  logic [2:0] irq_events;

  // Phase control
  kz_ar_phase_t phase;
  logic stop;
  kz_ar_copy_t copy;
  logic copy_start;
  logic copy_done;
  logic send_done;
  logic recv_done;
  logic mem_idle;
  kz_ar_error_t tx_error;
  kz_ar_error_t rx_error;
  kz_ar_error_t mem_error;
  kz_ar_abort_in_t abort_in;
  step_t send_step;
  coll_t halt_coll;
  cause_e halt_cause;
  kz_ar_phase_id_t cur;
  logic [NumPhases-1:0] finished;
  kz_ar_phase_id_t early;
  kz_ar_phase_id_t next_first;
  kz_ar_phase_id_t done_last;
  kz_ar_phase_id_t done_prev;
  kz_ar_phase_id_t answer;

  // Control packets
  kz_ar_ctrl_t sched_ctrl;
  logic sched_ctrl_valid;
  logic sched_ctrl_ready;
  kz_ar_ctrl_t rx_ctrl;
  logic rx_ctrl_valid;
  logic rx_ctrl_ready;
  kz_ar_reply_t reply;

  // Engine streams
  kz_ar_flit_t eng_tx;
  logic eng_tx_valid;
  logic eng_tx_ready;
  kz_ar_flit_t eng_rx;
  logic eng_rx_first;
  logic eng_rx_valid;
  logic eng_rx_ready;

  // Forward path
  kz_ar_flit_t fwd;
  seq_t fwd_seq;
  logic fwd_valid;
  logic fwd_ready;
  logic fwd_room;
  seq_t produced;

  // Memory clients
  kz_ar_rd_req_t [NumReadClients-1:0] rd_req;
  logic [NumReadClients-1:0] rd_req_valid;
  logic [NumReadClients-1:0] rd_req_ready;
  kz_ar_rd_data_t rd_data;
  logic [NumReadClients-1:0] rd_data_valid;
  logic [NumReadClients-1:0] rd_data_ready;
  kz_ar_wr_req_t wr_req;
  logic wr_req_valid;
  logic wr_req_ready;
  kz_ar_wr_data_t wr_data;
  logic wr_data_valid;
  logic wr_data_ready;
  logic wr_done;

  // Counter events
  kz_ar_events_t events;
  kz_ar_events_t tx_events;
  kz_ar_events_t rx_events;
  logic ev_ejected;
  logic ev_host_coll;
  logic ev_mem_error;
  logic ev_abort_relayed;

  always_comb begin
    events = tx_events | rx_events;
    events[CntEjected] = ev_ejected;
    events[CntHostCollBit] = ev_host_coll;
    events[CntMemError] = ev_mem_error;
    events[CntAbortRelayed] = ev_abort_relayed;
  end

  // Registers
  kz_ar_regs #(
    .Cfg      (Cfg),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .apb_req_i         (apb_req_i),
    .apb_rsp_o         (apb_rsp_o),
    .settings_o        (settings),
    .abort_o           (fw_abort),
    .halt_clear_o      (halt_clear),
    .coll_start_o      (coll_start),
    .coll_start_valid_o(coll_start_valid),
    .desc_o            (desc),
    .desc_valid_o      (desc_valid),
    .desc_ready_i      (desc_ready),
    .compl_i           (compl),
    .compl_valid_i     (compl_valid),
    .compl_pop_o       (compl_pop),
    .running_i         (running),
    .halted_i          (halted),
    .busy_i            (busy),
    .queue_count_i     (queue_count),
    .compl_count_i     (compl_count),
    .status_coll_i     (status_coll),
    .status_phase_i    (status_phase),
    .status_step_i     (send_step),
    .next_coll_i       (next_coll),
    .err_valid_i       (err_valid),
    .err_coll_i        (err_coll),
    .err_phase_i       (err_phase),
    .err_step_i        (err_step),
    .err_cause_i       (err_cause),
    .err_remote_cause_i(err_remote_cause),
    .err_peer_i        (err_peer),
    .err_origin_i      (err_origin),
    .irq_events_i      (irq_events),
    .events_i          (events),
    .irq_o             (irq_o)
  );

  // Scheduler, its enable output is not needed at the top
  /* verilator lint_off PINCONNECTEMPTY */
  kz_ar_sched #(
    .Cfg(Cfg)
  ) u_sched (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .settings_i        (settings),
    .abort_i           (fw_abort),
    .halt_clear_i      (halt_clear),
    .coll_start_i      (coll_start),
    .coll_start_valid_i(coll_start_valid),
    .desc_i            (desc),
    .desc_valid_i      (desc_valid),
    .desc_ready_o      (desc_ready),
    .compl_o           (compl),
    .compl_valid_o     (compl_valid),
    .compl_pop_i       (compl_pop),
    .phase_o           (phase),
    .stop_o            (stop),
    .copy_o            (copy),
    .copy_start_o      (copy_start),
    .copy_done_i       (copy_done),
    .send_done_i       (send_done),
    .recv_done_i       (recv_done),
    .mem_idle_i        (mem_idle),
    .tx_error_i        (tx_error),
    .rx_error_i        (rx_error),
    .mem_error_i       (mem_error),
    .abort_in_i        (abort_in),
    .step_i            (send_step),
    .ctrl_o            (sched_ctrl),
    .ctrl_valid_o      (sched_ctrl_valid),
    .ctrl_ready_i      (sched_ctrl_ready),
    .enabled_o         (),
    .running_o         (running),
    .halted_o          (halted),
    .halt_coll_o       (halt_coll),
    .halt_cause_o      (halt_cause),
    .cur_o             (cur),
    .finished_o        (finished),
    .early_o           (early),
    .next_coll_o       (next_coll),
    .next_first_o      (next_first),
    .done_last_o       (done_last),
    .done_prev_o       (done_prev),
    .answer_o          (answer),
    .busy_o            (busy),
    .queue_count_o     (queue_count),
    .compl_count_o     (compl_count),
    .status_coll_o     (status_coll),
    .status_phase_o    (status_phase),
    .err_valid_o       (err_valid),
    .err_coll_o        (err_coll),
    .err_phase_o       (err_phase),
    .err_step_o        (err_step),
    .err_cause_o       (err_cause),
    .err_remote_cause_o(err_remote_cause),
    .err_peer_o        (err_peer),
    .err_origin_o      (err_origin),
    .irq_events_o      (irq_events),
    .ev_abort_relayed_o(ev_abort_relayed)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Port
  kz_ar_port #(
    .Cfg           (Cfg),
    .axis_in_req_t (axis_in_req_t),
    .axis_out_req_t(axis_out_req_t),
    .axis_rsp_t    (axis_rsp_t)
  ) u_port (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .host_in_req_i (host_in_req_i),
    .host_in_rsp_o (host_in_rsp_o),
    .host_out_req_o(host_out_req_o),
    .host_out_rsp_i(host_out_rsp_i),
    .rtr_in_req_o  (rtr_in_req_o),
    .rtr_in_rsp_i  (rtr_in_rsp_i),
    .rtr_out_req_i (rtr_out_req_i),
    .rtr_out_rsp_o (rtr_out_rsp_o),
    .eng_tx_i      (eng_tx),
    .eng_tx_valid_i(eng_tx_valid),
    .eng_tx_ready_o(eng_tx_ready),
    .eng_rx_o      (eng_rx),
    .eng_rx_first_o(eng_rx_first),
    .eng_rx_valid_o(eng_rx_valid),
    .eng_rx_ready_i(eng_rx_ready),
    .ev_ejected_o  (ev_ejected),
    .ev_host_coll_o(ev_host_coll)
  );

  // Transmitter
  kz_ar_tx #(
    .Cfg(Cfg)
  ) u_tx (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .phase_i           (phase),
    .stop_i            (stop),
    .retx_time_i       (settings.retx_time),
    .retry_limit_i     (settings.retry_limit),
    .send_done_o       (send_done),
    .error_o           (tx_error),
    .step_o            (send_step),
    .sched_ctrl_i      (sched_ctrl),
    .sched_ctrl_valid_i(sched_ctrl_valid),
    .sched_ctrl_ready_o(sched_ctrl_ready),
    .reply_i           (reply),
    .rx_ctrl_i         (rx_ctrl),
    .rx_ctrl_valid_i   (rx_ctrl_valid),
    .rx_ctrl_ready_o   (rx_ctrl_ready),
    .fwd_i             (fwd),
    .fwd_seq_i         (fwd_seq),
    .fwd_valid_i       (fwd_valid),
    .fwd_ready_o       (fwd_ready),
    .fwd_room_o        (fwd_room),
    .produced_i        (produced),
    .rd_req_o          (rd_req[ReadSend]),
    .rd_req_valid_o    (rd_req_valid[ReadSend]),
    .rd_req_ready_i    (rd_req_ready[ReadSend]),
    .rd_data_i         (rd_data),
    .rd_data_valid_i   (rd_data_valid[ReadSend]),
    .rd_data_ready_o   (rd_data_ready[ReadSend]),
    .eng_tx_o          (eng_tx),
    .eng_tx_valid_o    (eng_tx_valid),
    .eng_tx_ready_i    (eng_tx_ready),
    .events_o          (tx_events)
  );

  // Receiver
  kz_ar_rx #(
    .Cfg(Cfg)
  ) u_rx (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .eng_rx_i       (eng_rx),
    .eng_rx_first_i (eng_rx_first),
    .eng_rx_valid_i (eng_rx_valid),
    .eng_rx_ready_o (eng_rx_ready),
    .settings_i     (settings),
    .phase_i        (phase),
    .stop_i         (stop),
    .halted_i       (halted),
    .halt_coll_i    (halt_coll),
    .halt_cause_i   (halt_cause),
    .cur_i          (cur),
    .finished_i     (finished),
    .early_i        (early),
    .next_coll_i    (next_coll),
    .next_first_i   (next_first),
    .done_last_i    (done_last),
    .done_prev_i    (done_prev),
    .answer_i       (answer),
    .recv_done_o    (recv_done),
    .error_o        (rx_error),
    .abort_o        (abort_in),
    .reply_o        (reply),
    .ctrl_o         (rx_ctrl),
    .ctrl_valid_o   (rx_ctrl_valid),
    .ctrl_ready_i   (rx_ctrl_ready),
    .fwd_o          (fwd),
    .fwd_seq_o      (fwd_seq),
    .fwd_valid_o    (fwd_valid),
    .fwd_ready_i    (fwd_ready),
    .fwd_room_i     (fwd_room),
    .produced_o     (produced),
    .rd_req_o       (rd_req[ReadOperand]),
    .rd_req_valid_o (rd_req_valid[ReadOperand]),
    .rd_req_ready_i (rd_req_ready[ReadOperand]),
    .rd_data_i      (rd_data),
    .rd_data_valid_i(rd_data_valid[ReadOperand]),
    .rd_data_ready_o(rd_data_ready[ReadOperand]),
    .wr_req_o       (wr_req),
    .wr_req_valid_o (wr_req_valid),
    .wr_req_ready_i (wr_req_ready),
    .wr_data_o      (wr_data),
    .wr_data_valid_o(wr_data_valid),
    .wr_data_ready_i(wr_data_ready),
    .wr_done_i      (wr_done),
    .events_o       (rx_events)
  );

  // Memory master. Write errors reach the scheduler through error_o.
  /* verilator lint_off PINCONNECTEMPTY */
  kz_ar_mem #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_mem (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rd_req_i       (rd_req),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_ready_o (rd_req_ready),
    .rd_data_o      (rd_data),
    .rd_data_valid_o(rd_data_valid),
    .rd_data_ready_i(rd_data_ready),
    .wr_req_i       (wr_req),
    .wr_req_valid_i (wr_req_valid),
    .wr_req_ready_o (wr_req_ready),
    .wr_data_i      (wr_data),
    .wr_data_valid_i(wr_data_valid),
    .wr_data_ready_o(wr_data_ready),
    .wr_done_o      (wr_done),
    .wr_done_error_o(),
    .copy_i         (copy),
    .copy_start_i   (copy_start),
    .copy_done_o    (copy_done),
    .stop_i         (stop),
    .idle_o         (mem_idle),
    .error_o        (mem_error),
    .ev_mem_error_o (ev_mem_error),
    .axi_req_o      (axi_req_o),
    .axi_rsp_i      (axi_rsp_i)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
