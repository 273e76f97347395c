# bmc depth 15: input lane order at lane depth 4, a watched flit or poisoned tail leaves intact after exactly the items ahead of it
[options]
mode bmc
depth 15

[engines]
smtbmc yices

[script]
read_slang -D FORMAL kz_pkg.sv kz_fifo.sv kz_input_lane.sv kz_input_lane_harness.sv --top kz_input_lane_harness -G Depth=4 -G CheckCredit=0 -G CheckShown=0
prep -top kz_input_lane_harness

[files]
${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/common/kz_fifo.sv
${KZ_ROOT}/rtl/input/kz_input_lane.sv
${KZ_ROOT}/formal/input_lane/kz_input_lane_harness.sv
