// Reader of the partner's training sets on one good RX lane.
// The aligned words of the selected lane are gathered into a set and checked like any share, and
// a set that fails moves the reader to the next good lane. The partner is ready after 4 good
// READY or COUNTDOWN sets in a row that echo our epoch and carry one epoch of its own. A
// countdown set that echoes our epoch names the set after which flit 0 starts, and any other
// good set read after it disarms the start.

module kor_ts_reader #(
    parameter int unsigned NumLanes = 18
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               reading,
    input  logic                               train_done,
    input  logic                [NumLanes-1:0] train_good,
    input  kor_pkg::lane_word_t [NumLanes-1:0] data,
    input  logic                [         5:0] position,
    input  logic                [         1:0] epoch,
    output logic                               partner_request,
    output logic                               partner_ready,
    output logic                               partner_cold,
    output logic                               partner_half,
    output kor_pkg::lane_mask_t                partner_mask,
    output logic                               partner_valid,
    output logic                [         1:0] partner_epoch,
    output logic                [         1:0] ready_epoch,
    output logic                               flit_start
);

  import kor_pkg::*;

  localparam int unsigned ReadySets = 4;

  // Selected lane and its words
  logic       [LaneIndexWidth-1:0] select_q;
  lane_word_t                      select_word_q;
  logic       [               5:0] select_position_q;
  lane_word_t [               2:0] capture_q;
  logic                            set_ok;
  logic                            set_valid_q;
  logic       [               3:0] set_index_q;
  ts_state_e                       partner_state_q;
  logic       [               7:0] partner_countdown_q;
  logic       [               1:0] partner_echo_q;
  logic       [               2:0] partner_ready_q;
  logic       [               1:0] ready_epoch_q;
  logic                            answers_us;
  logic       [      NumLanes-1:0] good_q;

  function automatic logic [LaneIndexWidth-1:0] next_good(input lane_mask_t good,
                                                          input logic [LaneIndexWidth-1:0] now);
    logic [LaneIndexWidth-1:0] pick;
    logic [(1<<LaneIndexWidth)-1:0] padded;
    pick   = now;
    padded = (1 << LaneIndexWidth)'(good);
    for (int step = NumLanes - 1; step >= 1; step--) begin
      logic [  LaneIndexWidth:0] wide;
      logic [LaneIndexWidth-1:0] lane;
      wide = {1'b0, now} + (LaneIndexWidth + 1)'(step);
      if (wide >= (LaneIndexWidth + 1)'(NumLanes)) wide = wide - (LaneIndexWidth + 1)'(NumLanes);
      lane = wide[LaneIndexWidth-1:0];
      if (padded[lane]) pick = lane;
    end
    return pick;
  endfunction

  // A ready or countdown set that answers our current training
  assign answers_us = (partner_state_q == TsReady || partner_state_q == TsCountdown) &&
      partner_echo_q == epoch;

  always_comb begin
    logic [ShareBytes*8-1:0] content;
    content = {select_word_q[31:0], capture_q[2], capture_q[1], capture_q[0]};
    set_ok  = capture_q[0][31:0] == TsMarker && crc8_share(content) == select_word_q[39:32];
  end

  lane_word_t select_word;

  always_comb begin
    select_word = '0;
    for (int p = 0; p < NumLanes; p++) begin
      if (select_q == LaneIndexWidth'(p)) select_word = data[p];
    end
  end

  always_ff @(posedge clk) begin
    select_word_q <= select_word;
    if (select_position_q[1:0] != 2'd3) capture_q[select_position_q[1:0]] <= select_word_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_q            <= '0;
      select_position_q   <= '0;
      set_valid_q         <= 1'b0;
      set_index_q         <= '0;
      partner_state_q     <= TsTrain;
      partner_cold        <= 1'b0;
      partner_half        <= 1'b0;
      partner_mask        <= '0;
      partner_countdown_q <= '0;
      partner_epoch       <= '0;
      partner_echo_q      <= '0;
      partner_ready_q     <= '0;
      ready_epoch_q       <= '0;
      good_q              <= '0;
    end else begin
      select_position_q <= position;
      set_valid_q <= 1'b0;
      if (train_done) begin
        good_q   <= train_good;
        select_q <= next_good(lane_mask_t'(train_good), LaneIndexWidth'(NumLanes - 1));
      end else if (reading && select_position_q[1:0] == 2'd3) begin
        if (set_ok) begin
          set_valid_q         <= 1'b1;
          set_index_q         <= select_position_q[5:2];
          partner_state_q     <= ts_state_e'(capture_q[1][10:8]);
          partner_cold        <= capture_q[1][11];
          partner_half        <= capture_q[1][12];
          partner_mask        <= capture_q[1][31:14];
          partner_countdown_q <= capture_q[1][39:32];
          partner_epoch       <= capture_q[2][1:0];
          partner_echo_q      <= capture_q[2][3:2];
        end else begin
          select_q <= next_good(lane_mask_t'(good_q), select_q);
        end
      end
      if (!reading) begin
        partner_ready_q <= '0;
      end else if (set_valid_q) begin
        ready_epoch_q <= partner_epoch;
        if (!answers_us) begin
          partner_ready_q <= '0;
        end else if (partner_ready_q == '0 || partner_epoch != ready_epoch_q) begin
          partner_ready_q <= 3'd1;
        end else if (partner_ready_q != 3'(ReadySets)) begin
          partner_ready_q <= partner_ready_q + 1'b1;
        end
      end
    end
  end

  // Flit start from the partner's countdown
  logic       start_armed_q;
  logic [3:0] start_index_q;

  assign flit_start = start_armed_q && reading && position == {start_index_q - 1'b1, 2'b11};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_armed_q <= 1'b0;
      start_index_q <= '0;
    end else if (!reading || (set_valid_q && partner_state_q != TsCountdown)) begin
      start_armed_q <= 1'b0;
    end else if (set_valid_q && !start_armed_q && partner_state_q == TsCountdown &&
                 partner_echo_q == epoch && partner_countdown_q != 8'd0 &&
                 partner_countdown_q < 8'(TsCountdownSets)) begin
      start_armed_q <= 1'b1;
      start_index_q <= set_index_q + partner_countdown_q[3:0] + 1'b1;
    end
  end

  assign partner_request = set_valid_q &&
      (partner_state_q == TsReady || partner_state_q == TsCountdown);
  assign partner_valid = set_valid_q;
  assign partner_ready = partner_ready_q == 3'(ReadySets);
  assign ready_epoch = ready_epoch_q;

endmodule
