`verilator_config

// The package link takes only the slot, class and credit definitions of the adapter's package
lint_off -rule UNUSEDPARAM -file "*/kor_pkg.sv"

// The reused class arbiter sees the adapter's link and register interfaces, of which the
// package link drives only the link state, the flush, the weights and the bucket
lint_off -rule UNUSEDSIGNAL -file "*/kor_link_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/kor_reg_if.sv"

// Reserved bits are ignored by definition, the credit returns reach the arbiter through the
// credit interface, and the replay flag is for the far end's counters and logs only
lint_off -rule UNUSEDSIGNAL -file "*/kor_plink_rxhdr_if.sv" -match "*'header'*"
lint_off -rule UNUSEDSIGNAL -file "*/kor_plink_place_if.sv" -match "*'desc'*"

// The training-set check byte covers field bytes 0 to 3 only
lint_off -rule UNUSEDSIGNAL -file "*/kor_plink_pkg.sv" -match "*'fields'*"

// The flit TX latency is fixed by its pipeline, and only the checkers name it
lint_off -rule UNUSEDPARAM -file "*/kor_plink_pkg.sv" -match "*'PlTxFlitLatency'*"

// The window end of the lane statistics is read by the register checker only
lint_off -rule UNUSEDSIGNAL -file "*/kor_plink_apb_regs.sv" -match "*'window_end'*"
