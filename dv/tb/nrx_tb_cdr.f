nrx_tb_cdr_tops.sv
