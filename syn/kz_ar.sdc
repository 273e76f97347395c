# All-reduce engine constraints, ASAP7 slow corner (times in ps, loads in fF)

set clock_period 1876
set input_max 400
set input_min 40
set output_max 400
set output_min -20

# Clock
create_clock -name clk -period $clock_period [get_ports clk_i]

# Every port but clock and reset faces a registered interface: the router's local
# port, the accelerator's streams, the memory system and management. Each side gets
# the router's budgets, so the engine meets the router's constraints at its ports.
set data_inputs [get_ports {
  host_in_req_i*
  host_out_rsp_i*
  rtr_in_rsp_i*
  rtr_out_req_i*
  axi_rsp_i*
  apb_req_i*
}]
set data_outputs [get_ports {
  host_in_rsp_o*
  host_out_req_o*
  rtr_in_req_o*
  rtr_out_rsp_o*
  axi_req_o*
  apb_rsp_o*
  irq_o
}]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk $data_outputs
set_output_delay -min $output_min -clock clk $data_outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# rst_ni is left untimed before placement, because until layout builds its tree
# the reset net is one unbuffered wire to every flop. Layout adds its delays
# before clock tree synthesis (kz_ar_reset.sdc).
