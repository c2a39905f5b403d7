[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang sk_buf_free.v sk_buf_free_fv.sv --top sk_buf_free_fv -G PAGES=16 -G PAGE_W=4
prep -top sk_buf_free_fv
async2sync
opt -fast

[files]
rtl/buf/sk_buf_free.v
dv/formal/sk_buf_free_fv.sv
