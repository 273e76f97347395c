${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/dv/unit/common/kz_tb_common_pkg.sv
${KZ_ROOT}/rtl/common/kz_rr_arbiter.sv
${KZ_ROOT}/rtl/alloc/kz_deadlock_detector.sv
${KZ_ROOT}/rtl/alloc/kz_vc_alloc.sv
${KZ_ROOT}/rtl/alloc/kz_sw_alloc.sv
${KZ_ROOT}/rtl/alloc/kz_allocator.sv
${KZ_ROOT}/dv/unit/allocator/tb_allocator.sv
${KZ_ROOT}/formal/allocator/kz_allocator_checker.sv
${KZ_ROOT}/formal/allocator/kz_allocator_bind.sv
