[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl/include sk_ram_sp.v sk_bank_ram.v sk_bank_ram_fv.sv --top sk_bank_ram_fv
prep -top sk_bank_ram_fv
setundef -anyseq
memory_map
async2sync
opt -fast

[files]
rtl/common/sk_ram_sp.v
rtl/common/sk_bank_ram.v
dv/unit/common/formal/sk_bank_ram_fv.sv
