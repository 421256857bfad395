// Unit allocation for one ingress port. A grant is given from registered state in the cycle
// of the request, and the port writes the unit in that cycle.

interface kor_tm_alloc_if;

  import kor_tm_pkg::*;

  logic  request;
  logic  grant;
  unit_t unit;

  modport ingress(output request, input grant, input unit);

  modport buf_mgr(input request, output grant, output unit);

endinterface
