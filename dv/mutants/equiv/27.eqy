[gold]
read_slang -DSYNTHESIS -I {gold}/rtl {gold}/rtl/nrx_pkg.sv {gold}/rtl/nrx_regs.sv --top nrx_regs -G CFG=NRX_CFG_LL
prep -top nrx_regs
async2sync

[gate]
read_slang -DSYNTHESIS -I {gate}/rtl {gate}/rtl/nrx_pkg.sv {gate}/rtl/nrx_regs.sv --top nrx_regs -G CFG=NRX_CFG_LL
prep -top nrx_regs
async2sync

[strategy sat]
use sat
depth 5
timeout 10

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 5
