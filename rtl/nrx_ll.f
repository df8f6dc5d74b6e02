-F nrx_common.f
nrx_top_ll.sv
