// Choice of one egress scheduler, and the starts and unit charges of its port's reads

interface kor_tm_sched_if;

  import kor_tm_pkg::*;

  // Registered: the priority whose head cell the port starts next
  logic  choice_valid;
  prio_t choice_prio;

  // The port takes the chosen head cell in this cycle
  logic  start;

  // A unit of the port's current cell is read in this cycle
  logic  charge;
  fill_t charge_fill;
  logic  charge_last;

  modport sched(
      output choice_valid,
      output choice_prio,
      input start,
      input charge,
      input charge_fill,
      input charge_last
  );

  modport reader(
      input choice_valid,
      input choice_prio,
      output start,
      output charge,
      output charge_fill,
      output charge_last
  );

endinterface
