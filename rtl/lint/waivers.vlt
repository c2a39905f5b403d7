`verilator_config

// Shared localparam files define more than any one module uses
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// The synchronizer output drives asynchronous reset pins by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/sk_rst_sync.v" -match "*"

// Register outputs used only by the ingress build or by later statistics
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sk_egress_top.v" -match "*evt_cmd_arg*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sk_egress_top.v" -match "*buf_free_pages*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sk_ingress_top.v" -match "*buf_free_pages*"

// evt_in_hold already folds these in, and the top keeps them for visibility
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sk_egress_top.v" -match "*evt_enable*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sk_egress_top.v" -match "*evt_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sk_ingress_top.v" -match "*evt_enable*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sk_ingress_top.v" -match "*evt_ready*"

// The egress front editor has no ingress behaviour; sk_frm_front_ing is the ingress one
lint_off -rule UNUSEDPARAM -file "*rtl/frm/sk_frm_front.v" -match "*DIRECTION*"

// FIFO counts, input readies and popped valids are read by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/gcm/sk_gcm.v" -match "*'*_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gcm/sk_gcm.v" -match "*'*_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gcm/sk_gcm.v" -match "*'j0_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gcm/sk_gcm.v" -match "*'meta_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gcm/sk_gcm.v" -match "*'aes_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gcm/sk_gcm_xor.v" -match "*'entry_count'*"
