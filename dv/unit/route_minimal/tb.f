${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/dv/unit/common/kz_tb_common_pkg.sv
${KZ_ROOT}/rtl/input/kz_route_minimal.sv
${KZ_ROOT}/dv/unit/route_minimal/tb_route_minimal.sv
