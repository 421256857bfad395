`verilator_config

// The controls and counts of the testbench top are driven and read by the cocotb environment
lint_off -rule UNUSEDSIGNAL -file "*/kor_plink_tb_top.sv"

// The stream checker shared with the adapter's testbench counts a violation in the cycle
// it reports it
lint_off -rule BLKSEQ -file "*/kor_tb_axis_checker.sv"

// Its payload inputs are read only inside $stable() of its properties
lint_off -rule UNUSEDSIGNAL -file "*/kor_tb_axis_checker.sv"
