${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/dv/unit/common/kz_tb_common_pkg.sv
${KZ_ROOT}/rtl/link/kz_link_monitor.sv
${KZ_ROOT}/dv/unit/link_monitor/tb_link_monitor.sv
