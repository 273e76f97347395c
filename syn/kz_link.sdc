# Link layer constraints, ASAP7 slow corner (times in ps, loads in fF)

set clock_period 1876
set apb_input_max 400
set apb_input_min 40
set apb_output_max 400
set apb_output_min -40

# Router-side ports get the budgets of the router's network ports, 400 ps on
# each side of the register-to-register crossing, so that the constraints of the
# two blocks meet. The router's credits are the exception: they leave through its
# lanes' grant logic and cross at 1300 ps, as kz_router.sdc states. The PHY's
# parallel interface is registered on its side too and the PHY is placed beside
# the link layer, so its ports get 150 ps, a clock to output and a short wire.
# Router-side outputs are held to change no sooner than 100 ps after the edge and
# the inputs assume as much of the router, as kz_router.sdc states. The PHY and
# APB ports face blocks outside the project and keep 40 ps on both sides.
set router_input_max 400
set router_output_max 400
set router_credit_at 1300
set phy_input_max 150
set phy_output_max 150
set register_input_min 40
set register_output_min -40
set router_input_min 100
set router_output_min -100

# Clock
create_clock -name clk -period $clock_period [get_ports clk_i]

# Ports other than clock and reset
set router_inputs [get_ports {
  router_flit_i*
  router_credit_i*
  router_ready_i
}]
set phy_inputs [get_ports {
  phy_rx_i*
  phy_lane_ok_i*
}]
set router_outputs [get_ports {
  router_flit_o*
  router_credit_o*
  link_up_o
}]
set phy_outputs [get_ports phy_tx_o*]
set apb_inputs [get_ports apb_req_i*]
set apb_outputs [get_ports {
  apb_rsp_o*
  irq_o
}]

# Router and PHY ports
set_input_delay -max $router_input_max -clock clk $router_inputs
set_input_delay -max $phy_input_max -clock clk $phy_inputs
set_input_delay -min $register_input_min -clock clk [concat $router_inputs $phy_inputs]
set_output_delay -max $router_output_max -clock clk $router_outputs
set_output_delay -max $phy_output_max -clock clk $phy_outputs
set_output_delay -min $register_output_min -clock clk [concat $router_outputs $phy_outputs]
set_input_delay -max $router_credit_at -clock clk [get_ports router_credit_i*]
set_input_delay -min $router_input_min -clock clk $router_inputs
set_output_delay -min $router_output_min -clock clk $router_outputs

# Management, with the router's budgets. The only combinational path from an
# input to an output is the APB read, apb_req_i to apb_rsp_o (13 cells in
# synthesis), and the bridge outside the project registers both directions.
set_input_delay -max $apb_input_max -clock clk $apb_inputs
set_input_delay -min $apb_input_min -clock clk $apb_inputs
set_output_delay -max $apb_output_max -clock clk $apb_outputs
set_output_delay -min $apb_output_min -clock clk $apb_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $router_inputs $phy_inputs $apb_inputs]
set_load 2.0 [concat $router_outputs $phy_outputs $apb_outputs]

# rst_ni is left untimed, as in the router's constraints: until layout builds
# its tree the reset net is one unbuffered wire to every flop, so any delay on
# it would be fiction.
