# Equivalence proof for planted fault m17
#
# The fault changes the default of the output-beat multiplexer. The output
# data register loads that beat only when fire is set, and every branch that
# sets fire also assigns the beat, so the default never reaches the ports.
#
# The beat and fire are left unmatched, so each side's multiplexer sits in
# the same partition as the data register. Both copies start with every register at
# zero. Run from a mutant copy, where gold/ holds the original file.

[gold]
read_verilog -sv -I rtl/include gold/sk_frm_back_emit.v
prep -top sk_frm_back_emit
async2sync
setundef -init -zero

[gate]
read_verilog -sv -I rtl/include rtl/frm/sk_frm_back_emit.v
prep -top sk_frm_back_emit
async2sync
setundef -init -zero

[match *]
gold-nomatch beat_data
gate-nomatch beat_data
gold-nomatch fire
gate-nomatch fire

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
xprop off
