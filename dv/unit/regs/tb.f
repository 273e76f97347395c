// The testbench presets the counters with force, which Verilator counts as a second driver
-Wno-MULTIDRIVEN
${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/common/kz_fifo.sv
${KZ_ROOT}/rtl/regs/kz_counters.sv
${KZ_ROOT}/rtl/regs/kz_event_fifo.sv
${KZ_ROOT}/rtl/regs/kz_regs.sv
${KZ_ROOT}/dv/unit/regs/tb_regs.sv
