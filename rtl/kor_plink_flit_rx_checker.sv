// Verdict and event assertions for the flit receiver

module kor_plink_flit_rx_checker (
    input logic clk,
    input logic rst_n,
    input logic flit_valid,
    input logic fec_ok,
    input logic rx_flit_mode,
    input logic flush,
    input logic rxhdr_valid,
    input logic accepted,
    input logic fec_ok_q,
    input logic credit_valid,
    input logic flit_done,
    input logic rx_accepted,
    input logic ev_flit,
    input logic ev_crc_reject,
    input logic ev_fec_reject
);

  logic taken;

  assign taken = flit_valid && rx_flit_mode && !flush;

  // One verdict a flit
  verdict_follows_flit :
  assert property (@(posedge clk) disable iff (!rst_n) taken |=> rxhdr_valid)
  else $error("received flit without a verdict");

  verdict_needs_flit :
  assert property (@(posedge clk) disable iff (!rst_n) rxhdr_valid |-> $past(taken))
  else $error("verdict without a received flit");

  verdict_single :
  assert property (@(posedge clk) disable iff (!rst_n) rxhdr_valid && !$past(
      rxhdr_valid
  ) |=> !rxhdr_valid || $past(
      taken
  ))
  else $error("verdict repeated");

  // Acceptance
  accepted_needs_fec :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> $past(fec_ok))
  else $error("flit accepted with an uncorrectable codeword");

  accepted_needs_fec_flat :
  assert property (@(posedge clk) !rst_n || !accepted || (rxhdr_valid && fec_ok_q))
  else $error("accepted outside a verdict or without fec_ok");

  // Copies on the other interfaces
  copies_agree :
  assert property (@(posedge clk) !rst_n ||
      (credit_valid == accepted && flit_done == rxhdr_valid && rx_accepted == accepted))
  else $error("credit or link verdict differs from the decoded flit");

  // Every judged flit counts, and a rejected one names exactly one cause
  event_per_verdict :
  assert property (@(posedge clk) !rst_n || (ev_flit == rxhdr_valid && (rxhdr_valid ? $onehot(
      {accepted, ev_crc_reject, ev_fec_reject}
  ) : {ev_crc_reject, ev_fec_reject} == '0)))
  else $error("flit RX events disagree with the verdict");

  crc_reject_covered :
  cover property (@(posedge clk) disable iff (!rst_n) ev_crc_reject);

  fec_reject_covered :
  cover property (@(posedge clk) disable iff (!rst_n) ev_fec_reject);

  accepted_covered :
  cover property (@(posedge clk) disable iff (!rst_n) accepted);

endmodule

bind kor_plink_flit_rx kor_plink_flit_rx_checker u_flit_rx_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flit_valid   (flit.valid),
    .fec_ok       (flit.fec_ok),
    .rx_flit_mode (link.rx_flit_mode),
    .flush        (link.flush),
    .rxhdr_valid  (rxhdr.valid),
    .accepted     (rxhdr.accepted),
    .fec_ok_q     (fec_ok_q),
    .credit_valid (credit.rx_valid),
    .flit_done    (link.rx_flit_done),
    .rx_accepted  (link.rx_accepted),
    .ev_flit      (regs.rx_flit),
    .ev_crc_reject(regs.rx_crc_reject),
    .ev_fec_reject(regs.rx_fec_reject)
);
