# Kolwezi-RTR constraints, ASAP7 slow corner (times in ps, loads in fF)

set clock_period 1876
set input_max 400
set input_min 40
set output_max 400
set output_min -20

# Clock
create_clock -name clk -period $clock_period [get_ports clk_i]

# Ports other than clock and reset
set data_inputs [get_ports {
  net_flit_i*
  net_credit_i*
  net_link_up_i*
  ingress_req_i*
  egress_rsp_i*
  apb_req_i*
}]
set data_outputs [get_ports {
  net_flit_o*
  net_credit_o*
  net_ready_o*
  ingress_rsp_o*
  egress_req_o*
  apb_rsp_o*
  irq_o
}]

# Input and output budgets
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk $data_outputs
set_output_delay -min $output_min -clock clk $data_outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# rst_ni is left untimed before placement, because until layout builds its tree
# the reset net is one unbuffered wire to every flop and any delay on it is fiction.
# Layout adds its delays before clock tree synthesis (kz_router_reset.sdc).
