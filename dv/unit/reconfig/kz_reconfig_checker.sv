// Bank and drain rules of the reconfiguration controller, checked at its ports
//
// The same module is bound into the unit testbench and instantiated by the formal
// harness. Each property is one expression, so Yosys can prove it as written. The
// rules on the inputs are assumptions in a proof and assertions in simulation.
module kz_reconfig_checker
  import kz_pkg::*;
#(
  parameter int unsigned EventBits = BankEventWidth
) (
  input logic                                      clk_i,
  input logic                                      rst_ni,
  input kz_resident_delta_t [2*NumPorts-1:0]       count_i,
  input kz_cfg_req_t                               cfg_req_i,
  input kz_cfg_rsp_t                               cfg_rsp_o,
  input kz_bank_t           [    NumBanks-1:0]     bank_o,
  input kz_drain_status_t   [    NumBanks-1:0]     drain_o,
  // First read of a drain check, taken when no check is open
  input logic                                      window_start_i
);

  localparam int unsigned CountWidth = ResidentWidth + 1;
  localparam int unsigned DistanceWidth = EventBits + 1;
  localparam int unsigned CountLimit = (1 << ResidentWidth) - 1;
  localparam logic [DistanceWidth-1:0] Wrap = DistanceWidth'(1) << EventBits;

  // Request protocol of the registers
  logic outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
    end else begin
      outstanding_q <= (outstanding_q && !cfg_rsp_o.done) || cfg_req_i.valid;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) assume (!cfg_req_i.valid || !outstanding_q || cfg_rsp_o.done);
  end
`else
  e_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !cfg_req_i.valid || !outstanding_q || cfg_rsp_o.done);
`endif

  a_one_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(bank_o[0].state == BankCurrent && bank_o[1].state == BankCurrent));
  a_live_epochs_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(bank_o[0].state != BankFree && bank_o[1].state != BankFree
      && bank_o[0].epoch == bank_o[1].epoch));

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [CountWidth-1:0] inc_total;
    logic [CountWidth-1:0] dec_total;
    logic moved;

    always_comb begin
      inc_total = '0;
      dec_total = '0;
      for (int unsigned p = 0; p < 2 * NumPorts; p++) begin
        inc_total += CountWidth'(count_i[p].inc[b]);
        dec_total += CountWidth'(count_i[p].dec[b]);
      end
    end

    assign moved = inc_total != '0 || dec_total != '0;

    // Reference count, its registered view and the event counter
    logic [CountWidth-1:0] count_q;
    logic [CountWidth-1:0] view_q;
    logic [CountWidth-1:0] prev_inc_q;
    logic [CountWidth-1:0] prev_dec_q;
    logic prev_moved_q;
    logic [EventBits-1:0] events_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
        view_q <= '0;
        prev_inc_q <= '0;
        prev_dec_q <= '0;
        prev_moved_q <= 1'b0;
        events_q <= '0;
      end else begin
        count_q <= count_q + inc_total - dec_total;
        view_q <= view_q + prev_inc_q - prev_dec_q;
        prev_inc_q <= inc_total;
        prev_dec_q <= dec_total;
        prev_moved_q <= moved;
        events_q <= events_q + EventBits'(prev_moved_q);
      end
    end

    // Increments only into live banks, decrements only of what is counted
`ifdef FORMAL
    always_comb begin
      if (rst_ni) begin
        assume (inc_total == '0 || bank_o[b].state != BankFree);
        assume (count_q + inc_total >= dec_total);
        assume (count_q + inc_total - dec_total <= CountWidth'(CountLimit));
      end
    end
`else
    e_count_live_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      inc_total == '0 || bank_o[b].state != BankFree);
    e_count_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q + inc_total >= dec_total);
    e_count_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q + inc_total - dec_total <= CountWidth'(CountLimit));
`endif

    a_resident_view :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_o[b].resident == ResidentWidth'(view_q));
    a_event_view :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_o[b].events == BankEventWidth'(events_q));

    // Retire only of a drained bank, and no epoch change while live
    logic live_q;
    logic draining_q;
    logic drained_q;
    epoch_t epoch_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q <= 1'b0;
        draining_q <= 1'b0;
        drained_q <= 1'b0;
        epoch_q <= '0;
      end else begin
        live_q <= bank_o[b].state != BankFree;
        draining_q <= bank_o[b].state == BankDraining;
        drained_q <= count_q == '0 && !prev_moved_q && inc_total == '0;
        epoch_q <= bank_o[b].epoch;
      end
    end

    a_retire_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(live_q && bank_o[b].state == BankFree) || (draining_q && drained_q));
    a_epoch_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(live_q && bank_o[b].state != BankFree) || bank_o[b].epoch == epoch_q);
    a_free_bank_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_o[b].state != BankFree || (count_q == '0 && drain_o[b].resident == '0));

    // Drain check across the wrap: after a change seen in the register, a read
    // fewer than 2^EventBits cycles after the first one shows another value
    logic window_q;
    logic changed_q;
    logic [DistanceWidth-1:0] distance_q;
    logic [BankEventWidth-1:0] first_events_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        window_q <= 1'b0;
        changed_q <= 1'b0;
        distance_q <= '0;
        first_events_q <= '0;
      end else if (!window_q) begin
        window_q <= window_start_i;
        changed_q <= prev_moved_q;
        distance_q <= DistanceWidth'(1);
        first_events_q <= drain_o[b].events;
      end else begin
        window_q <= distance_q != Wrap;
        changed_q <= changed_q || prev_moved_q;
        distance_q <= distance_q + 1'b1;
      end
    end

    a_drain_check_sound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(window_q && changed_q && distance_q < Wrap && drain_o[b].events == first_events_q));
  end

endmodule
