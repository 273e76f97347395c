`verilator_config
// The engine takes its stream, node and APB types from the router package,
// whose other constants serve the router only.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/kz_pkg.sv"
