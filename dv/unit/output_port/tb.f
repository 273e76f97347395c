${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/dv/unit/common/kz_tb_common_pkg.sv
${KZ_ROOT}/rtl/xbar/kz_crossbar.sv
${KZ_ROOT}/rtl/xbar/kz_output_port.sv
${KZ_ROOT}/dv/unit/output_port/tb_output_port.sv
${KZ_ROOT}/formal/output_port/kz_output_port_checker.sv
${KZ_ROOT}/formal/output_port/kz_output_port_bind.sv
