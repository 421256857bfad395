// Flit receiver. A corrected flit from the FEC decoder is checked against its CRC-64 in the
// cycle it arrives, and the verdict, the header and the payload are registered together, so
// the retry units see every flit one cycle later. A flit is accepted only when the decoder
// found every codeword correctable and the CRC matched.

module kor_plink_flit_rx
  import kor_pkg::*;
  import kor_plink_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          kor_plink_rxflit_if.flit  flit,
          kor_plink_rxhdr_if.flit   rxhdr,
          kor_credit_if.unpack      credit,
          kor_plink_link_if.flit_rx link,
          kor_plink_reg_if.flit_rx  regs
);

  localparam int unsigned CheckedWidth = PlCrcOffset * 8;
  localparam int unsigned CrcWidth = PlCrcBytes * 8;

  logic                            arrive;
  logic       [              63:0] crc_raw;
  logic                            crc_match;

  logic                            valid_q;
  logic                            fec_ok_q;
  logic                            crc_ok_q;
  logic                            accepted;
  pl_header_t                      header_q;
  logic       [PlPayloadWidth-1:0] payload_q;

  assign arrive = flit.valid && link.rx_flit_mode && !link.flush;

  // CRC-64 of header and payload against the received one
  kor_plink_crc64 #(
      .DataBytes(PlCrcOffset)
  ) u_crc (
      .state('1),
      .data (flit.content[CheckedWidth-1:0]),
      .next (crc_raw)
  );

  assign crc_match = (~crc_raw == flit.content[CheckedWidth+:CrcWidth]);

  // Verdict register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= 1'b0;
      fec_ok_q <= 1'b0;
      crc_ok_q <= 1'b0;
    end else begin
      valid_q <= arrive;
      if (arrive) begin
        fec_ok_q <= flit.fec_ok;
        crc_ok_q <= crc_match;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arrive) begin
      header_q  <= flit.content[PlHeaderWidth-1:0];
      payload_q <= flit.content[PlPayloadOffset*8+:PlPayloadWidth];
    end
  end

  assign accepted = valid_q && fec_ok_q && crc_ok_q;

  // Decoded flit
  assign rxhdr.valid = valid_q;
  assign rxhdr.accepted = accepted;
  assign rxhdr.header = header_q;
  assign rxhdr.payload = payload_q;

  assign link.rx_flit_done = valid_q;
  assign link.rx_accepted = accepted;

  assign credit.rx_valid = accepted;
  assign credit.rx_count = header_q.credits;

  // Events
  assign regs.rx_flit = valid_q;
  assign regs.rx_crc_reject = valid_q && fec_ok_q && !crc_ok_q;
  assign regs.rx_fec_reject = valid_q && !fec_ok_q;

endmodule
