// Local ingress
//
// Each AXI4-Stream beat is registered at the pins, checked and given its header
// in the next cycle, and written into the local input port's adaptive lane from
// an output register. A credit is taken for every accepted beat and given back
// when the beat is dropped, so TREADY depends only on the credit count. A first
// beat that meets an open packet is held for one cycle while a poisoned tail
// closes that packet ahead of it. The mailbox flit takes the output register in
// a cycle with no beat to check, on the control lane with credits of its own.
module kz_local_ingress
  import kz_pkg::*;
#(
  parameter kz_cfg_t Cfg           = KzDefaultCfg,
  parameter type     flit_t        = kz_flit_t,
  parameter type     credit_t      = kz_credit_t,
  parameter type     axis_in_req_t = kz_axis_in_req_t,
  parameter type     axis_rsp_t    = kz_axis_rsp_t
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  // Thresholds of the node configuration are not needed here
  input  kz_node_cfg_t node_cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  epoch_t       current_epoch_i,
  input  logic         epoch_change_i,
  input  axis_in_req_t req_i,
  output axis_rsp_t    rsp_o,
  // verilator lint_off UNUSEDSIGNAL
  // The mailbox flit is always a one-flit message on the control lane
  input  flit_t        mbox_flit_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic         mbox_ready_o,
  output flit_t        flit_o,
  // verilator lint_off UNUSEDSIGNAL
  // The escape lane of port 0 is never written from here
  input  credit_t      credit_i,
  // verilator lint_on UNUSEDSIGNAL
  output node_t        dead_addr_o,
  input  logic         dead_i,
  output logic         bad_inject_o,
  output logic         dead_dest_o,
  output logic         reinject_o
);

  localparam int unsigned CreditCountWidth = $clog2(Cfg.AdaptiveDepth + 1);
  localparam int unsigned ControlCountWidth = $clog2(Cfg.ControlDepth + 1);
  localparam int unsigned BeatCountWidth = $clog2(MaxPacketFlits);
  localparam logic [BeatCountWidth-1:0] LastBeatCount = BeatCountWidth'(MaxPacketFlits - 1);

  // Beat register after the pins
  logic                               beat_valid_q;
  logic                               beat_first_q;
  logic                               beat_reinject_q;
  logic                               beat_last_q;
  logic       [        DataWidth-1:0] beat_data_q;

  // Packet framing
  logic                               open_q;
  logic                               drop_q;
  logic       [   BeatCountWidth-1:0] written_q;

  // Credits and output register
  logic       [ CreditCountWidth-1:0] credit_q;
  logic       [ControlCountWidth-1:0] control_credit_q;
  logic                               out_valid_q;
  lane_e                              out_lane_q;
  logic                               out_head_q;
  logic                               out_tail_q;
  logic                               out_poison_q;
  logic       [        DataWidth-1:0] out_data_q;
  logic                               bad_inject_q;
  logic                               dead_dest_q;
  logic                               reinject_q;

  // Throttling and the mailbox slot
  logic       [    ThrottleWidth-1:0] gap_q;
  logic                               throttled;
  logic                               new_packet;
  logic                               mbox_want;
  logic                               mbox_take;

  logic                               enable;
  logic                               accept;
  node_t                              dest;
  logic                               dest_outside;
  logic                               close_open;
  logic                               close_write;
  logic                               start;
  logic                               start_write;
  logic                               body;
  logic                               ninth;
  logic                               overlong;
  logic                               headless;
  logic                               write;
  logic                               refund;
  logic                               out_tail;
  logic                               out_poison;
  kz_header_t                         filled;
  logic       [        DataWidth-1:0] out_data;

  assign enable = node_cfg_i.enable;

  // Handshake. A waiting mailbox flit holds TREADY low for a cycle when the beat
  // register is busy, so that heavy ingress traffic cannot starve the mailbox. The
  // flit also goes while a poisoned tail waits for its credit, as nothing is written then.
  assign new_packet = req_i.tuser.first && !req_i.tuser.reinject;
  assign throttled = epoch_change_i && (gap_q != '0);
  assign mbox_want = enable && mbox_flit_i.valid && (control_credit_q != '0);
  assign mbox_take = mbox_want && (!beat_valid_q || (close_open && credit_q == '0));

  always_comb begin
    rsp_o = '0;
    rsp_o.tready = enable && (credit_q != '0) && !close_open && !(mbox_want && beat_valid_q) &&
                   !(throttled && new_packet);
  end

  assign accept = req_i.tvalid && rsp_o.tready;
  assign mbox_ready_o = mbox_take;

  // Cycles left before a new local packet may start. The count runs outside
  // epoch changes too, so the gap also holds across the start of a change.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (!enable) begin
      gap_q <= '0;
    end else if (accept && new_packet) begin
      gap_q <= (node_cfg_i.throttle_gap == '0) ? '0 : node_cfg_i.throttle_gap - 1'b1;
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  // Beat classification
  assign dest = node_t'(beat_data_q[NodeWidth-1:0]);
  assign dest_outside = ({1'b0, dest.x} >= node_cfg_i.radix_x) ||
                        ({1'b0, dest.y} >= node_cfg_i.radix_y) ||
                        ({1'b0, dest.z} >= node_cfg_i.radix_z);
  assign dead_addr_o = dest;

  assign close_open = beat_valid_q && beat_first_q && open_q;
  assign close_write = close_open && (credit_q != '0);
  assign start = beat_valid_q && beat_first_q && !open_q;
  assign start_write = start && !dest_outside && !dead_i;
  assign body = beat_valid_q && !beat_first_q && open_q;
  assign ninth = written_q == LastBeatCount;
  assign overlong = body && ninth && !beat_last_q;
  assign headless = beat_valid_q && !beat_first_q && !open_q && !drop_q;

  assign write = close_write || start_write || body;
  assign refund = beat_valid_q && !close_open && !start_write && !body;

  assign out_tail = close_write || beat_last_q || (body && ninth);
  assign out_poison = close_write || overlong;

  // Header fill
  always_comb begin
    filled             = header_of(beat_data_q);
    filled.src         = beat_reinject_q ? filled.src : node_cfg_i.self;
    filled.hops        = '0;
    filled.phase       = 1'b0;
    filled.epoch       = current_epoch_i;
    filled.control     = 1'b0;
    filled.neighbour   = 1'b0;
    filled.reinject    = beat_reinject_q;
    filled.eject_cause = EjectNone;
    filled.nbr_port    = '0;
    filled.reserved    = '0;
  end

  always_comb begin
    if (mbox_take) begin
      out_data = mbox_flit_i.data;
    end else if (start_write) begin
      out_data = {beat_data_q[DataWidth-1:HeaderWidth], filled};
    end else begin
      out_data = beat_data_q;
    end
  end

  // Beat register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (!enable) begin
      beat_valid_q <= 1'b0;
    end else if (accept) begin
      beat_valid_q <= 1'b1;
    end else if (!close_open) begin
      beat_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_first_q    <= 1'b0;
      beat_reinject_q <= 1'b0;
      beat_last_q     <= 1'b0;
    end else if (accept) begin
      beat_first_q    <= req_i.tuser.first;
      beat_reinject_q <= req_i.tuser.reinject;
      beat_last_q     <= req_i.tlast;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      beat_data_q <= req_i.tdata;
    end
  end

  // Packet framing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      drop_q    <= 1'b0;
      written_q <= '0;
    end else if (!enable) begin
      open_q    <= 1'b0;
      drop_q    <= 1'b0;
      written_q <= '0;
    end else if (close_write) begin
      open_q <= 1'b0;
    end else if (start) begin
      open_q    <= start_write && !beat_last_q;
      drop_q    <= !start_write && !beat_last_q;
      written_q <= BeatCountWidth'(1);
    end else if (body) begin
      open_q    <= !beat_last_q && !ninth;
      drop_q    <= overlong;
      written_q <= written_q + 1'b1;
    end else if (beat_valid_q) begin
      drop_q <= !beat_last_q;
    end
  end

  // Credits for the adaptive lane of the local input port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (!enable) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CreditCountWidth'(credit_i.credit[LaneAdaptive]) +
                  CreditCountWidth'(refund) - CreditCountWidth'(accept) -
                  CreditCountWidth'(close_write);
    end
  end

  // Credits for the control lane, used by the mailbox only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_credit_q <= '0;
    end else if (!enable) begin
      control_credit_q <= '0;
    end else begin
      control_credit_q <= control_credit_q +
                          ControlCountWidth'(credit_i.credit[LaneControl]) -
                          ControlCountWidth'(mbox_take);
    end
  end

  // Output register and events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      bad_inject_q <= 1'b0;
      dead_dest_q  <= 1'b0;
      reinject_q   <= 1'b0;
    end else begin
      out_valid_q  <= enable && (write || mbox_take);
      bad_inject_q <= enable && (close_write || (start && dest_outside) || overlong || headless);
      dead_dest_q  <= enable && start && !dest_outside && dead_i;
      reinject_q   <= enable && start_write && beat_reinject_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_lane_q   <= LaneAdaptive;
      out_head_q   <= 1'b0;
      out_tail_q   <= 1'b0;
      out_poison_q <= 1'b0;
    end else if (mbox_take) begin
      out_lane_q   <= LaneControl;
      out_head_q   <= 1'b1;
      out_tail_q   <= 1'b1;
      out_poison_q <= 1'b0;
    end else if (write) begin
      out_lane_q   <= LaneAdaptive;
      out_head_q   <= start_write;
      out_tail_q   <= out_tail;
      out_poison_q <= out_poison;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write || mbox_take) begin
      out_data_q <= out_data;
    end
  end

  always_comb begin
    flit_o        = '0;
    flit_o.valid  = out_valid_q;
    flit_o.lane   = out_lane_q;
    flit_o.head   = out_head_q;
    flit_o.tail   = out_tail_q;
    flit_o.poison = out_poison_q;
    flit_o.data   = out_data_q;
  end

  assign bad_inject_o = bad_inject_q;
  assign dead_dest_o  = dead_dest_q;
  assign reinject_o   = reinject_q;

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  logic                     check_open_q;
  logic [ThrottleWidth-1:0] check_since_q;
  logic [ThrottleWidth-1:0] check_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_open_q <= 1'b0;
    end else if (!enable) begin
      check_open_q <= 1'b0;
    end else if (flit_o.valid && flit_o.lane == LaneAdaptive) begin
      check_open_q <= !flit_o.tail;
    end
  end

  // Cycles since the last new local packet was accepted, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_since_q <= '1;
      check_gap_q   <= '0;
    end else if (!enable) begin
      check_since_q <= '1;
      check_gap_q   <= '0;
    end else if (accept && new_packet) begin
      check_since_q <= ThrottleWidth'(1);
      check_gap_q   <= node_cfg_i.throttle_gap;
    end else if (check_since_q != '1) begin
      check_since_q <= check_since_q + 1'b1;
    end
  end

  a_axis_valid_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.tvalid && !rsp_o.tready |=> req_i.tvalid);
  a_axis_data_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.tvalid && !rsp_o.tready |=>
      $stable(req_i.tdata) && $stable(req_i.tlast) && $stable(req_i.tuser));
  a_accept_enabled : assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> enable);
  a_accept_with_credit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> credit_q != '0);
  a_credit_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_q <= CreditCountWidth'(Cfg.AdaptiveDepth));
  a_head_outside_packet : assert property (@(posedge clk_i) disable iff (!rst_ni)
    flit_o.valid && enable && flit_o.lane == LaneAdaptive |-> flit_o.head == !check_open_q);
  a_throttle_gap : assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && new_packet && epoch_change_i |-> check_since_q >= check_gap_q);
  a_control_credit_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(control_credit_q) <= int'(Cfg.ControlDepth));
  a_mbox_one_flit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    mbox_flit_i.valid |-> mbox_flit_i.head && mbox_flit_i.tail &&
      mbox_flit_i.lane == LaneControl);
  a_mbox_slot_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    mbox_take |-> !write);
  a_mbox_progress : assert property (@(posedge clk_i) disable iff (!rst_ni)
    mbox_want |-> ##[0:2] mbox_take || !mbox_want);
  a_packet_length : assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q |-> written_q != '0 && written_q <= LastBeatCount);
  a_one_cause : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(bad_inject_o && dead_dest_o));
`endif
  // verilog_format: on

endmodule
