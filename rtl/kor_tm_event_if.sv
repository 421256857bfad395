// Cell events of one port for the counters: outcome at an ingress port, or a cell sent

interface kor_tm_event_if;

  import kor_tm_pkg::*;

  logic          valid;
  owner_t        owner;
  cell_length_t  bytes;
  cell_outcome_e outcome;

  // A lossless cell starts waiting for headroom in this cycle
  logic          exhaust;

  modport source(output valid, output owner, output bytes, output outcome, output exhaust);

  modport regs(input valid, input owner, input bytes, input outcome, input exhaust);

endinterface
