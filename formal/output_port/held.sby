# bmc depth 14: output port held-head counts never go negative, stay within the escape and control depths and are zero after a drop (escape 3, control 1)
[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -D FORMAL kz_pkg.sv kz_output_port.sv kz_output_port_harness.sv --top kz_output_port_harness -G CheckCredit=0
prep -top kz_output_port_harness

[files]
${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/xbar/kz_output_port.sv
${KZ_ROOT}/formal/output_port/kz_output_port_harness.sv
