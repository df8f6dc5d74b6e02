`verilator_config

// The package holds the widths and every configuration of both builds, and
// each build or proof configuration reads only part of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/nrx_pkg.sv"
