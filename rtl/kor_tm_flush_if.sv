// Flush commands and their progress

interface kor_tm_flush_if;

  import kor_tm_pkg::*;

  // Register write of the flush command, one cycle per port
  logic        [NumPorts-1:0] start;

  // Flush in progress: the port's scheduler starts no cell
  logic        [NumPorts-1:0] busy;

  // Cells moved from one queue to the discard list in this cycle
  logic                       moved_valid;
  queue_t                     moved_queue;
  unit_count_t                moved_cells;

  // The discard list holds units not yet freed
  logic                       discard_busy;

  modport regs(
      output start,
      input busy,
      input moved_valid,
      input moved_queue,
      input moved_cells,
      input discard_busy
  );

  modport qmgr(
      input start,
      output busy,
      output moved_valid,
      output moved_queue,
      output moved_cells,
      output discard_busy
  );

  modport sched(input busy);

endinterface
