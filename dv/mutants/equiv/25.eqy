[gold]
read_slang -DSYNTHESIS -I {gold}/rtl {gold}/rtl/nrx_pkg.sv {gold}/rtl/nrx_ffe_slot.sv --top nrx_ffe_slot -G CFG=NRX_CFG_LR
prep -top nrx_ffe_slot
async2sync

[gate]
read_slang -DSYNTHESIS -I {gate}/rtl {gate}/rtl/nrx_pkg.sv {gate}/rtl/nrx_ffe_slot.sv --top nrx_ffe_slot -G CFG=NRX_CFG_LR
prep -top nrx_ffe_slot
async2sync

[strategy sat]
use sat
depth 5
timeout 10

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 5
