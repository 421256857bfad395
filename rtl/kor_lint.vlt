`verilator_config

// APB write data above bit 23 feeds no register field in any build
lint_off -rule UNUSEDSIGNAL -file "*/kor_apb_regs.sv" -match "*'pwdata'*"

// Only the low 16 bits of the TX flit counter travel in the header
lint_off -rule UNUSEDSIGNAL -file "*/kor_link_if.sv" -match "*'tx_flit_count'*"

// Reserved fields of a received sideband message are ignored by definition
lint_off -rule UNUSEDSIGNAL -file "*/kor_link_if.sv" -match "*'rx_sideband'*"

// The per-share check results are read by the lane monitor checker only, because the
// controller takes its training verdicts from the deskew stage
lint_off -rule UNUSEDSIGNAL -file "*/kor_monitor_if.sv" -match "*'share_*'*"

// Flit sizes and the record length name the format for readers and checkers, and the
// logic works from the derived offsets
lint_off -rule UNUSEDPARAM -file "*/kor_pkg.sv" -match "*'FlitBytes'*"
lint_off -rule UNUSEDPARAM -file "*/kor_pkg.sv" -match "*'ContentBytes'*"
lint_off -rule UNUSEDPARAM -file "*/kor_pkg.sv" -match "*'RecordBytes'*"

// The sideband checker reads the repair state only in the build without spares
lint_off -rule UNUSEDSIGNAL -file "*/kor_sideband_checker.sv" -match "*'repair_started'*"

// APB write data above bit 15 feeds no register field of the traffic manager
lint_off -rule UNUSEDSIGNAL -file "*/kor_tm_apb_regs.sv" -match "*'pwdata'*"

// Each field helper of the traffic manager's package reads only the bits of its own field
lint_off -rule UNUSEDSIGNAL -file "*/kor_tm_pkg.sv" -match "*'unit'*"
lint_off -rule UNUSEDSIGNAL -file "*/kor_tm_pkg.sv" -match "*'owner'*"

// Queue is the traffic manager's own term for a list of cells, and the C++ that Verilator
// writes renames the symbol where it clashes
lint_off -rule SYMRSVDWORD -file "*/kor_tm_*.sv" -match "*'queue'*"
