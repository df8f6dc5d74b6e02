-F ${NRX_ROOT}/dv/units/cdr/files.f
${NRX_ROOT}/dv/units/cdr/tb_kick.sv
