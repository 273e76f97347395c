${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/dv/unit/common/kz_tb_common_pkg.sv
${KZ_ROOT}/rtl/common/kz_fifo.sv
${KZ_ROOT}/rtl/input/kz_route_minimal.sv
${KZ_ROOT}/rtl/input/kz_input_lane.sv
${KZ_ROOT}/rtl/input/kz_input_port.sv
${KZ_ROOT}/dv/unit/input_port/tb_input_port_env.sv
${KZ_ROOT}/dv/unit/input_port/tb_input_port.sv
${KZ_ROOT}/formal/input_lane/kz_input_lane_checker.sv
${KZ_ROOT}/formal/input_lane/kz_input_lane_bind.sv
