// One 640-bit beat a cycle: flit TX to the lane TX, and deskew to the FEC decoder

interface kor_plink_beat_if;

  import kor_plink_pkg::*;

  // Lane l of the beat in data[l]. index counts the beats of a flit, 0 to 3, and in flit mode
  // valid is high in every cycle.
  logic           valid;
  logic     [1:0] index;
  pl_beat_t       data;

  modport source(output valid, output index, output data);

  modport sink(input valid, input index, input data);

endinterface
