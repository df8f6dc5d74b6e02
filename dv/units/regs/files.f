+incdir+../../../rtl
+incdir+.
../../../rtl/nrx_pkg.sv
../../../rtl/nrx_rst_sync.sv
../../../rtl/nrx_regs.sv
nrx_regs_tb_pkg.sv
tb.sv
