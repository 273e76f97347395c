${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/common/kz_fifo.sv
${KZ_ROOT}/rtl/common/kz_rr_arbiter.sv
${KZ_ROOT}/rtl/common/kz_ram_1p.sv
${KZ_ROOT}/rtl/link/kz_link_monitor.sv
${KZ_ROOT}/rtl/input/kz_route_minimal.sv
${KZ_ROOT}/rtl/input/kz_input_lane.sv
${KZ_ROOT}/rtl/input/kz_input_port.sv
${KZ_ROOT}/rtl/route/kz_route_table.sv
${KZ_ROOT}/rtl/route/kz_route_lookup.sv
${KZ_ROOT}/rtl/reconfig/kz_reconfig_ctrl.sv
${KZ_ROOT}/rtl/reconfig/kz_mailbox.sv
${KZ_ROOT}/rtl/alloc/kz_deadlock_detector.sv
${KZ_ROOT}/rtl/alloc/kz_vc_alloc.sv
${KZ_ROOT}/rtl/alloc/kz_sw_alloc.sv
${KZ_ROOT}/rtl/alloc/kz_allocator.sv
${KZ_ROOT}/rtl/xbar/kz_crossbar.sv
${KZ_ROOT}/rtl/xbar/kz_output_port.sv
${KZ_ROOT}/rtl/local/kz_local_ingress.sv
${KZ_ROOT}/rtl/local/kz_local_egress.sv
${KZ_ROOT}/rtl/local/kz_local_if.sv
${KZ_ROOT}/rtl/regs/kz_counters.sv
${KZ_ROOT}/rtl/regs/kz_event_fifo.sv
${KZ_ROOT}/rtl/regs/kz_regs.sv
${KZ_ROOT}/rtl/top/kz_router.sv
