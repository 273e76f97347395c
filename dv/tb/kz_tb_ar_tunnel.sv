// Engine packets cross the routers under a scoreboard identity and leave them as the engine sent them
module kz_tb_ar_tunnel
  import kz_pkg::*;
#(
  parameter int Index = 0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  kz_axis_in_req_t  eng_in_req_i,
  output kz_axis_rsp_t     eng_in_rsp_o,
  output kz_axis_out_req_t eng_out_req_o,
  input  kz_axis_rsp_t     eng_out_rsp_i,
  output kz_axis_in_req_t  rtr_in_req_o,
  input  kz_axis_rsp_t     rtr_in_rsp_i,
  input  kz_axis_out_req_t rtr_out_req_i,
  output kz_axis_rsp_t     rtr_out_rsp_o
);
  // The router only reads bits 47:0 of a head, so the payload above them and the body flits are
  // swapped for a scoreboard packet's, and the engine's own flits are kept here until the packet
  // leaves the router. Every swap is combinational, so the handshakes keep their timing.

  // Ingress packet
  int unsigned serial = 0;
  bit          in_engine = 0;
  int unsigned in_id = 0;
  int          in_beat = 0;

  // Egress packet
  bit                out_engine = 0;
  int unsigned       out_id = 0;
  int                out_beat = 0;
  bit [127:0]        out_beats[$];
  kz_axis_out_user_t out_users[$];

  int unsigned new_id;
  assign new_id = kz_tb_ar_pkg::tunnel_id(Index, serial);

  assign eng_in_rsp_o = rtr_in_rsp_i;
  assign rtr_out_rsp_o = eng_out_rsp_i;

  always_comb begin
    rtr_in_req_o = eng_in_req_i;
    if (eng_in_req_i.tuser.first)
      rtr_in_req_o.tdata = kz_tb_ar_pkg::tunnel_head(Index, new_id, eng_in_req_i.tdata,
                                                     eng_in_req_i.tuser.reinject);
    else if (in_engine)
      rtr_in_req_o.tdata = kz_tb_pkg::kz_tb_packet::body_beat(in_id, in_beat);
  end

  always_comb begin
    eng_out_req_o = rtr_out_req_i;
    if (rtr_out_req_i.tuser.first)
      eng_out_req_o.tdata = kz_tb_ar_pkg::tunnel_restore(rtr_out_req_i.tdata, 0,
                                                         rtr_out_req_i.tdata[79:48]);
    else if (out_engine)
      eng_out_req_o.tdata = kz_tb_ar_pkg::tunnel_restore(rtr_out_req_i.tdata, out_beat, out_id);
  end

  // Beats taken at this edge
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      in_engine <= 1'b0;
      in_beat <= 0;
      out_engine <= 1'b0;
      out_beat <= 0;
      out_beats.delete();
      out_users.delete();
    end else begin
      if (eng_in_req_i.tvalid === 1'b1 && rtr_in_rsp_i.tready === 1'b1) begin
        if (eng_in_req_i.tuser.first) begin
          automatic bit engine = kz_tb_ar_pkg::engine_head(eng_in_req_i.tdata,
                                                           eng_in_req_i.tuser.reinject);
          if (engine) begin
            kz_tb_ar_pkg::tunnel_inject(Index, new_id, eng_in_req_i.tdata);
            if (eng_in_req_i.tlast === 1'b1) kz_tb_ar_pkg::tunnel_sent(Index, new_id, 1);
            serial <= serial + 1;
          end
          in_engine <= engine && eng_in_req_i.tlast !== 1'b1;
          in_id <= new_id;
          in_beat <= 1;
        end else if (in_engine) begin
          kz_tb_ar_pkg::tunnel_body(in_id, eng_in_req_i.tdata);
          in_beat <= in_beat + 1;
          if (eng_in_req_i.tlast === 1'b1) begin
            kz_tb_ar_pkg::tunnel_sent(Index, in_id, in_beat + 1);
            in_engine <= 1'b0;
          end
        end
      end

      if (rtr_out_req_i.tvalid === 1'b1 && eng_out_rsp_i.tready === 1'b1) begin
        automatic bit engine = out_engine;
        automatic int unsigned id = out_id;
        if (rtr_out_req_i.tuser.first) begin
          id = rtr_out_req_i.tdata[79:48];
          engine = kz_tb_ar_pkg::tunnel_known(rtr_out_req_i.tdata);
          out_beats.delete();
          out_users.delete();
          out_id <= id;
          out_beat <= 1;
        end else begin
          out_beat <= out_beat + 1;
        end
        if (engine) begin
          out_beats.push_back(rtr_out_req_i.tdata);
          out_users.push_back(rtr_out_req_i.tuser);
        end
        out_engine <= engine && rtr_out_req_i.tlast !== 1'b1;
        if (engine && rtr_out_req_i.tlast === 1'b1)
          kz_tb_ar_pkg::tunnel_egress(Index, id, out_beats, out_users);
      end
    end
  end
endmodule
