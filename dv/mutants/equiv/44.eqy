[gold]
read_slang -DSYNTHESIS -I {gold}/rtl {gold}/rtl/nrx_pkg.sv {gold}/dv/macros/fakeregfile_128x64.sv {gold}/rtl/nrx_ram_1r1w.sv {gold}/rtl/nrx_mon_hist.sv {equiv}/44_hist_pars.sv --top nrx_mon_hist_pars --blackboxed-module fakeregfile_128x64
prep -top nrx_mon_hist_pars
async2sync

[gate]
read_slang -DSYNTHESIS -I {gate}/rtl {gate}/rtl/nrx_pkg.sv {gate}/dv/macros/fakeregfile_128x64.sv {gate}/rtl/nrx_ram_1r1w.sv {gate}/rtl/nrx_mon_hist.sv {equiv}/44_hist_pars.sv --top nrx_mon_hist_pars --blackboxed-module fakeregfile_128x64
prep -top nrx_mon_hist_pars
async2sync

[strategy sat]
use sat
depth 5
timeout 10

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 5
