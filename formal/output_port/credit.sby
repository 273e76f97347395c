# prove: output port credit counts stay within the depth and the far end's room, and are zero after a drop (adaptive 4, escape 3, control 1)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL kz_pkg.sv kz_output_port.sv kz_output_port_harness.sv --top kz_output_port_harness -G CheckHeld=0
prep -top kz_output_port_harness

[files]
${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/xbar/kz_output_port.sv
${KZ_ROOT}/formal/output_port/kz_output_port_harness.sv
