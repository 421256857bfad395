// Slot placement from the retry receiver to the RX class buffers

interface kor_plink_place_if;

  import kor_pkg::*;
  import kor_plink_pkg::*;

  // At most one slot a cycle, no backpressure: credits guarantee that the entry is free.
  logic                 valid;
  logic [SlotWidth-1:0] data;
  pl_desc_t             desc;

  modport retry_rx(output valid, output data, output desc);

  modport rxbuf(input valid, input data, input desc);

endinterface
