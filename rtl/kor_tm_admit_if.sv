// Admission between one ingress port and the accounting unit

interface kor_tm_admit_if;

  import kor_tm_pkg::*;

  // First beat of a cell accepted in this cycle
  logic                  request;
  logic                  request_dest;
  prio_t                 request_prio;

  // Verdict on that cell, in the cycle after the request
  logic                  decision_valid;
  logic                  decision_admit;

  // Priorities of this port whose PG may be charged a unit in this cycle, from registered
  // state only
  logic   [NumPrios-1:0] unit_allowed;

  // A unit charged to this port's PG in this cycle, in the cycle of its write
  logic                  charge;
  owner_t                charge_owner;

  modport ingress(
      output request,
      output request_dest,
      output request_prio,
      input decision_valid,
      input decision_admit,
      input unit_allowed,
      output charge,
      output charge_owner
  );

  modport admit(
      input request,
      input request_dest,
      input request_prio,
      output decision_valid,
      output decision_admit,
      output unit_allowed,
      input charge,
      input charge_owner
  );

endinterface
