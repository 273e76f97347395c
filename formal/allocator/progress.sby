# bmc depth 12: allocator progress, a head waiting with one live target that holds a credit, while no packet is open and no other head wants its output lane, is granted within 8 cycles
[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -D FORMAL kz_pkg.sv kz_rr_arbiter.sv kz_deadlock_detector.sv kz_vc_alloc.sv kz_sw_alloc.sv kz_allocator.sv kz_allocator_harness.sv --top kz_allocator_harness -G CheckOwner=0 -G ProgressBound=8
chformal -assert -remove c:u_allocator.u_vc_alloc.*
prep -top kz_allocator_harness

[files]
${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/common/kz_rr_arbiter.sv
${KZ_ROOT}/rtl/alloc/kz_deadlock_detector.sv
${KZ_ROOT}/rtl/alloc/kz_vc_alloc.sv
${KZ_ROOT}/rtl/alloc/kz_sw_alloc.sv
${KZ_ROOT}/rtl/alloc/kz_allocator.sv
${KZ_ROOT}/formal/allocator/kz_allocator_harness.sv
