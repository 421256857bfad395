// Record lookup of the unit that the reader reads in this cycle

interface kor_tm_lookup_if;

  import kor_tm_pkg::*;

  unit_t      unit;
  unit_t      next;
  unit_meta_t next_meta;
  owner_t     owner;

  modport reader(output unit, input next, input next_meta, input owner);

  modport records(input unit, output next, output next_meta, output owner);

endinterface
