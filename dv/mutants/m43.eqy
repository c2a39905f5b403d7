# Equivalence proof for planted fault m43
#
# The fault sets a constant in the sink of the ingress parser's unread bits.
# Nothing reads the sink, so both sides are compared after opt_clean -purge.
# Run from a mutant copy, where gold/ holds the original file.

[gold]
read_verilog -sv -I rtl/include rtl/common/sk_fifo.v gold/sk_frm_parse.v
chparam -set DIRECTION 1 sk_frm_parse
prep -flatten -top sk_frm_parse
memory_map
opt_clean -purge

[gate]
read_verilog -sv -I rtl/include rtl/common/sk_fifo.v rtl/frm/sk_frm_parse.v
chparam -set DIRECTION 1 sk_frm_parse
prep -flatten -top sk_frm_parse
memory_map
opt_clean -purge

[strategy sat]
use sat
depth 5
