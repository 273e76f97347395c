${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/common/kz_fifo.sv
${KZ_ROOT}/rtl/common/kz_rr_arbiter.sv
${KZ_ROOT}/rtl/local/kz_local_ingress.sv
${KZ_ROOT}/rtl/local/kz_local_egress.sv
${KZ_ROOT}/rtl/local/kz_local_if.sv
${KZ_ROOT}/dv/unit/local_if/tb_local_if.sv
