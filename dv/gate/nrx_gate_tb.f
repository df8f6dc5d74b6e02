+incdir+../tb
+incdir+../units/regs
../tb/nrx_tb_pkg.sv
../tb/nrx_tb.sv
../tb/nrx_tb_tops.sv
