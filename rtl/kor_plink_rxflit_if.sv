// Corrected flit from the FEC decoder to the flit receiver

interface kor_plink_rxflit_if;

  import kor_plink_pkg::*;

  // valid is high for one cycle a flit. content holds content bytes 0 to 303 (header, payload,
  // CRC-64), byte b in bits [8b+7:8b], after correction. fec_ok is low if any codeword was
  // uncorrectable.
  logic                      valid;
  logic [PlContentWidth-1:0] content;
  logic                      fec_ok;

  modport dec(output valid, output content, output fec_ok);

  modport flit(input valid, input content, input fec_ok);

endinterface
