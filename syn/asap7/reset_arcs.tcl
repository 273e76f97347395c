# Clear-to-output arcs of the flops, for the reset's assertion paths
set ::sta_preset_clear_arcs_enabled 1
