# Link layer constraints, ASAP7 slow corner (times in ps, loads in fF)

set clock_period 1876
set apb_input_max 400
set apb_input_min 40
set apb_output_max 400
set apb_output_min -20

# Router-side and PHY ports get the budgets of the router's network ports, 400 ps
# on each side of a register-to-register crossing, so the two blocks' constraints
# meet without a gap.
set register_input_max 400
set register_input_min 40
set register_output_max 400
set register_output_min -20

# Clock
create_clock -name clk -period $clock_period [get_ports clk_i]

# Ports other than clock and reset
set register_inputs [get_ports {
  router_flit_i*
  router_credit_i*
  router_ready_i
  phy_rx_i*
  phy_lane_ok_i*
}]
set register_outputs [get_ports {
  router_flit_o*
  router_credit_o*
  link_up_o
  phy_tx_o*
}]
set apb_inputs [get_ports apb_req_i*]
set apb_outputs [get_ports {
  apb_rsp_o*
  irq_o
}]

# Router and PHY ports
set_input_delay -max $register_input_max -clock clk $register_inputs
set_input_delay -min $register_input_min -clock clk $register_inputs
set_output_delay -max $register_output_max -clock clk $register_outputs
set_output_delay -min $register_output_min -clock clk $register_outputs

# Management, with the router's budgets
set_input_delay -max $apb_input_max -clock clk $apb_inputs
set_input_delay -min $apb_input_min -clock clk $apb_inputs
set_output_delay -max $apb_output_max -clock clk $apb_outputs
set_output_delay -min $apb_output_min -clock clk $apb_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $register_inputs $apb_inputs]
set_load 2.0 [concat $register_outputs $apb_outputs]

# rst_ni is left untimed, as in the router's constraints: until layout builds
# its tree the reset net is one unbuffered wire to every flop, so any delay on
# it would be fiction.
