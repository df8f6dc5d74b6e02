+incdir+../../../rtl
+incdir+.
../../../rtl/nrx_pkg.sv
../../../rtl/nrx_preset_pkg.sv
../../../rtl/nrx_regs_pkg.sv
../../../rtl/nrx_rst_sync.sv
../../../rtl/nrx_regs_store.sv
../../../rtl/nrx_regs_read.sv
../../../rtl/nrx_regs.sv
nrx_regs_tb_pkg.sv
tb.sv
