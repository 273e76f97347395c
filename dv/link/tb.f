-f ${KZ_ROOT}/rtl/kz_link.f
+incdir+${KZ_ROOT}/dv/link
${KZ_ROOT}/dv/link/kz_link_tb_defs_pkg.sv
${KZ_ROOT}/dv/link/kz_link_tb_if.sv
${KZ_ROOT}/dv/link/kz_link_tb_end_if.sv
${KZ_ROOT}/dv/link/kz_link_tb_phy_if.sv
${KZ_ROOT}/dv/link/kz_link_tb_phy.sv
${KZ_ROOT}/dv/link/kz_link_tb_pkg.sv
${KZ_ROOT}/dv/link/tb_link.sv
