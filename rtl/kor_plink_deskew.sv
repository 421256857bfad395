// Receive lanes: training-set search, whole-word deskew, lane order and receive flit mode.
// Each lane runs through a short history line. During training we time-stamp the sets found on
// every lane, pick the latest lane as reference and delay the others so that the same set index
// lines up, then read the lane IDs for straight or reversed order. Once trained we read the
// partner's sets on the aligned lanes and enter flit mode on the word named by a countdown that
// answers our own training epoch.

module kor_plink_deskew
  import kor_plink_pkg::*;
#(
    parameter int unsigned DeskewMax = 8
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                     [PlLanes*PlLaneWidth-1:0] phy_rx_data,
    input logic                     [            PlLanes-1:0] phy_rx_lock,
          kor_plink_train_if.deskew                           train,
          kor_plink_beat_if.source                            beat
);

  // The finder reads four words of the line, so keep at least that many
  localparam int unsigned HistoryDepth = (DeskewMax > 3 ? DeskewMax : 3) + 1;
  localparam int unsigned PhaseWidth = $clog2(PlTsWords * PlTsIndexCount);
  localparam int unsigned SetsNeeded = 4;
  localparam int unsigned SearchCycles = 256;

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic [PlLaneWidth-1:0] word_t;

  typedef enum logic [2:0] {
    DeskewIdle,
    DeskewSearch,
    DeskewScan,
    DeskewDecide,
    DeskewTrained
  } deskew_state_e;

  deskew_state_e state_q;

  // A phase of 32 words or more would make the alignment ambiguous
  if (DeskewMax >= PlTsWords * PlTsIndexCount / 2) begin : g_deskew_max_check
    $error("DeskewMax must stay below half the training-set index period");
  end

  // History line
  word_t [PlLanes-1:0][HistoryDepth-1:0] history;
  logic  [PlLanes-1:0][HistoryDepth-1:0] lock_history;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PlLanes; p++) begin
      history[p][0] <= phy_rx_data[p*PlLaneWidth+:PlLaneWidth];
      for (int k = 1; k < HistoryDepth; k++) history[p][k] <= history[p][k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_history <= '0;
    end else begin
      for (int p = 0; p < PlLanes; p++) begin
        lock_history[p] <= {lock_history[p][HistoryDepth-2:0], phy_rx_lock[p]};
      end
    end
  end

  // Word stamp
  phase_t stamp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stamp_q <= '0;
    else stamp_q <= stamp_q + 1'b1;
  end

  // Set finder on the raw lanes
  logic          [PlLanes-1:0] raw_found;
  pl_ts_fields_t [PlLanes-1:0] raw_fields;

  for (genvar p = 0; p < PlLanes; p++) begin : g_raw
    kor_plink_ts_match u_match (
        .word0 (history[p][3]),
        .word1 (history[p][2]),
        .word2 (history[p][1]),
        .word3 (history[p][0]),
        .found (raw_found[p]),
        .fields(raw_fields[p])
    );
  end

  logic   [PlLanes-1:0]      seen_q;
  phase_t [PlLanes-1:0]      seen_phase_q;
  logic   [PlLanes-1:0][1:0] seen_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q       <= '0;
      seen_phase_q <= '0;
      seen_id_q    <= '0;
    end else begin
      for (int p = 0; p < PlLanes; p++) begin
        seen_q[p]       <= raw_found[p] && &lock_history[p][3:0];
        seen_phase_q[p] <= stamp_q - {raw_fields[p].index, 2'b00};
        seen_id_q[p]    <= raw_fields[p].lane_id;
      end
    end
  end

  // Per-lane tracking: SetsNeeded sets in a row with the same phase and lane ID
  phase_t [PlLanes-1:0]      phase_q;
  logic   [PlLanes-1:0][1:0] id_q;
  logic   [PlLanes-1:0][2:0] sets_q;
  logic   [PlLanes-1:0]      lane_found;

  always_comb begin
    for (int p = 0; p < PlLanes; p++) lane_found[p] = sets_q[p] == 3'(SetsNeeded);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
      id_q    <= '0;
      sets_q  <= '0;
    end else begin
      for (int p = 0; p < PlLanes; p++) begin
        if (state_q != DeskewSearch || !lock_history[p][0]) begin
          sets_q[p] <= '0;
        end else if (seen_q[p]) begin
          if (sets_q[p] != '0 && seen_phase_q[p] == phase_q[p] && seen_id_q[p] == id_q[p]) begin
            if (!lane_found[p]) sets_q[p] <= sets_q[p] + 1'b1;
          end else begin
            sets_q[p] <= 3'd1;
          end
          phase_q[p] <= seen_phase_q[p];
          id_q[p]    <= seen_id_q[p];
        end
      end
    end
  end

  // Search window
  logic [$clog2(SearchCycles)-1:0] window_q;

  always_ff @(posedge clk) begin
    if (!rst_n) window_q <= '0;
    else if (state_q == DeskewSearch) window_q <= window_q + 1'b1;
    else window_q <= '0;
  end

  // Scan: the lanes that fit within the skew limit behind each candidate reference
  logic [PlLanes-1:0][PlLanes-1:0] fits_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fits_q <= '0;
    end else if (state_q == DeskewScan) begin
      for (int c = 0; c < PlLanes; c++) begin
        for (int p = 0; p < PlLanes; p++) begin
          phase_t lag;
          lag = phase_q[c] - phase_q[p];
          fits_q[c][p] <= lane_found[c] && lane_found[p] && lag <= phase_t'(DeskewMax);
        end
      end
    end
  end

  // Decide: best reference, lane order and lanes at fault
  logic [        1:0] best;
  logic [PlLanes-1:0] best_fits;
  logic [PlLanes-1:0] straight;
  logic [PlLanes-1:0] crossed;
  logic [PlLanes-1:0] order_fail;
  logic               order_ok;
  logic               decide_pass;

  always_comb begin
    logic [2:0] count;
    logic [2:0] best_count;
    logic [2:0] straight_count;
    logic [2:0] crossed_count;
    best       = '0;
    best_count = '0;
    for (int c = 0; c < PlLanes; c++) begin
      count = '0;
      for (int p = 0; p < PlLanes; p++) count = count + 3'(fits_q[c][p]);
      if (count > best_count) begin
        best       = 2'(c);
        best_count = count;
      end
    end
    best_fits      = fits_q[best];
    straight_count = '0;
    crossed_count  = '0;
    for (int p = 0; p < PlLanes; p++) begin
      straight[p]    = !best_fits[p] || id_q[p] == 2'(p);
      crossed[p]     = !best_fits[p] || id_q[p] == 2'(PlLanes - 1 - p);
      straight_count = straight_count + 3'(straight[p]);
      crossed_count  = crossed_count + 3'(crossed[p]);
    end
    order_ok    = &straight || &crossed;
    order_fail  = order_ok ? '0 : straight_count >= crossed_count ? ~straight : ~crossed;
    decide_pass = &best_fits && order_ok;
  end

  // Training result
  phase_t [PlLanes-1:0] delay_q;
  logic                 reversed_q;
  logic   [PlLanes-1:0] lane_fail_q;
  logic                 done_q;
  logic                 pass_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_q     <= '0;
      reversed_q  <= 1'b0;
      lane_fail_q <= '0;
      done_q      <= 1'b0;
      pass_q      <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (state_q == DeskewDecide && train.run && !train.start) begin
        done_q      <= 1'b1;
        pass_q      <= decide_pass;
        reversed_q  <= !(&straight) && &crossed;
        lane_fail_q <= ~best_fits | order_fail;
        for (int p = 0; p < PlLanes; p++) begin
          phase_t lag;
          lag = phase_q[best] - phase_q[p];
          delay_q[p] <= decide_pass ? lag : '0;
        end
      end
    end
  end

  // Training sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= DeskewIdle;
    end else if (!train.run) begin
      state_q <= DeskewIdle;
    end else if (train.start) begin
      state_q <= DeskewSearch;
    end else begin
      unique case (state_q)
        DeskewSearch: begin
          if (&lane_found || &window_q) state_q <= DeskewScan;
        end
        DeskewScan: state_q <= DeskewDecide;
        DeskewDecide: state_q <= decide_pass ? DeskewTrained : DeskewIdle;
        default: ;
      endcase
    end
  end

  // Aligned lanes in the partner's TX order
  pl_beat_t               aligned_q;
  word_t    [PlLanes-1:0] delayed;

  always_comb begin
    for (int p = 0; p < PlLanes; p++) begin
      delayed[p] = '0;
      for (int k = 0; k < HistoryDepth; k++) begin
        if (delay_q[p] == phase_t'(k)) delayed[p] = history[p][k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < PlLanes; l++) aligned_q[l] <= delayed[reversed_q?PlLanes-1-l : l];
  end

  // Set reader on the aligned lanes
  pl_beat_t      [        2:0] window_words_q;
  logic          [PlLanes-1:0] aligned_found;
  pl_ts_fields_t [PlLanes-1:0] aligned_fields;
  logic                        aligned_same;
  logic                        aligned_set;

  always_ff @(posedge clk) begin
    window_words_q[0] <= aligned_q;
    window_words_q[1] <= window_words_q[0];
    window_words_q[2] <= window_words_q[1];
  end

  for (genvar l = 0; l < PlLanes; l++) begin : g_aligned
    kor_plink_ts_match u_match (
        .word0 (window_words_q[2][l]),
        .word1 (window_words_q[1][l]),
        .word2 (window_words_q[0][l]),
        .word3 (aligned_q[l]),
        .found (aligned_found[l]),
        .fields(aligned_fields[l])
    );
  end

  always_comb begin
    aligned_same = 1'b1;
    for (int l = 0; l < PlLanes; l++) begin
      if (aligned_fields[l].lane_id != 2'(l) ||
          aligned_fields[l].index != aligned_fields[0].index ||
          aligned_fields[l].state != aligned_fields[0].state ||
          aligned_fields[l].cold != aligned_fields[0].cold ||
          aligned_fields[l].epoch != aligned_fields[0].epoch ||
          aligned_fields[l].echo != aligned_fields[0].echo ||
          aligned_fields[l].countdown != aligned_fields[0].countdown) begin
        aligned_same = 1'b0;
      end
    end
    aligned_set = state_q == DeskewTrained && &aligned_found && aligned_same;
  end

  // Receive flit mode
  // The first valid countdown set that echoes our epoch fixes the start, because set k ends
  // 4k + 1 words before beat 0 of flit 0 reaches the aligned register. A countdown with another
  // echo answers one of our earlier trainings, and the partner will give it up once it reads our
  // new epoch, so we never arm on it. A training or ready set after the arming set means the
  // partner gave that countdown up, so we disarm and wait for the next one rather than enter
  // flit mode on its training sets and restart our own side.
  logic         flit_mode_q;
  logic   [1:0] index_q;
  logic         armed_q;
  phase_t       remaining_q;
  logic         countdown_seen;
  logic         countdown_dropped;

  assign countdown_seen = aligned_set && !flit_mode_q && !armed_q &&
      aligned_fields[0].state == PlTsCountdown && aligned_fields[0].echo == train.epoch;
  assign countdown_dropped = aligned_set && armed_q && aligned_fields[0].state != PlTsCountdown;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flit_mode_q <= 1'b0;
      index_q     <= '0;
      armed_q     <= 1'b0;
      remaining_q <= '0;
    end else if (!train.run || train.start || state_q != DeskewTrained) begin
      flit_mode_q <= 1'b0;
      index_q     <= '0;
      armed_q     <= 1'b0;
      remaining_q <= '0;
    end else begin
      index_q <= flit_mode_q ? index_q + 1'b1 : '0;
      if (countdown_dropped) begin
        armed_q     <= 1'b0;
        remaining_q <= '0;
      end else if (countdown_seen) begin
        if (aligned_fields[0].countdown == '0) begin
          flit_mode_q <= 1'b1;
        end else begin
          armed_q     <= 1'b1;
          remaining_q <= {aligned_fields[0].countdown, 2'b00} - 1'b1;
        end
      end else if (armed_q) begin
        if (remaining_q == '0) begin
          flit_mode_q <= 1'b1;
          armed_q     <= 1'b0;
        end else begin
          remaining_q <= remaining_q - 1'b1;
        end
      end
    end
  end

  assign beat.valid = flit_mode_q;
  assign beat.index = index_q;
  assign beat.data  = aligned_q;

  // Reports to the controller
  // In flit mode we take only sets whose marker word sits where beat 0 would be. Beat 0 of lane
  // 0 starts with the header's kind byte, which can never equal the marker.
  logic               partner_valid_q;
  logic               partner_cold_q;
  logic               sets_in_flit_q;
  logic               lock_lost_q;
  logic         [1:0] partner_epoch_q;
  logic         [1:0] partner_echo_q;

  pl_ts_state_e       partner_state_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partner_valid_q <= 1'b0;
      partner_state_q <= PlTsTrain;
      partner_cold_q  <= 1'b0;
      partner_epoch_q <= '0;
      partner_echo_q  <= '0;
      sets_in_flit_q  <= 1'b0;
      lock_lost_q     <= 1'b0;
    end else begin
      partner_valid_q <= aligned_set && !flit_mode_q;
      if (aligned_set && !flit_mode_q) begin
        partner_state_q <= aligned_fields[0].state;
        partner_cold_q  <= aligned_fields[0].cold;
        partner_epoch_q <= aligned_fields[0].epoch;
        partner_echo_q  <= aligned_fields[0].echo;
      end
      sets_in_flit_q <= aligned_set && flit_mode_q && index_q == 2'd3;
      lock_lost_q    <= state_q == DeskewTrained && !(&phy_rx_lock);
    end
  end

  assign train.done          = done_q;
  assign train.pass          = pass_q;
  assign train.trained       = state_q == DeskewTrained;
  assign train.reversed      = reversed_q;
  assign train.lane_fail     = lane_fail_q;
  assign train.partner_valid = partner_valid_q;
  assign train.partner_state = partner_state_q;
  assign train.partner_cold  = partner_cold_q;
  assign train.partner_epoch = partner_epoch_q;
  assign train.partner_echo  = partner_echo_q;
  assign train.flit_mode     = flit_mode_q;
  assign train.lock_lost     = lock_lost_q;
  assign train.sets_in_flit  = sets_in_flit_q;

endmodule
