// Ready count and flit start checks of the training-set reader

module kor_ts_reader_checker
  import kor_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            reading,
    input logic      [1:0] epoch,
    input logic            set_valid,
    input ts_state_e       set_state,
    input logic      [7:0] set_countdown,
    input logic      [3:0] set_index,
    input logic      [1:0] set_epoch,
    input logic      [1:0] set_echo,
    input logic      [5:0] position,
    input logic            partner_ready,
    input logic      [1:0] ready_epoch,
    input logic            armed,
    input logic            flit_start
);

  localparam int unsigned ReadySets = 4;

  // Last good sets since reading began
  // The partner is ready when the last 4 all answer our epoch and carry one epoch of its own.
  logic [ReadySets-1:0]      seen_q;
  logic [ReadySets-1:0]      answer_q;
  logic [ReadySets-1:0][1:0] seen_epoch_q;
  logic                      ready_expected;

  always_ff @(posedge clk) begin
    if (!rst_n || !reading) begin
      seen_q       <= '0;
      answer_q     <= '0;
      seen_epoch_q <= '0;
    end else if (set_valid) begin
      seen_q <= {seen_q[ReadySets-2:0], 1'b1};
      answer_q <= {
        answer_q[ReadySets-2:0],
        (set_state == TsReady || set_state == TsCountdown) && set_echo == epoch
      };
      seen_epoch_q <= {seen_epoch_q[ReadySets-2:0], set_epoch};
    end
  end

  always_comb begin
    ready_expected = &seen_q && &answer_q;
    for (int s = 1; s < ReadySets; s++) begin
      if (seen_epoch_q[s] != seen_epoch_q[0]) ready_expected = 1'b0;
    end
  end

  ready_after_answers :
  assert property (@(posedge clk) disable iff (!rst_n) partner_ready == ready_expected);

  ready_epoch_of_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      partner_ready |-> ready_epoch == seen_epoch_q[0]);

  // Start named by the arming set
  // Only a COUNTDOWN set with a value of 1 to 7 that echoes our epoch arms, and any other good
  // set but a COUNTDOWN one disarms, so a partner that leaves its countdown cannot leave a start
  // behind and a countdown that answers an earlier training never starts flit mode.
  logic       armed_q;
  logic [3:0] start_index_q;
  logic       arming;
  logic       stale_countdown;
  logic       start_word;

  assign arming = set_valid && set_state == TsCountdown && set_echo == epoch &&
      set_countdown >= 8'd1 && set_countdown <= 8'(TsCountdownSets - 1);
  assign stale_countdown = set_valid && set_state == TsCountdown && set_echo != epoch;
  assign start_word = position == {4'(start_index_q - 4'd1), 2'd3};

  always_ff @(posedge clk) begin
    if (!rst_n || !reading || (set_valid && set_state != TsCountdown)) begin
      armed_q <= 1'b0;
    end else if (arming && !armed_q) begin
      armed_q       <= 1'b1;
      start_index_q <= 4'(set_index + set_countdown[3:0] + 4'd1);
    end
  end

  no_arm_on_stale_countdown :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading && stale_countdown && !armed |=> !armed);

  armed_as_named :
  assert property (@(posedge clk) disable iff (!rst_n) armed == armed_q);

  start_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n) flit_start |-> armed_q && start_word);

  start_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading && armed_q && start_word |-> flit_start);

  stale_countdown_read :
  cover property (@(posedge clk) disable iff (!rst_n) reading && stale_countdown);

endmodule

bind kor_ts_reader kor_ts_reader_checker u_ts_reader_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .reading      (reading),
    .epoch        (epoch),
    .set_valid    (set_valid_q),
    .set_state    (partner_state_q),
    .set_countdown(partner_countdown_q),
    .set_index    (set_index_q),
    .set_epoch    (partner_epoch),
    .set_echo     (partner_echo_q),
    .position     (position),
    .partner_ready(partner_ready),
    .ready_epoch  (ready_epoch),
    .armed        (start_armed_q),
    .flit_start   (flit_start)
);
