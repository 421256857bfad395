// Flit start checks of the training-set reader

module kor_ts_reader_checker
  import kor_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            reading,
    input logic            set_valid,
    input ts_state_e       set_state,
    input logic      [7:0] set_countdown,
    input logic      [3:0] set_index,
    input logic      [5:0] position,
    input logic            flit_start
);

  // Start named by the arming set
  // Only a COUNTDOWN set with a value of 1 to 7 arms, and any other good set disarms, so a
  // partner that leaves its countdown cannot leave a start behind.
  logic       armed_q;
  logic [3:0] start_index_q;
  logic       arming;
  logic       start_word;

  assign arming = set_valid && set_state == TsCountdown && set_countdown >= 8'd1 &&
      set_countdown <= 8'(TsCountdownSets - 1);
  assign start_word = position == {4'(start_index_q - 4'd1), 2'd3};

  always_ff @(posedge clk) begin
    if (!rst_n || !reading || (set_valid && set_state != TsCountdown)) begin
      armed_q <= 1'b0;
    end else if (arming && !armed_q) begin
      armed_q       <= 1'b1;
      start_index_q <= 4'(set_index + set_countdown[3:0] + 4'd1);
    end
  end

  start_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n) flit_start |-> armed_q && start_word);

  start_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading && armed_q && start_word |-> flit_start);

endmodule

bind kor_ts_reader kor_ts_reader_checker u_ts_reader_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .reading      (reading),
    .set_valid    (set_valid_q),
    .set_state    (partner_state_q),
    .set_countdown(partner_countdown_q),
    .set_index    (set_index_q),
    .position     (position),
    .flit_start   (flit_start)
);
