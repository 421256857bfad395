// A unit freed in this cycle, by the reader or by the discard walker, with its owner

interface kor_tm_free_if;

  import kor_tm_pkg::*;

  logic   valid;
  unit_t  unit;
  owner_t owner;

  modport source(output valid, output unit, output owner);

  modport sink(input valid, input unit, input owner);

endinterface
