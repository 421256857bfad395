// Decoded flit from the flit receiver to both halves of the link retry unit

interface kor_plink_rxhdr_if;

  import kor_plink_pkg::*;

  // valid is high for one cycle for every flit received in flit mode. accepted is high when no
  // codeword was uncorrectable and the CRC-64 matched. header and payload are meaningful only
  // when accepted.
  logic                      valid;
  logic                      accepted;
  pl_header_t                header;
  logic [PlPayloadWidth-1:0] payload;

  modport flit(output valid, output accepted, output header, output payload);

  modport retry_rx(input valid, input accepted, input header, input payload);

  modport retry_tx(input valid, input accepted, input header);

endinterface
