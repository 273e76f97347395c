# All-reduce engine constraints, ASAP7 slow corner (times in ps, loads in fF)

set clock_period 1876
set input_max 400
set input_min 40
set output_max 400
set output_min -40
set block_input_min 100
set block_output_min -100

# A port between two registers gets 400 ps on each side, as in the router's
# constraints. The router's local port is held to change no sooner than 100 ps
# after the edge and assumes as much of the router, as kz_router.sdc states. Ports
# that face blocks outside the project keep 40 ps on both sides.

# Clock
create_clock -name clk -period $clock_period [get_ports clk_i]

# Every port but clock and reset: the router's local port, the accelerator's
# streams, the memory system and management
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
set_input_delay -min $block_input_min -clock clk [get_ports {rtr_in_rsp_i* rtr_out_req_i*}]
set_output_delay -min $block_output_min -clock clk [get_ports {rtr_in_req_o* rtr_out_rsp_o*}]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# Combinational paths from an input to an output, with their depth in synthesis:
#   rtr_out_req_i TUSER and TDATA[48] to rtr_out_rsp_o TREADY, the egress
#   classification of a first beat (7 cells)
#   host_in_req_i TUSER to host_in_rsp_o TREADY, the queue choice (5 cells)
#   apb_req_i to apb_rsp_o, the read decode and PREADY (12 cells)
# The accelerator and the APB bridge are outside the project and register both
# directions, so their paths keep 400 ps on each side.

# The router's local port is met through logic on both sides, so each signal
# crosses at an agreed time after the edge instead of 400 ps. Our source choice
# drives the ingress request, the router's throttle check turns TUSER into TREADY,
# and we take TREADY back into the queues: 900 ps for us, 400 ps for the router,
# 576 ps for us again. TDATA leaves the source choice later and crosses at 1300 ps,
# because the router only stores it. On egress the router drives the request from
# its output register, our classification turns TUSER and the collective bit of
# TDATA into TREADY by 900 ps, and the router takes TREADY back with the rest of
# the cycle. kz_router.sdc carries the same times.
set ingress_control_at 900
set ingress_data_at 1300
set ingress_ready_at 1300
set egress_ready_at 900

# Ingress bits: 131 TVALID, 130 to 3 TDATA, 2 TLAST, 1 and 0 TUSER
set ingress_control [get_ports {rtr_in_req_o[131] rtr_in_req_o[2] rtr_in_req_o[1] rtr_in_req_o[0]}]
set ingress_data_names {}
for {set bit 3} {$bit <= 130} {incr bit} {
  lappend ingress_data_names "rtr_in_req_o\[$bit\]"
}
set ingress_data [get_ports $ingress_data_names]

set_output_delay -max [expr {$clock_period - $ingress_control_at}] -clock clk $ingress_control
set_output_delay -max [expr {$clock_period - $ingress_data_at}] -clock clk $ingress_data
set_input_delay -max $ingress_ready_at -clock clk [get_ports rtr_in_rsp_i*]
set_output_delay -max [expr {$clock_period - $egress_ready_at}] -clock clk [get_ports rtr_out_rsp_o*]

# rst_ni is left untimed before placement, because until layout builds its tree
# the reset net is one unbuffered wire to every flop. Layout adds its delays
# before clock tree synthesis (kz_ar_reset.sdc).
