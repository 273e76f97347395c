// Credit and held-head checker in every output port
bind kz_output_port kz_output_port_checker #(
  .Cfg      (Cfg),
  .flit_t   (flit_t),
  .credit_t (credit_t),
  .PortIndex(PortIndex)
) u_credit_checker (.*);
