# Kolwezi-RTR constraints, ASAP7 slow corner (times in ps, loads in fF)

set clock_period 1876
set input_max 400
set input_min 40
set output_max 400
set output_min -40
set block_input_min 100
set block_output_min -100

# A port between two registers gets 400 ps on each side. Ports that face another
# block of the project (the link layers and the all-reduce engine) are held to
# change no sooner than 100 ps after the edge and assume as much of the partner,
# whose outputs also leave flops behind its own clock tree. Without that, hold
# repair puts long buffer chains on every input, which then miss setup at the slow
# corner. APB faces a bridge outside the project and keeps 40 ps on both sides.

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
set_input_delay -min $block_input_min -clock clk [get_ports {
  net_flit_i* net_credit_i* net_link_up_i* ingress_req_i* egress_rsp_i*
}]
set_output_delay -min $block_output_min -clock clk [get_ports {
  net_flit_o* net_credit_o* net_ready_o* ingress_rsp_o* egress_req_o*
}]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# Combinational paths from an input to an output, with their depth in synthesis:
#   ingress_req_i TUSER to ingress_rsp_o TREADY, the throttle check (3 cells)
#   net_link_up_i to apb_rsp_o PRDATA, the link status register (3 cells)
#   apb_req_i to apb_rsp_o, the read decode and PREADY (13 cells)
# The APB bridge is outside the project and registers both directions, so the
# APB paths keep 400 ps on each side. The link layer drives link_up_o from a
# register, so net_link_up_i keeps the register budget too.

# The local port meets the all-reduce engine through logic on both sides, so each
# signal crosses at an agreed time after the edge instead of 400 ps. The engine's
# source choice drives the ingress request, our throttle check turns TUSER into
# TREADY, and the engine takes TREADY back into its queues: 900 ps for the engine,
# 400 ps for us, 576 ps for the engine again. TDATA leaves the source choice later
# and crosses at 1300 ps, which leaves us enough to store it. On egress we drive the
# request from the output register, the engine's classification turns TUSER and
# the collective bit of TDATA into TREADY by 900 ps, and we take TREADY back with
# the rest of the cycle. kz_ar.sdc carries the same times.
set ingress_control_at 900
set ingress_data_at 1300
set ingress_ready_at 1300
set egress_ready_at 900

# Ingress bits: 131 TVALID, 130 to 3 TDATA, 2 TLAST, 1 and 0 TUSER
set ingress_control [get_ports {ingress_req_i[131] ingress_req_i[2] ingress_req_i[1] ingress_req_i[0]}]
set ingress_data_names {}
for {set bit 3} {$bit <= 130} {incr bit} {
  lappend ingress_data_names "ingress_req_i\[$bit\]"
}
set ingress_data [get_ports $ingress_data_names]

set_input_delay -max $ingress_control_at -clock clk $ingress_control
set_input_delay -max $ingress_data_at -clock clk $ingress_data
set_output_delay -max [expr {$clock_period - $ingress_ready_at}] -clock clk [get_ports ingress_rsp_o*]
set_input_delay -max $egress_ready_at -clock clk [get_ports egress_rsp_i*]

# Credits to the link layer leave through the lanes' grant logic, so they cross at
# 1300 ps, which kz_link.sdc assumes
set credit_at 1300
set_output_delay -max [expr {$clock_period - $credit_at}] -clock clk [get_ports net_credit_o*]

# rst_ni is left untimed before placement, because until layout builds its tree
# the reset net is one unbuffered wire to every flop and any delay on it is fiction.
# Layout adds its delays before clock tree synthesis (kz_router_reset.sdc).
