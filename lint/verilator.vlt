`verilator_config

// The package holds the widths and every configuration of both builds, and
// each build or proof configuration reads only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/nrx_pkg.sv"

// Each configuration function reads only the fields of the struct it needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/nrx_pkg.sv" -match "*function variable*cfg*"

// Each preset lookup reads only the tap counts of the configuration struct.
lint_off -rule UNUSEDSIGNAL -file "*rtl/nrx_preset_pkg.sv" -match "*function variable*cfg*"

// The register decode reads only the build, tap and sub-ADC fields of the
// configuration struct.
lint_off -rule UNUSEDSIGNAL -file "*rtl/nrx_regs_pkg.sv" -match "*function variable*cfg*"

// The field name only clashes with a word of the generated model's language,
// and Verilator renames it there.
lint_off -rule SYMRSVDWORD -file "*rtl/nrx_pkg.sv" -match "*reference*"

// The synchronizer flops are cleared asynchronously and their last stage is
// the asynchronous reset of the lane, which is the purpose of the wrapper.
lint_off -rule SYNCASYNCNET -file "*rtl/nrx_rst_sync.sv"

// The datapath reset is a registered, clock-synchronous signal. Most units use
// it as their asynchronous reset, and the clock recovery also reads it as a
// hold condition for its accumulators, which stay on the port reset.
lint_off -rule SYNCASYNCNET -file "*rtl/nrx_top.sv" -match "*dp_rst_n*"

// The low-latency build has no MLSE, so its register bundle has no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/nrx_top.sv" -match "*'mlse_ctrl'*"

// The sequencer releases the gain group together with the others and does
// not read its software freeze bit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/nrx_seq.sv" -match "*adapt_freeze_i*"
