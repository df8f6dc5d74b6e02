[gold]
read_slang -DSYNTHESIS -I {gold}/rtl {gold}/rtl/nrx_pkg.sv {gold}/rtl/nrx_adc_if.sv {equiv}/nrx_adc_if_equiv.sv --top nrx_adc_if_equiv -G CFG=NRX_CFG_LL_P4
prep -top nrx_adc_if_equiv
async2sync

[gate]
read_slang -DSYNTHESIS -I {gate}/rtl {gate}/rtl/nrx_pkg.sv {gate}/rtl/nrx_adc_if.sv {equiv}/nrx_adc_if_equiv.sv --top nrx_adc_if_equiv -G CFG=NRX_CFG_LL_P4
prep -top nrx_adc_if_equiv
async2sync

# The level sums differ by a constant, so they are left inside the direction partition
[match *]
gold-nomatch *level_*
gate-nomatch *level_*

[strategy sat]
use sat
depth 5
timeout 10

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 5
