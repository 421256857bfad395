// Link controller of the package link: TX lanes, link state, retrain and cold restart.
// A free-running word counter paces training sets and flits, one set or one flit every four
// cycles. Every entry to training starts a new epoch, and the sets carry our epoch and echo the
// partner's. Once our receiver is trained and two sets from the partner answer our epoch as
// ready, we count down eight sets and tick the flit TX so that beat 0 of flit 0 follows the
// last set word on the lanes. If the partner restarts during our countdown we go back to Ready.
// Retrain triggers restart training warm, protocol errors restart it cold with a flush.

module kor_plink_link_ctrl
  import kor_plink_pkg::*;
#(
    // The skew limit is applied by the deskew alone
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned DeskewMax = 8
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
           kor_plink_beat_if.sink                            beat,
    output logic                   [PlLanes*PlLaneWidth-1:0] phy_tx_data,
           kor_plink_train_if.ctrl                           train,
           kor_plink_link_if.ctrl                            link,
           kor_plink_reg_if.ctrl                             regs
);

  localparam int unsigned CountdownSets = 8;
  localparam int unsigned ReadySets = 2;
  localparam int unsigned RetryCycles = 2048;
  localparam int unsigned TrainTimeout = 4096;
  localparam int unsigned TimerWidth = $clog2(TrainTimeout);

  typedef enum logic [2:0] {
    CtrlDisabled,
    CtrlTrain,
    CtrlReady,
    CtrlCountdown,
    CtrlFlit,
    CtrlDown
  } ctrl_state_e;

  ctrl_state_e       state_q;
  ctrl_state_e       state_d;

  // Word counter
  logic        [5:0] cycle_q;
  logic              word_last;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle_q <= '0;
    else cycle_q <= cycle_q + 1'b1;
  end

  assign word_last = cycle_q[1:0] == 2'd3;

  logic enable_q;

  // Enable is taken at set boundaries so that a disable never cuts a flit
  always_ff @(posedge clk) begin
    if (!rst_n) enable_q <= 1'b0;
    else if (word_last) enable_q <= regs.enable;
  end

  logic tx_flit;
  logic link_ready;
  logic rx_up;
  logic rx_up_next;

  assign tx_flit    = state_q == CtrlFlit;
  assign rx_up      = state_q == CtrlReady || state_q == CtrlCountdown || state_q == CtrlFlit;
  assign rx_up_next = state_d == CtrlReady || state_d == CtrlCountdown || state_d == CtrlFlit;
  assign link_ready = tx_flit && train.flit_mode;

  // Consecutive rejected flits
  logic [15:0] rejects_q;
  logic        limit_hit;

  assign limit_hit = train.flit_mode && link.rx_flit_done && !link.rx_accepted &&
      regs.retrain_limit != '0 && rejects_q + 1'b1 >= regs.retrain_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rejects_q <= '0;
    end else if (!train.flit_mode || (link.rx_flit_done && link.rx_accepted)) begin
      rejects_q <= '0;
    end else if (link.rx_flit_done && rejects_q != '1) begin
      rejects_q <= rejects_q + 1'b1;
    end
  end

  // Restart requests, served at the next set boundary
  logic warm_trigger;
  logic cold_trigger;
  logic warm_pending_q;
  logic cold_pending_q;
  logic restart_now;

  assign warm_trigger = regs.retrain_cmd || limit_hit || (rx_up && train.lock_lost) ||
      (train.flit_mode && train.sets_in_flit);
  assign cold_trigger = link.tx_protocol_error || link.rx_protocol_error ||
      link.place_protocol_error || link.credit_protocol_error;
  assign restart_now = enable_q && word_last && state_q != CtrlDisabled &&
      (warm_pending_q || cold_pending_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warm_pending_q <= 1'b0;
      cold_pending_q <= 1'b0;
    end else if (!enable_q || state_q == CtrlDisabled || restart_now) begin
      warm_pending_q <= 1'b0;
      cold_pending_q <= 1'b0;
    end else begin
      if (warm_trigger) warm_pending_q <= 1'b1;
      if (cold_trigger) cold_pending_q <= 1'b1;
    end
  end

  // Training timeout and retry period
  // One timeout covers Ready, Countdown and Flit together, returns to Ready included, so that a
  // partner that keeps restarting during our countdown still sends us to Down.
  logic [TimerWidth-1:0] timer_q;
  logic                  timeout_now;
  logic                  retry_now;

  assign timeout_now = word_last && rx_up && !link_ready && timer_q == '1;
  assign retry_now   = word_last && state_q == CtrlDown && timer_q >= TimerWidth'(RetryCycles - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if ((state_q != state_d && !(rx_up && rx_up_next)) || state_q == CtrlTrain ||
                 link_ready) begin
      timer_q <= '0;
    end else if (timer_q != '1) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // Training epoch
  // The reset value makes the first training after reset epoch 0
  logic       begin_train;
  logic [1:0] epoch_q;

  assign begin_train = enable_q && word_last &&
      (state_q == CtrlDisabled || restart_now || retry_now);

  always_ff @(posedge clk) begin
    if (!rst_n) epoch_q <= '1;
    else if (begin_train) epoch_q <= epoch_q + 1'b1;
  end

  // Partner's readiness from its sets
  // Only ready and countdown sets that echo our epoch count, and two in a row must come from
  // the same partner epoch.
  logic [1:0] partner_ready_q;
  logic [1:0] ready_epoch_q;
  logic       partner_ready;
  logic       partner_answers;

  assign partner_ready   = partner_ready_q == 2'(ReadySets);
  assign partner_answers = train.partner_state != PlTsTrain && train.partner_echo == epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partner_ready_q <= '0;
      ready_epoch_q   <= '0;
    end else if (!train.trained || train.start) begin
      partner_ready_q <= '0;
    end else if (train.partner_valid) begin
      ready_epoch_q <= train.partner_epoch;
      if (!partner_answers) begin
        partner_ready_q <= '0;
      end else if (partner_ready_q == '0 || train.partner_epoch != ready_epoch_q) begin
        partner_ready_q <= 2'd1;
      end else if (!partner_ready) begin
        partner_ready_q <= partner_ready_q + 1'b1;
      end
    end
  end

  // Partner restart during our countdown
  // A set with another epoch than the one our countdown answers means that the partner has
  // restarted and will not use our countdown. Unless our receiver is already in flit mode, we
  // go back to Ready with the receiver still trained, so that the partner gets ready sets to
  // count.
  logic [1:0] ts_echo_q;
  logic       resume_state;
  logic       resume_pending_q;
  logic       resume_now;

  assign resume_state = state_q == CtrlCountdown || (state_q == CtrlFlit && !train.flit_mode);
  assign resume_now = word_last && resume_pending_q && resume_state && !restart_now && !timeout_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resume_pending_q <= 1'b0;
    end else if (!resume_state || resume_now) begin
      resume_pending_q <= 1'b0;
    end else if (train.partner_valid && train.partner_epoch != ts_echo_q) begin
      resume_pending_q <= 1'b1;
    end
  end

  // Link state
  pl_ts_state_e       ts_state_q;
  logic               ts_cold_q;
  logic         [3:0] ts_countdown_q;
  logic               countdown_start;
  logic               train_fail;

  assign countdown_start = word_last && state_q == CtrlReady && !restart_now && !timeout_now &&
      partner_ready;
  assign train_fail = (state_q == CtrlTrain && train.done && !train.pass && !restart_now) ||
      timeout_now;

  always_comb begin
    state_d = state_q;
    if (!enable_q) begin
      state_d = CtrlDisabled;
    end else if (begin_train) begin
      state_d = CtrlTrain;
    end else if (train_fail) begin
      state_d = CtrlDown;
    end else if (resume_now) begin
      state_d = CtrlReady;
    end else begin
      unique case (state_q)
        CtrlTrain: begin
          if (train.done && train.pass) state_d = CtrlReady;
        end
        CtrlReady: begin
          if (!train.trained) state_d = CtrlDown;
          else if (countdown_start) state_d = CtrlCountdown;
        end
        CtrlCountdown: begin
          if (word_last && ts_countdown_q == '0) state_d = CtrlFlit;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) state_q <= CtrlDisabled;
    else state_q <= state_d;
  end

  // Flit 0 is ticked while the set with countdown 1 ends, so that its beat 0 reaches the output
  // register in the word after the last set
  logic tx_tick;

  // No tick either at the boundary where a disable is taken, so that a disable loses the same
  // single flit as a restart.
  assign tx_tick = word_last && !restart_now && !timeout_now && !resume_now && enable_q &&
      regs.enable &&
      (state_q == CtrlFlit || (state_q == CtrlCountdown && ts_countdown_q <= 4'd1));

  // Cold restart and flush
  logic cold_q;
  logic flushed_q;
  logic flush_q;
  logic retrain_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cold_q    <= 1'b1;
      flushed_q <= 1'b0;
      flush_q   <= 1'b0;
      retrain_q <= 1'b0;
    end else begin
      if (restart_now && cold_pending_q) cold_q <= 1'b1;
      else if (link_ready) cold_q <= 1'b0;
      flush_q <= countdown_start && (cold_q || train.partner_cold);
      if (flush_q) flushed_q <= 1'b1;
      retrain_q <= (restart_now && !cold_pending_q && !cold_q) ||
          (state_q == CtrlDisabled && begin_train && !cold_q);
    end
  end

  // Set fields, loaded at the end of every set for the next one
  // The echo is frozen from the countdown start until we leave Flit, because the countdown must
  // keep naming the partner training it answers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ts_state_q     <= PlTsTrain;
      ts_cold_q      <= 1'b1;
      ts_countdown_q <= '0;
      ts_echo_q      <= '0;
    end else if (word_last) begin
      ts_cold_q <= cold_q || (restart_now && cold_pending_q);
      unique case (state_d)
        CtrlReady: begin
          ts_state_q     <= PlTsReady;
          ts_countdown_q <= '0;
          ts_echo_q      <= train.partner_epoch;
        end
        CtrlCountdown: begin
          ts_state_q     <= PlTsCountdown;
          ts_countdown_q <= countdown_start ? 4'(CountdownSets - 1) : ts_countdown_q - 1'b1;
          if (countdown_start) ts_echo_q <= ready_epoch_q;
        end
        CtrlFlit: begin
          ts_state_q     <= PlTsTrain;
          ts_countdown_q <= '0;
        end
        default: begin
          ts_state_q     <= PlTsTrain;
          ts_countdown_q <= '0;
          ts_echo_q      <= train.partner_epoch;
        end
      endcase
    end
  end

  // TX lanes
  // A flit beat out of step with the word counter would shift the partner's flit boundary, so
  // we send zeros in its place and let the partner reject that flit.
  logic [PlLanes*PlLaneWidth-1:0] tx_words;
  logic                           beat_ok;

  assign beat_ok = beat.valid && beat.index == cycle_q[1:0];

  always_comb begin
    for (int p = 0; p < PlLanes; p++) begin
      pl_ts_fields_t fields;
      fields           = '0;
      fields.index     = cycle_q[5:2];
      fields.epoch     = epoch_q;
      fields.echo      = ts_echo_q;
      fields.lane_id   = 2'(p);
      fields.state     = ts_state_q;
      fields.cold      = ts_cold_q;
      fields.countdown = ts_countdown_q;
      fields.check     = ts_check(fields);
      unique case (cycle_q[1:0])
        2'd0: tx_words[p*PlLaneWidth+:PlLaneWidth] = PlTsMarker;
        2'd2: tx_words[p*PlLaneWidth+:PlLaneWidth] = ~PlTsMarker;
        default: tx_words[p*PlLaneWidth+:PlLaneWidth] = fields;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable_q) phy_tx_data <= '0;
    else if (tx_flit) phy_tx_data <= beat_ok ? beat.data : '0;
    else phy_tx_data <= tx_words;
  end

  // Events and status
  logic link_ready_q;
  logic ev_link_up_q;
  logic ev_link_down_q;
  logic ev_cold_q;
  logic ev_train_fail_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_ready_q    <= 1'b0;
      ev_link_up_q    <= 1'b0;
      ev_link_down_q  <= 1'b0;
      ev_cold_q       <= 1'b0;
      ev_train_fail_q <= 1'b0;
    end else begin
      link_ready_q    <= link_ready;
      ev_link_up_q    <= link_ready && !link_ready_q;
      ev_link_down_q  <= !link_ready && link_ready_q;
      ev_cold_q       <= countdown_start && (cold_q || train.partner_cold) && flushed_q;
      ev_train_fail_q <= enable_q && train_fail && !begin_train;
    end
  end

  pl_link_state_e link_state;

  always_comb begin
    unique case (state_q)
      CtrlTrain: link_state = cold_q ? PlLinkTrain : PlLinkRetrain;
      CtrlReady: link_state = PlLinkReady;
      CtrlCountdown: link_state = PlLinkCountdown;
      CtrlFlit: link_state = PlLinkFlit;
      CtrlDown: link_state = PlLinkDown;
      default: link_state = PlLinkDisabled;
    endcase
  end

  assign train.run          = enable_q;
  assign train.start        = begin_train;
  assign train.epoch        = epoch_q;

  assign link.tx_tick       = tx_tick;
  assign link.rx_flit_mode  = train.flit_mode;
  assign link.link_ready    = link_ready;
  assign link.flush         = flush_q;
  assign link.retrain       = retrain_q;

  assign regs.state         = link_state;
  assign regs.link_up       = link_ready;
  assign regs.rx_reversed   = train.reversed;
  assign regs.rx_trained    = train.trained;
  assign regs.lane_fail     = train.lane_fail;
  assign regs.ev_link_up    = ev_link_up_q;
  assign regs.ev_link_down  = ev_link_down_q;
  assign regs.ev_retrain    = retrain_q;
  assign regs.ev_cold       = ev_cold_q;
  assign regs.ev_train_fail = ev_train_fail_q;

endmodule
