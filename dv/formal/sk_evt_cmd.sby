[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/include sk_ram_1r1w.v sk_fifo.v sk_evt.v sk_evt_cmd_fv.sv --top sk_evt_cmd_fv
prep -top sk_evt_cmd_fv
flatten
opt_clean
setundef -anyseq
async2sync
opt -fast

[files]
rtl/include/sk_defs.vh
rtl/include/sk_regs.vh
rtl/common/sk_ram_1r1w.v
rtl/common/sk_fifo.v
rtl/evt/sk_evt.v
dv/formal/sk_evt_cmd_fv.sv
