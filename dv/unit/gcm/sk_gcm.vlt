`verilator_config

// Shared localparam headers are included whole by every module
lint_off -rule UNUSEDPARAM

// FIFO counts, input readies and popped valids are read by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/gcm/sk_gcm.v" -match "*'*_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gcm/sk_gcm.v" -match "*'*_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gcm/sk_gcm.v" -match "*'j0_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gcm/sk_gcm.v" -match "*'meta_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gcm/sk_gcm.v" -match "*'aes_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gcm/sk_gcm_xor.v" -match "*'entry_count'*"

// The testbench keeps its item class beside the module
lint_off -rule DECLFILENAME -file "*dv/unit/gcm/tb_gcm.sv"

// Class members written and read through handles are reported as unused
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/gcm/tb_gcm.sv"

// Checkers sample the asynchronous reset as a synchronous disable
lint_off -rule SYNCASYNCNET
