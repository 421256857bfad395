// Flit from the retry transmitter to the flit transmitter, one flit time at a time

interface kor_plink_txflit_if;

  import kor_pkg::*;
  import kor_plink_pkg::*;

  // start is high in the cycle of every TX flit tick in flit mode, NOPs included. The kind,
  // replay flag, sequence number and descriptors are valid in the cycle after start, and payload
  // word k (slot k, 64 bytes) in cycle start + 1 + k with word_valid high. A NOP sends no words.
  logic                                start;
  logic                                is_data;
  logic                                replay;
  pl_seq_t                             seq;
  pl_desc_t       [SlotsPerFlit-1:0]   desc;
  logic                                word_valid;
  logic           [1:0]                word_index;
  logic           [SlotWidth-1:0]      word;

  modport retry(
      output start,
      output is_data,
      output replay,
      output seq,
      output desc,
      output word_valid,
      output word_index,
      output word
  );

  modport flit(
      input start,
      input is_data,
      input replay,
      input seq,
      input desc,
      input word_valid,
      input word_index,
      input word
  );

endinterface
