-f ${KZ_ROOT}/rtl/kz_router.f
-f ${KZ_ROOT}/dv/gate/gate.f
${KZ_ROOT}/dv/gate/tb_gate_reset.sv
