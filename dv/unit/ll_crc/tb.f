${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_pkg.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_crc.sv
${KZ_ROOT}/dv/unit/ll_crc/tb_ll_crc.sv
