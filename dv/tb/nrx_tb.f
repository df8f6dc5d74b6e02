+incdir+.
+incdir+../units/regs
-F ../macros/nrx_macros.f
nrx_tb_pkg.sv
nrx_tb.sv
nrx_tb_tops.sv
../formal/latency/nrx_latency_check.sv
../formal/latency/nrx_latency_bind.sv
../formal/seq_progress/nrx_seq_progress_check.sv
../formal/seq_progress/nrx_seq_progress_bind.sv
