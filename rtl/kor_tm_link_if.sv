// Unit records and finished cells from one ingress port to the queue manager

interface kor_tm_link_if;

  import kor_tm_pkg::*;

  // Unit written this cycle, with its owner
  logic       unit_valid;
  unit_t      unit;
  owner_t     unit_owner;
  unit_meta_t unit_meta;

  // The same unit linked into the previous unit of its cell, whose record takes its index
  // and meta
  logic       link_valid;
  unit_t      link_unit;

  // Finished cell, presented in the cycle after its last unit's write. A cell cut for length
  // goes to the discard list.
  logic       cell_valid;
  list_t      cell_list;
  unit_t      cell_first;
  unit_meta_t cell_first_meta;

  modport ingress(
      output unit_valid,
      output unit,
      output unit_owner,
      output unit_meta,
      output link_valid,
      output link_unit,
      output cell_valid,
      output cell_list,
      output cell_first,
      output cell_first_meta
  );

  modport qmgr(
      input unit_valid,
      input unit,
      input unit_owner,
      input unit_meta,
      input link_valid,
      input link_unit,
      input cell_valid,
      input cell_list,
      input cell_first,
      input cell_first_meta
  );

endinterface
