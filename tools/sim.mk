# Network testbench simulator commands
