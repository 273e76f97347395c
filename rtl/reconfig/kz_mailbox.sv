// Control-message mailbox between the registers and port 0's control lane
module kz_mailbox
  import kz_pkg::*;
#(
  /* verilator lint_off UNUSEDPARAM */
  parameter kz_cfg_t Cfg      = KzDefaultCfg,
  /* verilator lint_on UNUSEDPARAM */
  parameter type     flit_t   = kz_flit_t,
  parameter type     credit_t = kz_credit_t
) (
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic            clk_i,
  input  logic            rst_ni,
  input  kz_node_cfg_t    node_cfg_i,
  input  epoch_t          current_epoch_i,
  input  net_mask_t       link_live_i,
  input  kz_mbox_cmd_t    cmd_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output kz_mbox_status_t status_o,
  output flit_t           tx_flit_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic            tx_ready_i,
  input  flit_t           rx_flit_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic            rx_credit_o,
  output kz_mbox_events_t events_o
);

  // Not built yet: nothing is sent and no credit is given, so nothing arrives
  assign status_o    = '0;
  assign tx_flit_o   = '0;
  assign rx_credit_o = 1'b0;
  assign events_o    = '0;

endmodule
