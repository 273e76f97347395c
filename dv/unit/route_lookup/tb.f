${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/common/kz_rr_arbiter.sv
${KZ_ROOT}/rtl/common/kz_ram_1p.sv
${KZ_ROOT}/rtl/route/kz_route_table.sv
${KZ_ROOT}/rtl/route/kz_route_lookup.sv
${KZ_ROOT}/dv/unit/route_lookup/tb_route_lookup.sv
