# Reset timing in layout, read before clock tree synthesis

set reset_max 400
set reset_min 40

# rst_ni is asserted and released 40 to 400 ps after a clock edge, and its release
# is checked for recovery and removal at every flop once placement has built its
# buffer tree
set_input_delay -max $reset_max -clock clk [get_ports rst_ni]
set_input_delay -min $reset_min -clock clk [get_ports rst_ni]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_ni]

# Assertion. The flops cleared by rst_ni change the outputs within the cycle, and
# the link layers and the engine capture them at the next edge, so these paths are
# timed against the output budgets. The timer leaves clear-to-output arcs out
# unless told, and the setting is not kept in the written constraints, so each
# later step that times the design sets it again.
set ::sta_preset_clear_arcs_enabled 1

# Paths from rst_ni through a cleared flop into our own registers and macros are
# captured while the router is in reset, where a register with a reset is held
# cleared and every other one holds a value that nothing reads before it is
# written again, so they are not timed
set_false_path -from [get_ports rst_ni] -through [all_registers -output_pins] -to [all_registers -data_pins]

# Credits and ingress TREADY are gated with rst_ni at the pins, so once the reset
# is asserted the flops cleared behind them cannot change those outputs, and only
# the gate's own path from rst_ni is timed
set_false_path -from [get_ports rst_ni] -through [all_registers -output_pins] \
  -to [get_ports {net_credit_o* ingress_rsp_o*}]
