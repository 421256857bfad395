// Fresh header fields, sampled by the flit transmitter at every start

interface kor_plink_hdr_if;

  import kor_plink_pkg::*;

  // From the retry transmitter: the sequence number the next new DATA flit will take
  pl_seq_t next_seq;

  // From the retry receiver: ack (E - 1) and the two newest replay requests
  pl_seq_t ack;
  pl_req_t req_newest;
  pl_req_t req_older;

  // High in the cycle the flit transmitter samples the fields above
  logic    sampled;

  modport retry_tx(output next_seq);

  modport retry_rx(output ack, output req_newest, output req_older, input sampled);

  modport flit(
      input next_seq,
      input ack,
      input req_newest,
      input req_older,
      output sampled
  );

endinterface
