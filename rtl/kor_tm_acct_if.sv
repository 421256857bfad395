// Buffer accounting and pause state for the register block and the pause outputs

interface kor_tm_acct_if;

  import kor_tm_pkg::*;

  unit_count_t              pg_used       [   NumPgs];
  unit_count_t              pg_headroom   [   NumPgs];
  unit_count_t              queue_used    [NumQueues];
  unit_count_t              shared_size;
  unit_count_t              shared_used;
  unit_count_t              headroom_used;
  logic        [NumPgs-1:0] xoff;
  unit_count_t              free_units;

  modport admit(
      output pg_used,
      output pg_headroom,
      output queue_used,
      output shared_size,
      output shared_used,
      output headroom_used,
      output xoff
  );

  modport buf_mgr(output free_units);

  modport regs(
      input pg_used,
      input pg_headroom,
      input queue_used,
      input shared_size,
      input shared_used,
      input headroom_used,
      input xoff,
      input free_units
  );

endinterface
