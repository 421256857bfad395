// Per-flit results of the FEC decoder for the lane statistics

interface kor_plink_fec_stat_if;

  import kor_plink_pkg::*;

  // valid is high for one cycle a flit. corrected[l] is the number of bytes corrected on lane l
  // (0 to 8), uncorrectable the number of uncorrectable codewords (0 to 8).
  logic                   valid;
  logic [PlLanes-1:0][3:0] corrected;
  logic [3:0]             uncorrectable;

  modport dec(output valid, output corrected, output uncorrectable);

  modport regs(input valid, input corrected, input uncorrectable);

endinterface
