# All-reduce engine reset timing in layout, read before clock tree synthesis

set reset_max 400
set reset_min 40

# rst_ni comes from the router's reset source, so it gets the router's budgets and
# is checked for recovery and removal once placement has buffered it
set_input_delay -max $reset_max -clock clk [get_ports rst_ni]
set_input_delay -min $reset_min -clock clk [get_ports rst_ni]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_ni]
