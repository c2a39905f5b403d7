`verilator_config

// Shared localparam files define more than any one module uses
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// The synchronizer output drives asynchronous reset pins by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/sk_rst_sync.v" -match "*"
