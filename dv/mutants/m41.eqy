# Equivalence proof for planted fault m41
#
# The fault changes the header word that the release stage queues for a
# packet without a transport header. The emitter reads that word only in the
# IPv4 and IPv6 transport modes, so the ports never see it.
#
# The queue words and the emitter are left unmatched, and abc pdr finds the
# invariant that ties each queued header to its mode. Both copies start in the
# reset state, and registers without a reset start at zero in both.
# Run from a mutant copy, where gold/ holds the original file.

[gold]
read_verilog -sv -I rtl/include rtl/common/sk_fifo.v rtl/frm/sk_frm_back_disp.v rtl/frm/sk_frm_back_ing_emit.v gold/sk_frm_back_ing_rel.v
prep -flatten -top sk_frm_back_ing_rel
memory_map
opt_clean -purge
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
setundef -init -zero

[gate]
read_verilog -sv -I rtl/include rtl/common/sk_fifo.v rtl/frm/sk_frm_back_disp.v rtl/frm/sk_frm_back_ing_emit.v rtl/frm/sk_frm_back_ing_rel.v
prep -flatten -top sk_frm_back_ing_rel
memory_map
opt_clean -purge
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
setundef -init -zero

[match *]
gold-nomatch /u_emit\..*/
gold-nomatch /u_emit_fifo\.(mem.*|in_data|out_data)/
gold-nomatch emit_head
gold-nomatch emit_in

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
xprop off
pin sk_frm_back_ing_rel.body_pop
pin sk_frm_back_ing_rel.emit_pop
pin sk_frm_back_ing_rel.m_axis_pkt_tdata
pin sk_frm_back_ing_rel.m_axis_pkt_tkeep
pin sk_frm_back_ing_rel.m_axis_pkt_tlast
pin sk_frm_back_ing_rel.m_axis_pkt_tuser
pin sk_frm_back_ing_rel.m_axis_pkt_tvalid
