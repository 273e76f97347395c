# prove: port 0 input lane credits, where a head waits for its tail, never exceed the free slots, a freed slot is credited in the next cycle, and a poisoned tail without a slot returns none (lane depth 4)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL kz_pkg.sv kz_fifo.sv kz_input_lane.sv kz_input_lane_harness.sv --top kz_input_lane_harness -G Depth=4 -G WaitForTail=1 -G CheckOrder=0 -G CheckShown=0
prep -top kz_input_lane_harness

[files]
${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/common/kz_fifo.sv
${KZ_ROOT}/rtl/input/kz_input_lane.sv
${KZ_ROOT}/formal/input_lane/kz_input_lane_harness.sv
