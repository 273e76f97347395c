-f ${KZ_ROOT}/rtl/kz_router.f
+incdir+${KZ_ROOT}/dv/tb
${KZ_ROOT}/dv/tb/kz_tb_node_if.sv
${KZ_ROOT}/dv/tb/kz_tb_net_if.sv
${KZ_ROOT}/dv/tb/kz_tb_pkg.sv
${KZ_ROOT}/dv/tb/kz_tb_credit_check.sv
${KZ_ROOT}/dv/tb/kz_tb_channel.sv
${KZ_ROOT}/dv/tb/kz_tb_link.sv
${KZ_ROOT}/dv/tb/kz_tb_router.sv
${KZ_ROOT}/dv/tb/tb_network.sv
