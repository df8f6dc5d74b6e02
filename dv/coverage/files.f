nrx_cover.sv
