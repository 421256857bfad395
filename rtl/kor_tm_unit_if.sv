// Units read for one egress port, from the read arbiter to the port's output FIFO

interface kor_tm_unit_if;

  import kor_tm_pkg::*;

  // A read for this port is issued in this cycle
  logic       grant;

  // Read data for this port arrive in this cycle
  logic       valid;
  unit_data_t data;
  unit_meta_t meta;
  prio_t      prio;

  // The port can take the data of a read granted in this cycle
  logic       room;

  modport arb(output grant, output valid, output data, output meta, output prio, input room);

  modport egress(input grant, input valid, input data, input meta, input prio, output room);

endinterface
