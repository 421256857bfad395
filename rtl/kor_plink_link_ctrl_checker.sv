// Flit timing, flush and link state assertions for the link controller

module kor_plink_link_ctrl_checker
  import kor_plink_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           enable,
    input logic [                    1:0] word_pos,
    input logic                           tx_flit,
    input logic                           tx_tick,
    input logic                           tx_countdown,
    input logic                           rx_flit_mode,
    input logic                           link_ready,
    input logic                           flush,
    input logic                           countdown_start,
    input logic                           cold,
    input logic                           partner_cold,
    input logic                           beat_valid,
    input logic [                    1:0] beat_index,
    input logic [PlLanes*PlLaneWidth-1:0] phy_tx_data
);

  logic cold_countdown_q;

  always_ff @(posedge clk) begin
    if (!rst_n) cold_countdown_q <= 1'b0;
    else cold_countdown_q <= countdown_start && (cold || partner_cold);
  end

  // Link ready only with both directions in flit mode
  assert property (@(posedge clk) disable iff (!rst_n) link_ready |-> tx_flit && rx_flit_mode);
  assert property (@(posedge clk) !rst_n || !link_ready || (tx_flit && rx_flit_mode));

  // Ticks: only at the end of a set, never closer than four cycles, one every four in flit mode
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_tick |-> word_pos == 2'd3 && (tx_flit || tx_countdown));
  assert property (@(posedge clk) disable iff (!rst_n) tx_tick |=> !tx_tick [* 3]);
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_flit && tx_tick ##4 !tx_tick |=> !tx_flit || !enable);

  // Flush only at a countdown start while one side is cold
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> $past(
      countdown_start
  ) && $past(
      cold || partner_cold
  ));
  assert property (@(posedge clk) !rst_n || !flush || cold_countdown_q);

  // In flit mode the flit TX beats must be in step with the word counter
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_flit |-> beat_valid && beat_index == word_pos);

  // Nothing on the lanes while disabled
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> phy_tx_data == '0);

  cover property (@(posedge clk) disable iff (!rst_n) flush && !cold);
  cover property (@(posedge clk) disable iff (!rst_n) $fell(link_ready));

endmodule

bind kor_plink_link_ctrl kor_plink_link_ctrl_checker u_link_ctrl_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable         (enable_q),
    .word_pos       (cycle_q[1:0]),
    .tx_flit        (tx_flit),
    .tx_tick        (link.tx_tick),
    .tx_countdown   (state_q == CtrlCountdown),
    .rx_flit_mode   (link.rx_flit_mode),
    .link_ready     (link.link_ready),
    .flush          (link.flush),
    .countdown_start(countdown_start),
    .cold           (cold_q),
    .partner_cold   (train.partner_cold),
    .beat_valid     (beat.valid),
    .beat_index     (beat.index),
    .phy_tx_data    (phy_tx_data)
);
