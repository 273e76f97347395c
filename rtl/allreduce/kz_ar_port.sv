// All-reduce engine port: host and router streams
//
// Host packets are buffered whole before they reach the router's ingress, new ones
// and reinjected ones in queues of their own. At each packet boundary a waiting
// reinjected packet goes first, otherwise host and engine packets take turns. On
// egress the collective bit sends a packet to the engine, and an engine packet that
// the router ejected for reinjection is dropped, because its sender will send it
// again.
module kz_ar_port
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter kz_ar_cfg_t Cfg            = KzArDefaultCfg,
  parameter type        axis_in_req_t  = kz_axis_in_req_t,
  parameter type        axis_out_req_t = kz_axis_out_req_t,
  parameter type        axis_rsp_t     = kz_axis_rsp_t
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
  input  kz_ar_flit_t   eng_tx_i,
  input  logic          eng_tx_valid_i,
  output logic          eng_tx_ready_o,
  output kz_ar_flit_t   eng_rx_o,
  output logic          eng_rx_first_o,
  output logic          eng_rx_valid_o,
  input  logic          eng_rx_ready_i,
  output logic          ev_ejected_o,
  output logic          ev_host_coll_o
);

  localparam int unsigned CollBit = HeaderWidth;
  localparam int unsigned BeatCountWidth = $clog2(MaxPacketFlits + 1);

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic                 last;
    logic                 first;
    logic                 reinject;
  } in_beat_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    kz_axis_out_user_t    user;
  } out_beat_t;

  typedef enum logic [1:0] {
    SrcNone     = 2'd0,
    SrcReinject = 2'd1,
    SrcHost     = 2'd2,
    SrcEngine   = 2'd3
  } source_e;

  typedef enum logic [1:0] {
    EgressHost   = 2'd0,
    EgressEngine = 2'd1,
    EgressDrop   = 2'd2
  } egress_e;

  // No transfer while in reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Host ingress: class and end of each packet. The buffer ends a packet at TLAST
  // or at its ninth beat, while the router gets the host's own TLAST, so that a
  // ninth beat without one is still a bad injection there.
  logic in_open;
  logic in_reinject_q;
  logic [BeatCountWidth-1:0] in_beats_q;
  logic in_reinject;
  logic in_end;
  logic in_take;
  logic in_new_head;
  in_beat_t in_beat;
  logic host_buf_ready;
  logic reinject_buf_ready;

  // A packet is open while beats of it have been taken
  assign in_open = in_beats_q != '0;
  assign in_reinject = in_open ? in_reinject_q : host_in_req_i.tuser.reinject;
  assign in_end = host_in_req_i.tlast || in_beats_q == BeatCountWidth'(MaxPacketFlits - 1);
  assign host_in_rsp_o.tready = live_q && (in_reinject ? reinject_buf_ready : host_buf_ready);
  assign in_take = host_in_req_i.tvalid && host_in_rsp_o.tready;

  // A new host packet must not carry the collective bit, so it is cleared and counted
  assign in_new_head = host_in_req_i.tuser.first && !host_in_req_i.tuser.reinject;

  always_comb begin
    in_beat = '{
      data: host_in_req_i.tdata,
      last: host_in_req_i.tlast,
      first: host_in_req_i.tuser.first,
      reinject: host_in_req_i.tuser.reinject
    };
    if (in_new_head) begin
      in_beat.data[CollBit] = 1'b0;
    end
  end

  assign ev_host_coll_o = in_take && in_new_head && host_in_req_i.tdata[CollBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reinject_q <= 1'b0;
      in_beats_q <= '0;
    end else if (in_take) begin
      in_reinject_q <= in_reinject;
      in_beats_q <= in_end ? '0 : in_beats_q + 1'b1;
    end
  end

  // Host and reinjection queues
  logic host_valid;
  in_beat_t host_beat;
  logic host_end;
  logic host_pop;
  logic reinject_valid;
  in_beat_t reinject_beat;
  logic reinject_end;
  logic reinject_pop;

  kz_ar_pkt_buf #(
    .Packets(Cfg.HostPackets),
    .beat_t (in_beat_t)
  ) u_host_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (host_in_req_i.tvalid && live_q && !in_reinject),
    .in_beat_i  (in_beat),
    .in_end_i   (in_end),
    .in_ready_o (host_buf_ready),
    .out_valid_o(host_valid),
    .out_beat_o (host_beat),
    .out_last_o (host_end),
    .out_ready_i(host_pop)
  );

  kz_ar_pkt_buf #(
    .Packets(Cfg.HostPackets),
    .beat_t (in_beat_t)
  ) u_reinject_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (host_in_req_i.tvalid && live_q && in_reinject),
    .in_beat_i  (in_beat),
    .in_end_i   (in_end),
    .in_ready_o (reinject_buf_ready),
    .out_valid_o(reinject_valid),
    .out_beat_o (reinject_beat),
    .out_last_o (reinject_end),
    .out_ready_i(reinject_pop)
  );

  // Router ingress: the source is chosen at a packet boundary and kept to its end
  source_e source_q;
  source_e pick;
  source_e source;
  logic engine_turn_q;
  logic engine_open_q;
  logic out_take;
  logic out_end;

  always_comb begin
    pick = SrcNone;
    if (reinject_valid) begin
      pick = SrcReinject;
    end else if (host_valid && eng_tx_valid_i) begin
      pick = engine_turn_q ? SrcEngine : SrcHost;
    end else if (host_valid) begin
      pick = SrcHost;
    end else if (eng_tx_valid_i) begin
      pick = SrcEngine;
    end
  end

  assign source = (source_q != SrcNone) ? source_q : pick;

  always_comb begin
    rtr_in_req_o = '0;
    out_end = 1'b0;
    unique case (source)
      SrcReinject: begin
        rtr_in_req_o.tvalid = 1'b1;
        rtr_in_req_o.tdata = reinject_beat.data;
        rtr_in_req_o.tlast = reinject_beat.last;
        rtr_in_req_o.tuser.first = reinject_beat.first;
        rtr_in_req_o.tuser.reinject = reinject_beat.reinject;
        out_end = reinject_end;
      end
      SrcHost: begin
        rtr_in_req_o.tvalid = 1'b1;
        rtr_in_req_o.tdata = host_beat.data;
        rtr_in_req_o.tlast = host_beat.last;
        rtr_in_req_o.tuser.first = host_beat.first;
        rtr_in_req_o.tuser.reinject = host_beat.reinject;
        out_end = host_end;
      end
      SrcEngine: begin
        rtr_in_req_o.tvalid = eng_tx_valid_i;
        rtr_in_req_o.tdata = eng_tx_i.data;
        rtr_in_req_o.tlast = eng_tx_i.last;
        rtr_in_req_o.tuser.first = !engine_open_q;
        out_end = eng_tx_i.last;
      end
      default: ;
    endcase
  end

  assign out_take = rtr_in_req_o.tvalid && rtr_in_rsp_i.tready;
  assign reinject_pop = out_take && source == SrcReinject;
  assign host_pop = out_take && source == SrcHost;
  assign eng_tx_ready_o = source == SrcEngine && rtr_in_rsp_i.tready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= SrcNone;
      engine_turn_q <= 1'b0;
      engine_open_q <= 1'b0;
    end else begin
      if (source_q == SrcNone && pick != SrcNone && !(out_take && out_end)) begin
        source_q <= pick;
      end else if (out_take && out_end) begin
        source_q <= SrcNone;
      end
      if (out_take && out_end && source != SrcReinject) begin
        engine_turn_q <= source == SrcHost;
      end
      if (out_take && source == SrcEngine) begin
        engine_open_q <= !eng_tx_i.last;
      end
    end
  end

  // Egress classification at the first beat, held to the packet's end
  egress_e egress_q;
  egress_e egress;
  logic head_coll;
  logic egress_take;
  logic host_out_ready;
  out_beat_t host_out_beat;
  logic host_out_end;

  assign head_coll = rtr_out_req_i.tdata[CollBit];

  always_comb begin
    egress = egress_q;
    if (rtr_out_req_i.tuser.first) begin
      if (!head_coll) begin
        egress = EgressHost;
      end else if (rtr_out_req_i.tuser.reinject) begin
        egress = EgressDrop;
      end else begin
        egress = EgressEngine;
      end
    end
  end

  always_comb begin
    rtr_out_rsp_o = '0;
    unique case (egress)
      EgressHost: rtr_out_rsp_o.tready = live_q && host_out_ready;
      EgressEngine: rtr_out_rsp_o.tready = live_q && eng_rx_ready_i;
      default: rtr_out_rsp_o.tready = live_q;
    endcase
  end

  assign egress_take = rtr_out_req_i.tvalid && rtr_out_rsp_o.tready;
  assign ev_ejected_o = egress_take && rtr_out_req_i.tuser.first && egress == EgressDrop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      egress_q <= EgressHost;
    end else if (egress_take) begin
      egress_q <= egress;
    end
  end

  assign eng_rx_o = '{data: rtr_out_req_i.tdata, last: rtr_out_req_i.tlast};
  assign eng_rx_first_o = rtr_out_req_i.tuser.first;
  assign eng_rx_valid_o = live_q && rtr_out_req_i.tvalid && egress == EgressEngine;

  // Host egress buffer
  logic host_out_valid;

  kz_ar_pkt_buf #(
    .Packets(Cfg.HostPackets),
    .beat_t (out_beat_t)
  ) u_host_out_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (live_q && rtr_out_req_i.tvalid && egress == EgressHost),
    .in_beat_i  ('{data: rtr_out_req_i.tdata, user: rtr_out_req_i.tuser}),
    .in_end_i   (rtr_out_req_i.tlast),
    .in_ready_o (host_out_ready),
    .out_valid_o(host_out_valid),
    .out_beat_o (host_out_beat),
    .out_last_o (host_out_end),
    .out_ready_i(host_out_rsp_i.tready)
  );

  always_comb begin
    host_out_req_o = '0;
    host_out_req_o.tvalid = host_out_valid;
    host_out_req_o.tdata = host_out_beat.data;
    host_out_req_o.tlast = host_out_end;
    host_out_req_o.tuser = host_out_beat.user;
  end

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  a_rtr_in_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rtr_in_req_o.tvalid && !rtr_in_rsp_i.tready |=> rtr_in_req_o.tvalid);
  a_rtr_in_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rtr_in_req_o.tvalid && !rtr_in_rsp_i.tready |=>
      $stable(rtr_in_req_o.tdata) && $stable(rtr_in_req_o.tlast) && $stable(rtr_in_req_o.tuser));
  a_host_out_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    host_out_req_o.tvalid && !host_out_rsp_i.tready |=> host_out_req_o.tvalid);
  a_engine_packet_whole : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_take && source_q == SrcEngine && !out_end |=> source_q == SrcEngine);
  a_reinject_first : assert property (@(posedge clk_i) disable iff (!rst_ni)
    source_q == SrcNone && reinject_valid |-> source == SrcReinject);
  a_no_new_head_while_reinject : assert property (@(posedge clk_i) disable iff (!rst_ni)
    source_q == SrcNone && reinject_valid |-> !(source inside {SrcHost, SrcEngine}));
  a_no_take_in_reset : assert property (@(posedge clk_i)
    !live_q |-> !host_in_rsp_o.tready && !rtr_out_rsp_o.tready);
  a_tlast_only_at_end : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rtr_in_req_o.tvalid && rtr_in_req_o.tlast |-> out_end);
  a_quiet_in_reset : assert property (@(posedge clk_i)
    !rst_ni |-> !host_in_rsp_o.tready && !rtr_out_rsp_o.tready && !rtr_in_req_o.tvalid &&
    !host_out_req_o.tvalid);
  a_new_host_head_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rtr_in_req_o.tvalid && source == SrcHost && host_beat.first && !host_beat.reinject |->
      !rtr_in_req_o.tdata[CollBit]);
`endif
  // verilog_format: on

endmodule
