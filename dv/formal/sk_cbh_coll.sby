[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
# Cut the collector to 4 descriptor slots and a 4-beat output queue so that induction finishes quickly
exec -expect-return 0 -- sed -e s/SK_CBH_DESC_DEPTH.=.32/SK_CBH_DESC_DEPTH=4/ -e s/SK_CBH_DESC_CNT_W.=.6/SK_CBH_DESC_CNT_W=3/ -e s/SK_CBH_OUT_DEPTH.=.8/SK_CBH_OUT_DEPTH=4/ -e s/SK_CBH_OUT_CNT_W.=.4/SK_CBH_OUT_CNT_W=3/ full/sk_cbh_defs.vh > sk_cbh_defs.vh
exec -expect-return 0 -expect-stdout ^4$ -- grep -c -e DEPTH=4 -e CNT_W=3 sk_cbh_defs.vh
read_slang sk_ram_1r1w.v sk_fifo.v sk_cbh_coll.v sk_cbh_coll_fv.sv --top sk_cbh_coll_fv
prep -top sk_cbh_coll_fv
flatten
opt_clean
setundef -anyseq
async2sync
opt -fast

[files]
sk_defs.vh rtl/include/sk_defs.vh
full/sk_cbh_defs.vh rtl/include/sk_cbh_defs.vh
rtl/common/sk_ram_1r1w.v
rtl/common/sk_fifo.v
rtl/cbh/sk_cbh_coll.v
dv/formal/sk_cbh_coll_fv.sv
