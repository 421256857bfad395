// Configuration from the register block to the units

interface kor_tm_cfg_if;

  import kor_tm_pkg::*;

  logic         [NumPorts-1:0] port_enable;
  cell_length_t                max_length;
  unit_count_t                 headroom_pool;
  unit_count_t                 reserve;
  pg_cfg_t                     pg            [   NumPgs];
  queue_cfg_t                  queue         [NumQueues];

  modport regs(
      output port_enable,
      output max_length,
      output headroom_pool,
      output reserve,
      output pg,
      output queue
  );

  modport unit(
      input port_enable,
      input max_length,
      input headroom_pool,
      input reserve,
      input pg,
      input queue
  );

endinterface
