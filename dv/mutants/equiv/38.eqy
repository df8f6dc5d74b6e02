[gold]
read_slang -DSYNTHESIS -I {gold}/rtl {gold}/rtl/nrx_pkg.sv {gold}/rtl/nrx_preset_pkg.sv {gold}/rtl/nrx_adapt_error.sv {gold}/rtl/nrx_adapt_settle.sv {gold}/rtl/nrx_adapt.sv {equiv}/adapt_top.sv --top nrx_adapt_proof_top -G CFG=NRX_CFG_LR_P8
prep -top nrx_adapt_proof_top
async2sync

[gate]
read_slang -DSYNTHESIS -I {gate}/rtl {gate}/rtl/nrx_pkg.sv {gate}/rtl/nrx_preset_pkg.sv {gate}/rtl/nrx_adapt_error.sv {gate}/rtl/nrx_adapt_settle.sv {gate}/rtl/nrx_adapt.sv {equiv}/adapt_top.sv --top nrx_adapt_proof_top -G CFG=NRX_CFG_LR_P8
prep -top nrx_adapt_proof_top
async2sync

# Only the ports and the registers are matched, so the engine is cut into
# partitions at its registers alone (556 at NRX_CFG_LR_P8). Matching every
# named net gives 3,166 partitions, with one proof process each.
[match *]
nodefault
gold-match /[^.]+/
gold-match /.*_q/

[strategy sat]
use sat
depth 5
timeout 10

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 5
