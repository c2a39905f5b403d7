`verilator_config

// The shared definitions serve every unit, so most are unused in any one module
lint_off -rule UNUSEDPARAM -file "*sk_defs.vh" -match "*"

// The testbench drives and samples in one process after the falling edge
lint_off -rule BLKSEQ -file "*tb_buf.sv"

// Class members are reported as unused even though the testbench reads them
lint_off -rule UNUSEDSIGNAL -file "*tb_buf.sv" -match "*not driven, nor used*"

// The packet class is local to the testbench module
lint_off -rule DECLFILENAME -file "*tb_buf.sv" -match "*CLASS name*"
