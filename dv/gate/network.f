-f ${KZ_ROOT}/dv/tb/tb.f
-f ${KZ_ROOT}/dv/gate/gate.f
