+define+KZ_TB_LINK_A_NETLIST
-f ${KZ_ROOT}/dv/link/tb.f
-f ${KZ_ROOT}/dv/gate/link_gate.f
