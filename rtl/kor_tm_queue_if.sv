// Queue state from the queue manager to the schedulers and the reader, and cell starts back

interface kor_tm_queue_if;

  import kor_tm_pkg::*;

  // Registered state of the 16 queues
  logic        [NumQueues-1:0] ready;
  logic        [NumQueues-1:0] more;
  unit_t                       head        [NumQueues];
  unit_meta_t                  head_meta   [NumQueues];
  unit_count_t                 cells       [NumQueues];

  // The reader takes the head cell of this queue in this cycle
  logic                        start;
  queue_t                      start_queue;

  modport qmgr(
      output ready,
      output more,
      output head,
      output head_meta,
      output cells,
      input start,
      input start_queue
  );

  modport sched(input ready, input more, input start, input start_queue);

  modport reader(input ready, input head, input head_meta, output start, output start_queue);

  modport regs(input cells);

endinterface
