-F nrx_common.f
nrx_top_lr.sv
