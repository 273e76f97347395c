${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_pkg.sv
${KZ_ROOT}/rtl/common/kz_ram_1r1w.sv
${KZ_ROOT}/rtl/regs/kz_counters.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_crc.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_tx.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_rx.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_lane_tx.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_lane_rx.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_ctrl.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_regs.sv
${KZ_ROOT}/rtl/linklayer/kz_link.sv
