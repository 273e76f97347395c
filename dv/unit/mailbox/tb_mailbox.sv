// Mailbox at rest: no flit, no credit, empty status
module tb_mailbox;
  import kz_pkg::*;

  localparam kz_cfg_t Cfg = KzDefaultCfg;
  localparam time ClkPeriod = 10ns;

  logic clk;
  logic rst_n;
  kz_node_cfg_t node_cfg;
  kz_mbox_cmd_t cmd;
  kz_mbox_status_t status;
  kz_flit_t tx_flit;
  kz_flit_t rx_flit;
  logic rx_credit;
  kz_mbox_events_t events;
  int unsigned errors;

  kz_mailbox #(
    .Cfg     (Cfg),
    .flit_t  (kz_flit_t),
    .credit_t(kz_credit_t)
  ) u_mailbox (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .node_cfg_i     (node_cfg),
    .current_epoch_i('0),
    .link_live_i    ('1),
    .cmd_i          (cmd),
    .status_o       (status),
    .tx_flit_o      (tx_flit),
    .tx_ready_i     (1'b1),
    .rx_flit_i      (rx_flit),
    .rx_credit_o    (rx_credit),
    .events_o       (events)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  initial begin
    errors = 0;
    node_cfg = '0;
    cmd = '0;
    rx_flit = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (20) begin
      @(posedge clk);
      if (tx_flit.valid !== 1'b0 || status.rx_valid !== 1'b0 || events !== '0) begin
        $error("mailbox not at rest");
        errors++;
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
