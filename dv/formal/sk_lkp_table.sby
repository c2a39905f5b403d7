[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
# Cut the table to 4 sets of 4 ways, because induction at 1,024 sets does not finish
exec -expect-return 0 -- sed -e s/SK_LKP_SETS.=.1024/SK_LKP_SETS=4/ -e s/SK_LKP_SET_W.=.10/SK_LKP_SET_W=2/ full/sk_defs.vh > sk_defs.vh
exec -expect-return 0 -- grep -q SK_LKP_SET_W=2 sk_defs.vh
read_slang sk_ram_sp.v sk_fifo.v sk_lkp.v sk_lkp_table_fv.sv --top sk_lkp_table_fv
prep -top sk_lkp_table_fv
flatten
opt_clean
setundef -anyseq
async2sync
opt -fast

[files]
full/sk_defs.vh rtl/include/sk_defs.vh
rtl/common/sk_ram_sp.v
rtl/common/sk_fifo.v
rtl/lkp/sk_lkp.v
dv/formal/sk_lkp_table_fv.sv
