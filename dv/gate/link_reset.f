${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/linklayer/kz_ll_pkg.sv
-f ${KZ_ROOT}/dv/gate/link_gate.f
${KZ_ROOT}/dv/gate/tb_gate_link_reset.sv
