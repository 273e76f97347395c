${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/common/kz_ram_1p.sv
${KZ_ROOT}/rtl/route/kz_route_table.sv
${KZ_ROOT}/rtl/reconfig/kz_reconfig_ctrl.sv
${KZ_ROOT}/dv/unit/reconfig/kz_reconfig_narrow_pkg.sv
${KZ_ROOT}/dv/unit/reconfig/kz_reconfig_checker.sv
${KZ_ROOT}/dv/unit/reconfig/tb_reconfig.sv
