+incdir+${KZ_ROOT}/dv/link
${KZ_ROOT}/dv/link/kz_link_tb_defs_pkg.sv
${KZ_ROOT}/dv/link/kz_link_tb_phy_if.sv
${KZ_ROOT}/dv/link/kz_link_tb_phy.sv
${KZ_ROOT}/dv/tb/kz_tb_link_end_if.sv
${KZ_ROOT}/dv/tb/kz_tb_link_pkg.sv
${KZ_ROOT}/dv/tb/kz_tb_link_layer.sv
