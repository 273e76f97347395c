+incdir+${KZ_ROOT}/dv/ar
${KZ_ROOT}/dv/ar/kz_ar_ref_pkg.sv
${KZ_ROOT}/dv/ar/kz_ar_tb_if.sv
${KZ_ROOT}/dv/ar/kz_ar_tb_node_if.sv
${KZ_ROOT}/dv/ar/kz_ar_tb_pkg.sv
${KZ_ROOT}/dv/tb/kz_tb_ar_engine.sv
${KZ_ROOT}/dv/tb/kz_tb_ar_pkg.sv
${KZ_ROOT}/dv/tb/kz_tb_ar_tunnel.sv
