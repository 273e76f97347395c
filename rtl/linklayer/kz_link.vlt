`verilator_config
// The link layer takes its flit, credit and APB types from the router package,
// whose other constants serve the router only.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/kz_pkg.sv"
