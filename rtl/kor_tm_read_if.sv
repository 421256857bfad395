// The one buffer read of a cycle. The address is registered by the reader before the cycle,
// and the data come back in the next cycle.

interface kor_tm_read_if;

  import kor_tm_pkg::*;

  logic       valid;
  unit_t      unit;
  unit_data_t data;

  modport reader(output valid, output unit, input data);

  modport buffer(input valid, input unit, output data);

  modport monitor(input valid, input unit);

endinterface
