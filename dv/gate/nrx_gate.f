-F nrx_cells.f
-F ../macros/nrx_macros.f
../../rtl/nrx_pkg.sv
../../rtl/nrx_preset_pkg.sv
${NRX_GATE_NETLIST}
nrx_gate_top.sv
