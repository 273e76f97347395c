# prove: allocator exclusive ownership, each output lane is held by at most one input VC and each input VC holds at most one output lane
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL kz_pkg.sv kz_rr_arbiter.sv kz_deadlock_detector.sv kz_vc_alloc.sv kz_sw_alloc.sv kz_allocator.sv kz_allocator_harness.sv --top kz_allocator_harness -G CheckProgress=0 -G CheckOwner=0
prep -top kz_allocator_harness

[files]
${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/common/kz_rr_arbiter.sv
${KZ_ROOT}/rtl/alloc/kz_deadlock_detector.sv
${KZ_ROOT}/rtl/alloc/kz_vc_alloc.sv
${KZ_ROOT}/rtl/alloc/kz_sw_alloc.sv
${KZ_ROOT}/rtl/alloc/kz_allocator.sv
${KZ_ROOT}/formal/allocator/kz_allocator_harness.sv
