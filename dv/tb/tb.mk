# Network testbench runs

.PHONY: test-net
test-net:
