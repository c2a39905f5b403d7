[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -I rtl/include sk_ram_sp.v sk_fifo.v sk_lkp.v sk_lkp_order_fv.sv --top sk_lkp_order_fv
prep -top sk_lkp_order_fv
flatten
cutpoint sk_lkp_order_fv/u_lkp.row_rdata sk_lkp_order_fv/u_lkp.read_valid
opt_clean
setundef -anyseq
memory_map
async2sync
opt -fast

[files]
rtl/include/sk_defs.vh
rtl/common/sk_ram_sp.v
rtl/common/sk_fifo.v
rtl/lkp/sk_lkp.v
dv/formal/sk_lkp_order_fv.sv
