${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_pkg.sv
${KZ_ROOT}/rtl/common/kz_ram_1r1w.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_crc.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_rx.sv
${KZ_ROOT}/dv/unit/common/kz_tb_common_pkg.sv
${KZ_ROOT}/dv/unit/ll_rx/tb_ll_rx.sv
