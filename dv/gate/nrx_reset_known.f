+incdir+../tb
nrx_reset_known_tb.sv
