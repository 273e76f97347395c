# prove: switch allocator fairness, a firm adaptive request that keeps its output is granted within 22 cycles, whatever the other lanes of its input and the other inputs to its output request
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL kz_pkg.sv kz_rr_arbiter.sv kz_sw_alloc.sv kz_sw_alloc_harness.sv --top kz_sw_alloc_harness
prep -top kz_sw_alloc_harness

[files]
${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/common/kz_rr_arbiter.sv
${KZ_ROOT}/rtl/alloc/kz_sw_alloc.sv
${KZ_ROOT}/formal/allocator/kz_sw_alloc_harness.sv
