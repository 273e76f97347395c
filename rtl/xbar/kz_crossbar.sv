// Crossbar with header rewrite
//
// Each output takes the flit of the input named by its registered setting and
// moves it to the output lane. A head leaving on a network port gets its hop
// count, phase and epoch rewritten, and an ejected head gets its cause.
module kz_crossbar
  import kz_pkg::*;
#(
  // Cfg is part of every unit's parameter list, the crossbar needs none of it
  /* verilator lint_off UNUSEDPARAM */
  parameter kz_cfg_t Cfg    = KzDefaultCfg,
  /* verilator lint_on UNUSEDPARAM */
  parameter type     flit_t = kz_flit_t
) (
  input  flit_t        [NumPorts-1:0] flit_i,
  input  kz_xbar_sel_t [NumPorts-1:0] sel_i,
  output flit_t        [NumPorts-1:0] flit_o
);

  localparam hops_t MaxHops = '1;

  always_comb begin
    for (int unsigned out = 0; out < NumPorts; out++) begin
      flit_t        flit;
      kz_header_t   header;
      // Drain and the held-head fields are read by the output port only
      /* verilator lint_off UNUSEDSIGNAL */
      kz_xbar_sel_t sel;
      /* verilator lint_on UNUSEDSIGNAL */
      sel  = sel_i[out];
      flit = '0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (sel.in_port == port_index_t'(port)) begin
          flit = flit_i[port];
        end
      end
      header = header_of(flit.data);

      // The hop count stops at its maximum rather than wrap to zero, so a
      // packet that wandered that far still looks over its hop budget.
      if (out != PortLocal) begin
        if (header.hops != MaxHops) begin
          header.hops = header.hops + 1'b1;
        end
        header.phase = header.phase | sel.set_phase;
        if (sel.stamp) begin
          header.epoch = sel.epoch;
        end
      end
      if (sel.eject) begin
        header.eject_cause = sel.eject_cause;
      end
      if (flit.head) begin
        flit.data[HeaderWidth-1:0] = header;
      end

      flit.lane   = sel.lane;
      flit_o[out] = sel.valid ? flit : '0;
    end
  end

  // Assertions, on the switch alone so that they hold for any input. That the
  // chosen input holds a flit is the allocator's and input port's invariant.
`ifndef SYNTHESIS
  always_comb begin
    for (int unsigned out = 0; out < NumPorts; out++) begin
      logic [DataWidth-1:0] data;
      logic [          3:0] sideband;
      data = '0;
      sideband = '0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (sel_i[out].in_port == port_index_t'(port)) begin
          data = flit_i[port].data;
          sideband = {
            flit_i[port].valid, flit_i[port].head, flit_i[port].tail, flit_i[port].poison
          };
        end
      end
      // Case equality, so that the unknown state before reset passes through
      if (sel_i[out].valid === 1'b0) begin
        a_idle_output : assert final (flit_o[out] === '0);
      end else if (sel_i[out].valid === 1'b1) begin
        a_sideband_kept :
        assert final ({flit_o[out].valid, flit_o[out].head, flit_o[out].tail,
                       flit_o[out].poison} === sideband);
        a_payload_kept :
        assert final (flit_o[out].data[DataWidth-1:HeaderWidth] === data[DataWidth-1:HeaderWidth]);
        a_body_kept : assert final (flit_o[out].head !== 1'b0 || flit_o[out].data === data);
        a_lane_set : assert final (flit_o[out].lane === sel_i[out].lane);
      end
    end
  end
`endif

endmodule
