// Unit write from one ingress port into the data banks

interface kor_tm_write_if;

  import kor_tm_pkg::*;

  logic       valid;
  unit_t      unit;
  unit_data_t data;

  modport source(output valid, output unit, output data);

  modport sink(input valid, input unit, input data);

endinterface
