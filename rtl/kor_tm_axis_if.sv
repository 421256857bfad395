// AXI4-Stream cell port of the traffic manager

interface kor_tm_axis_if;

  import kor_tm_pkg::*;

  logic [BeatWidth-1:0] tdata;
  logic [BeatBytes-1:0] tkeep;
  logic                 tlast;
  logic                 tdest;
  logic [PrioWidth-1:0] tuser;
  logic                 tvalid;
  logic                 tready;

  modport source(
      output tdata,
      output tkeep,
      output tlast,
      output tdest,
      output tuser,
      output tvalid,
      input tready
  );

  modport sink(
      input tdata,
      input tkeep,
      input tlast,
      input tdest,
      input tuser,
      input tvalid,
      output tready
  );

endinterface
