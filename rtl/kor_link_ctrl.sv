// Training and repair controller: link state, training sets, flit timing and lane maps.
// A free-running word counter paces both directions. The TX sends training sets until our RX
// is trained and the partner reports ready, then counts down 8 sets and hands off flit 0 so
// that its first beat follows the last set word. The RX trains the lanes, reads the partner's
// sets on one good lane and enters flit mode on the word its countdown names. Every training
// has a 2-bit epoch, and our sets echo the partner's, so that neither side follows a countdown
// that answers an earlier training of its own.

module kor_link_ctrl #(
    parameter int unsigned NumLanes  = 18,
    parameter bit          SpareEn   = 1'b1,
    parameter int unsigned DeskewMax = 8
) (
    input logic               clk,
    input logic               rst_n,
          kor_lane_if.ctrl    lanes,
          kor_deskew_if.ctrl  deskew,
          kor_map_if.ctrl     map,
          kor_monitor_if.ctrl mon,
          kor_link_if.ctrl    link,
          kor_reg_if.ctrl     regs
);

  import kor_pkg::*;

  localparam int unsigned TrainTimeout = 8192;
  localparam int unsigned SettleCycles = 8;
  localparam int unsigned SettleWidth = $clog2(SettleCycles);
  localparam logic [SettleWidth-1:0] SettleLast = SettleWidth'(SettleCycles - 1);

  typedef enum logic [1:0] {
    TxOff,
    TxTrain,
    TxCountdown,
    TxFlit
  } tx_state_e;

  typedef enum logic [2:0] {
    RxOff,
    RxTrain,
    RxSettle,
    RxTrained,
    RxFlit,
    RxDown
  } rx_state_e;

  tx_state_e                      tx_state_q;
  rx_state_e                      rx_state_q;
  logic                           rx_flit_mode;
  logic                           rx_second_q;
  lane_index_t [LogicalLanes-1:0] rx_select_q;

  assign rx_flit_mode = rx_state_q == RxFlit;

  // Word counter
  logic [5:0] cycle_q;
  logic       word_last;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle_q <= '0;
    else cycle_q <= cycle_q + 1'b1;
  end

  assign word_last = cycle_q[1:0] == 2'd3;

  // At half width every other set boundary falls inside a flit
  logic tx_gap_q;
  logic flit_boundary;

  assign flit_boundary = word_last && !(tx_state_q == TxFlit && tx_gap_q);

  // Enable, restart and timeout
  logic                            enable_q;
  logic                            started_q;
  logic                            restart_pending_q;
  logic                            down_pending_q;
  logic                            restart_now;
  logic                            down_now;
  logic [$clog2(TrainTimeout)-1:0] train_timer_q;
  logic                            timeout;
  logic                            link_ready;
  logic                            sideband_retrain;
  logic                            sideband_cold;
  logic                            partner_training;
  logic                            sideband_down;
  logic                            train_down;

  assign timeout = &train_timer_q;
  assign restart_now = enable_q && flit_boundary &&
      (restart_pending_q || !started_q || timeout || sideband_retrain || partner_training);
  assign down_now    = enable_q && flit_boundary && !restart_now &&
      (down_pending_q || sideband_down || train_down);
  assign link_ready = tx_state_q == TxFlit && rx_flit_mode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q          <= 1'b0;
      started_q         <= 1'b0;
      restart_pending_q <= 1'b0;
      down_pending_q    <= 1'b0;
      train_timer_q     <= '0;
    end else begin
      enable_q <= regs.cfg.enable;
      if (!enable_q) begin
        started_q         <= 1'b0;
        restart_pending_q <= 1'b0;
        down_pending_q    <= 1'b0;
      end else if (restart_now) begin
        started_q         <= 1'b1;
        restart_pending_q <= 1'b0;
        down_pending_q    <= 1'b0;
      end else begin
        if (sideband_retrain || timeout || partner_training) restart_pending_q <= 1'b1;
        if (down_now) down_pending_q <= 1'b0;
        else if (sideband_down || train_down) down_pending_q <= 1'b1;
      end
      if (!enable_q || restart_now || link_ready || rx_state_q == RxDown) train_timer_q <= '0;
      else if (!timeout) train_timer_q <= train_timer_q + 1'b1;
    end
  end

  // Training epoch
  // Reset leaves 3 here, so the first restart after reset starts epoch 0
  logic [1:0] epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) epoch_q <= '1;
    else if (restart_now) epoch_q <= epoch_q + 1'b1;
  end

  // Partner epoch last heard on any lane, for the echo of TRAIN and READY sets
  // The set finders report sets while our RX still trains, long before the set reader starts.
  // Flit mode is left out, because a payload share can look like a set on a lane.
  logic [1:0] heard_epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      heard_epoch_q <= '0;
    end else if (enable_q && rx_state_q != RxOff && rx_state_q != RxFlit) begin
      for (int q = NumLanes - 1; q >= 0; q--) begin
        if (deskew.found[q]) heard_epoch_q <= deskew.epoch[q];
      end
    end
  end

  // Training sets seen in flit mode
  // A partner that has left flit mode sends training sets, which the set finder reports in any
  // word phase, also after the partner's word counter restarted with a reset. We need sets on 4
  // lanes for 8 cycles in a row, one of them the lane of logical lane 2 or 3, whose flit header
  // word can never hold the marker, so that payload shaped like a set cannot force a retrain.
  localparam int unsigned SetLanes = 4;
  localparam int unsigned SetCycles = 8;
  localparam int unsigned CountWidth = $clog2(NumLanes + 1);

  logic       [NumLanes-1:0][1:0] set_age_q;
  logic       [NumLanes-1:0]      set_lanes;
  lane_mask_t                     header_lanes_q;
  logic                           sets_now;
  logic       [         3:0]      sets_run_q;

  always_comb begin
    logic [CountWidth-1:0] count;
    count = '0;
    for (int q = 0; q < NumLanes; q++) begin
      set_lanes[q] = deskew.found[q] || set_age_q[q] != 2'd0;
      count = count + CountWidth'(set_lanes[q]);
    end
    sets_now = count >= CountWidth'(SetLanes) && (lane_mask_t'(set_lanes) & header_lanes_q) != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_age_q      <= '0;
      header_lanes_q <= '0;
      sets_run_q     <= '0;
    end else begin
      for (int q = 0; q < NumLanes; q++) begin
        if (deskew.found[q]) set_age_q[q] <= 2'd3;
        else if (set_age_q[q] != 2'd0) set_age_q[q] <= set_age_q[q] - 1'b1;
      end
      header_lanes_q <= (lane_mask_t'(1) << rx_select_q[2]) | (lane_mask_t'(1) << rx_select_q[3]);
      if (!rx_flit_mode || !sets_now) sets_run_q <= '0;
      else if (sets_run_q != 4'(SetCycles)) sets_run_q <= sets_run_q + 1'b1;
    end
  end

  assign partner_training = rx_flit_mode && sets_run_q == 4'(SetCycles);

  // RX lane training
  logic                train_start;
  logic                train_done;
  logic [         5:0] train_align;
  logic [NumLanes-1:0] train_good;
  logic                train_reversed;

  assign train_start = restart_now;

  kor_rx_train #(
      .NumLanes (NumLanes),
      .DeskewMax(DeskewMax)
  ) u_rx_train (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (train_start),
      .lock_any (|lanes.lock),
      .cycle    (cycle_q),
      .found    (deskew.found),
      .set_index(deskew.set_index),
      .lane_id  (deskew.lane_id),
      .delay    (deskew.delay),
      .align    (train_align),
      .good     (train_good),
      .reversed (train_reversed),
      .done     (train_done)
  );

  // Training result, in the partner's TX numbering
  logic                         rx_reversed_q;
  logic       [            5:0] align_q;
  logic       [   NumLanes-1:0] rx_good_q;
  lane_mask_t                   rx_mask_q;
  lane_mask_t                   request_mask_q;
  logic                         request_full_q;
  logic                         request_half_ok_q;
  lane_mask_t                   rx_target_mask_q;
  logic                         rx_target_half_q;
  lane_mask_t                   rx_decided_mask_q;
  logic       [SettleWidth-1:0] settle_q;

  function automatic lane_mask_t to_tx_numbering(input logic [NumLanes-1:0] rx_lanes,
                                                 input logic reversed);
    lane_mask_t mask;
    mask = '0;
    for (int p = 0; p < NumLanes; p++) mask[p] = rx_lanes[reversed?NumLanes-1-p : p];
    return mask;
  endfunction

  // Without spares any failed lane leaves fewer than 16
  logic request_full;

  assign request_full = map_full_ok(request_mask_q, NumLanes) && (SpareEn || request_mask_q == '0);

  assign train_down = rx_state_q == RxSettle && settle_q == 2 &&
      !(request_full_q || (SpareEn && request_half_ok_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_reversed_q     <= 1'b0;
      align_q           <= '0;
      rx_good_q         <= '0;
      request_mask_q    <= '0;
      request_full_q    <= 1'b0;
      request_half_ok_q <= 1'b0;
      rx_decided_mask_q <= '0;
      settle_q          <= '0;
    end else begin
      if (train_done) begin
        rx_reversed_q <= train_reversed;
        align_q       <= train_align;
        rx_good_q     <= train_good;
      end
      if (rx_state_q != RxSettle) begin
        settle_q <= '0;
      end else if (settle_q != SettleLast) begin
        settle_q <= settle_q + 1'b1;
      end

      // Training starts from the target of the last flit mode, which holds a pending switch. The
      // target itself is not used, because a training that ends in DOWN leaves its failed lanes
      // there, and a later retrain must try those lanes again.
      if (rx_state_q == RxFlit) rx_decided_mask_q <= rx_target_mask_q;
      if (rx_state_q == RxSettle && settle_q == 0) begin
        request_mask_q <= rx_decided_mask_q | to_tx_numbering(~rx_good_q, rx_reversed_q);
      end
      if (rx_state_q == RxSettle && settle_q == 1) begin
        request_full_q    <= request_full;
        request_half_ok_q <= map_half_ok(request_mask_q, NumLanes);
      end
    end
  end

  // Aligned word position
  // Word 3 of set i reaches the lanes when the word counter reads align + 4i, so the position of
  // the word on the lanes is the counter less align plus 3, and the register adds one.
  logic [5:0] rx_position_q;
  logic       aligned_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_position_q <= '0;
      aligned_q <= 1'b0;
    end else begin
      rx_position_q <= cycle_q - align_q + 6'd4;
      aligned_q <= rx_state_q == RxTrained || rx_state_q == RxFlit ||
          (rx_state_q == RxSettle && settle_q == SettleLast);
    end
  end

  // Partner sets
  logic             partner_request;
  logic             partner_ready;
  logic             partner_cold;
  logic             partner_half;
  lane_mask_t       partner_mask;
  logic             partner_valid;
  logic       [1:0] partner_epoch;
  logic       [1:0] ready_epoch;
  logic             rx_start;

  kor_ts_reader #(
      .NumLanes(NumLanes)
  ) u_ts_reader (
      .clk            (clk),
      .rst_n          (rst_n),
      .reading        (rx_state_q == RxTrained),
      .train_done     (train_done),
      .train_good     (train_good),
      .data           (lanes.data),
      .position       (rx_position_q),
      .epoch          (epoch_q),
      .partner_request(partner_request),
      .partner_ready  (partner_ready),
      .partner_cold   (partner_cold),
      .partner_half   (partner_half),
      .partner_mask   (partner_mask),
      .partner_valid  (partner_valid),
      .partner_epoch  (partner_epoch),
      .ready_epoch    (ready_epoch),
      .flit_start     (rx_start)
  );

  // Map engines
  lane_mask_t                     tx_target_mask_q;
  logic                           tx_target_half_q;
  lane_index_t [LogicalLanes-1:0] tx_engine_map;
  lane_index_t [    NumLanes-1:0] tx_engine_source;
  logic                           tx_engine_ready;
  lane_index_t [LogicalLanes-1:0] rx_engine_map;
  lane_index_t [    NumLanes-1:0] rx_engine_source;
  logic                           rx_engine_ready;

  kor_lane_map #(
      .NumLanes(NumLanes)
  ) u_tx_map (
      .clk      (clk),
      .rst_n    (rst_n),
      .failed   (tx_target_mask_q),
      .half     (tx_target_half_q),
      .map      (tx_engine_map),
      .tx_source(tx_engine_source),
      .ready    (tx_engine_ready)
  );

  kor_lane_map #(
      .NumLanes(NumLanes)
  ) u_rx_map (
      .clk      (clk),
      .rst_n    (rst_n),
      .failed   (rx_target_mask_q),
      .half     (rx_target_half_q),
      .map      (rx_engine_map),
      .tx_source(rx_engine_source),
      .ready    (rx_engine_ready)
  );

  // RX crossbar select and lanes in use, from the RX engine
  lane_index_t [LogicalLanes-1:0] rx_engine_select;
  lane_mask_t                     rx_engine_in_use;

  always_comb begin
    rx_engine_in_use = '0;
    for (int l = 0; l < LogicalLanes; l++) begin
      rx_engine_select[l] = rx_reversed_q ? lane_index_t'(NumLanes - 1) - rx_engine_map[l] :
          rx_engine_map[l];
    end
    for (int p = 0; p < NumLanes; p++) begin
      rx_engine_in_use[p] = rx_engine_source[p] != '0 || rx_engine_map[0] == lane_index_t'(p);
    end
  end

  // Sideband engine
  logic                            rx_flit_end;
  logic       [FlitCountWidth-1:0] rx_count_q;
  logic       [FlitCountWidth-1:0] tx_count_q;
  logic                            tx_handoff;
  logic                            rx_half_q;
  logic                            tx_half_q;
  lane_mask_t                      rx_in_use_q;
  logic                            rx_load;
  lane_mask_t                      rx_load_mask;
  logic                            rx_load_half;
  logic                            rx_switch;
  logic                            rx_mask_update;
  logic                            tx_load;
  lane_mask_t                      tx_load_mask;
  logic                            tx_load_half;
  logic                            tx_switch;
  logic                            sideband_rewind;
  logic                            ack_pending;
  logic                            ev_ack_needed;
  logic                            ev_switched;

  logic                            protocol_error;

  logic                            rx_map_request;

  assign rx_map_request = link.rx_sideband.msg_type == MsgMapReq;
  assign protocol_error = link.tx_protocol_error || link.rx_protocol_error ||
      link.credit_protocol_error;

  kor_sideband #(
      .NumLanes(NumLanes),
      .SpareEn (SpareEn)
  ) u_sideband (
      .clk(clk),
      .rst_n(rst_n),
      .lead(regs.cfg.lead),
      .retrain_limit(regs.cfg.retrain_limit),
      .retrain_cmd(regs.cfg.retrain_cmd),
      .mgmt_ack(regs.cfg.mgmt_ack),
      .restart(restart_now),
      .link_ready(link_ready),
      .rx_flit_mode(rx_flit_mode),
      .rx_flit_end(rx_flit_end),
      .rx_flit_number(rx_count_q),
      .rx_mask(rx_mask_q),
      .rx_half(rx_half_q),
      .rx_in_use(rx_in_use_q),
      .rx_reversed(rx_reversed_q),
      .rx_map_ready(rx_engine_ready),
      .tx_handoff(tx_handoff),
      .tx_flit_count(tx_count_q[15:0]),
      .tx_half(tx_half_q),
      .tx_map_ready(tx_engine_ready),
      .threshold(mon.threshold),
      .threshold_lane(mon.threshold_lane),
      .rx_flit_done(link.rx_flit_done),
      .rx_accepted(link.rx_accepted),
      .rx_flit_count(link.rx_flit_count),
      .rx_message(rx_map_request),
      .rx_message_id(link.rx_sideband.id),
      .rx_message_mask(link.rx_sideband.mask),
      .rx_message_half(link.rx_sideband.half),
      .rx_message_flit(link.rx_sideband.switch_flit),
      .rx_map_ack_valid(link.rx_map_ack_valid),
      .rx_map_ack_id(link.rx_map_ack_id),
      .protocol_error(protocol_error),
      .sideband(link.sideband),
      .map_ack_valid(link.map_ack_valid),
      .map_ack_id(link.map_ack_id),
      .rx_load(rx_load),
      .rx_load_mask(rx_load_mask),
      .rx_load_half(rx_load_half),
      .rx_switch(rx_switch),
      .rx_mask_update(rx_mask_update),
      .tx_load(tx_load),
      .tx_load_mask(tx_load_mask),
      .tx_load_half(tx_load_half),
      .tx_switch(tx_switch),
      .rewind(sideband_rewind),
      .rx_new_epoch(link.rx_new_epoch),
      .retrain(sideband_retrain),
      .retrain_cold(sideband_cold),
      .link_down(sideband_down),
      .ack_pending(ack_pending),
      .ev_ack_needed(ev_ack_needed),
      .ev_switched(ev_switched)
  );

  // RX state

  assign rx_flit_end = enable_q && !restart_now && !down_now && rx_state_q == RxFlit &&
      rx_position_q[1:0] == 2'd3 && (!rx_half_q || rx_second_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_state_q       <= RxOff;
      rx_mask_q        <= '0;
      rx_target_mask_q <= '0;
      rx_target_half_q <= 1'b0;
      rx_half_q        <= 1'b0;
      rx_second_q      <= 1'b0;
      rx_count_q       <= '0;
      rx_in_use_q      <= '0;
      for (int l = 0; l < LogicalLanes; l++) rx_select_q[l] <= lane_index_t'(l);
    end else begin
      if (!enable_q) begin
        rx_state_q <= RxOff;
      end else if (restart_now) begin
        rx_state_q <= RxTrain;
      end else if (down_now) begin
        rx_state_q <= RxDown;
      end else begin
        unique case (rx_state_q)
          RxTrain: begin
            if (train_done) rx_state_q <= RxSettle;
          end
          RxSettle: begin
            if (settle_q == 2) begin
              rx_target_mask_q <= request_mask_q;
              rx_target_half_q <= !request_full_q;
            end
            if (settle_q == SettleLast) rx_state_q <= RxTrained;
          end
          RxTrained: begin
            if (rx_start && rx_engine_ready) begin
              rx_state_q  <= RxFlit;
              rx_mask_q   <= rx_target_mask_q;
              rx_half_q   <= rx_target_half_q;
              rx_select_q <= rx_engine_select;
              rx_in_use_q <= rx_engine_in_use;
              rx_second_q <= 1'b0;
              rx_count_q  <= '0;
            end
          end
          RxFlit: begin
            if (rx_load) begin
              rx_target_mask_q <= rx_load_mask;
              rx_target_half_q <= rx_load_half;
            end
            if (rx_position_q[1:0] == 2'd3) rx_second_q <= rx_half_q && !rx_second_q;
            if (rx_flit_end) begin
              rx_count_q <= rx_count_q + 1'b1;
              if (rx_switch) begin
                rx_mask_q   <= rx_target_mask_q;
                rx_half_q   <= rx_target_half_q;
                rx_select_q <= rx_engine_select;
                rx_in_use_q <= rx_engine_in_use;
                rx_second_q <= 1'b0;
              end
            end
          end
          default: ;
        endcase
        if (rx_mask_update && rx_state_q == RxFlit) rx_mask_q <= rx_load_mask;
      end
    end
  end

  // TX state and training-set fields
  ts_state_e                      ts_state_q;
  logic                           ts_cold_q;
  logic                           ts_half_q;
  lane_mask_t                     ts_mask_q;
  logic        [             7:0] ts_countdown_q;
  logic        [             1:0] ts_echo_q;
  logic        [             1:0] ts_epoch;
  logic                           tx_training_q;
  logic                           cold_q;
  logic                           countdown_start;
  lane_index_t [    NumLanes-1:0] tx_source_q;
  lane_index_t [LogicalLanes-1:0] tx_map_q;
  lane_mask_t                     tx_mask_q;
  logic                           flush_q;
  logic                           rewind_q;
  logic                           ev_partner_cold;
  logic                           rx_ready;

  assign rx_ready = rx_state_q == RxTrained || rx_state_q == RxFlit;

  // The sets sent before the first restart after an enable already carry its epoch
  assign ts_epoch = tx_state_q == TxOff ? epoch_q + 1'b1 : epoch_q;

  // Partner restart seen while our TX counts down
  // A set with another epoch than the one our countdown echoes means that the partner restarted
  // and will never use our countdown. Our TX goes back to READY sets and our RX stays trained,
  // because a restart of ours could meet the partner's next countdown and start it over.
  logic resend_pending_q;
  logic tx_resend;

  assign tx_resend = enable_q && flit_boundary && !restart_now && !down_now && resend_pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resend_pending_q <= 1'b0;
    end else if (!enable_q || restart_now || down_now || tx_resend || rx_state_q != RxTrained) begin
      resend_pending_q <= 1'b0;
    end else if (partner_valid && partner_epoch != ts_echo_q &&
                 (tx_state_q == TxCountdown || tx_state_q == TxFlit)) begin
      resend_pending_q <= 1'b1;
    end
  end

  assign countdown_start = tx_state_q == TxTrain && word_last && !restart_now && !down_now &&
      rx_ready && partner_ready && tx_engine_ready;
  // Flit 0 is handed off while the last countdown word is presented, because the packer's beat 0
  // reaches the TX remap one cycle after its hand-off
  assign tx_handoff = enable_q && word_last && !restart_now && !down_now && !tx_resend &&
      ((tx_state_q == TxCountdown && ts_countdown_q == 8'd0) || (tx_state_q == TxFlit && !tx_gap_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_state_q       <= TxOff;
      ts_state_q       <= TsTrain;
      ts_cold_q        <= 1'b1;
      ts_half_q        <= 1'b0;
      ts_mask_q        <= '0;
      ts_countdown_q   <= '0;
      ts_echo_q        <= '0;
      tx_gap_q         <= 1'b0;
      tx_training_q    <= 1'b1;
      tx_count_q       <= '0;
      tx_half_q        <= 1'b0;
      tx_mask_q        <= '0;
      tx_target_mask_q <= '0;
      tx_target_half_q <= 1'b0;
      for (int p = 0; p < NumLanes; p++) tx_source_q[p] <= '0;
      for (int l = 0; l < LogicalLanes; l++) tx_map_q[l] <= lane_index_t'(l);
    end else begin
      // Partner's request for our TX, taken while we still train
      if (tx_state_q == TxTrain && partner_request) begin
        tx_target_mask_q <= partner_mask;
        tx_target_half_q <= partner_half;
      end else if (tx_load) begin
        tx_target_mask_q <= tx_load_mask;
        tx_target_half_q <= tx_load_half;
      end

      if (!enable_q) begin
        tx_state_q    <= TxOff;
        tx_training_q <= 1'b1;
      end else if (restart_now || down_now || tx_resend) begin
        tx_state_q    <= TxTrain;
        tx_training_q <= 1'b1;
      end else if (word_last) begin
        unique case (tx_state_q)
          TxTrain: begin
            if (countdown_start) tx_state_q <= TxCountdown;
          end
          TxCountdown: begin
            if (ts_countdown_q == 8'd0) begin
              tx_state_q    <= TxFlit;
              tx_training_q <= 1'b0;
            end
          end
          default: ;
        endcase
      end

      // Set fields for the next set
      // A countdown echoes the partner epoch that made the partner ready, and keeps it through
      // flit mode, because a partner restart is told from that echo until we leave.
      if (word_last) begin
        ts_cold_q <= cold_q;
        ts_mask_q <= rx_target_mask_q;
        ts_half_q <= rx_target_half_q;
        if (countdown_start) begin
          ts_echo_q <= ready_epoch;
        end else if (!(tx_state_q == TxCountdown || tx_state_q == TxFlit) || restart_now ||
                     down_now || tx_resend) begin
          ts_echo_q <= heard_epoch_q;
        end
        if (countdown_start) begin
          ts_state_q     <= TsCountdown;
          ts_countdown_q <= 8'(TsCountdownSets - 1);
        end else if (tx_state_q == TxCountdown && ts_countdown_q != 8'd0 && !restart_now &&
                     !down_now && !tx_resend) begin
          ts_countdown_q <= ts_countdown_q - 1'b1;
        end else begin
          ts_state_q     <= rx_ready && rx_state_q != RxDown && !restart_now && !down_now ?
              TsReady : TsTrain;
          ts_countdown_q <= '0;
        end
      end

      // Flit hand-off and the TX map in force
      if (tx_handoff) begin
        tx_count_q <= tx_count_q + 1'b1;
      end else if (tx_state_q != TxFlit) begin
        tx_count_q <= '0;
      end
      if (tx_handoff && (tx_state_q == TxCountdown || tx_switch)) begin
        tx_source_q <= tx_engine_source;
        tx_map_q    <= tx_engine_map;
        tx_mask_q   <= tx_target_mask_q;
        tx_half_q   <= tx_target_half_q;
        tx_gap_q    <= tx_target_half_q;
      end else if (tx_handoff) begin
        tx_gap_q <= tx_half_q;
      end else if (word_last) begin
        tx_gap_q <= 1'b0;
      end
    end
  end

  // Cold start, flush and rewind
  logic cold_request_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cold_request_q  <= 1'b0;
      cold_q          <= 1'b1;
      flush_q         <= 1'b0;
      rewind_q        <= 1'b0;
      ev_partner_cold <= 1'b0;
    end else begin
      if (restart_now) cold_request_q <= 1'b0;
      else if (sideband_cold) cold_request_q <= 1'b1;
      if (restart_now && (cold_request_q || sideband_cold)) cold_q <= 1'b1;
      else if (link_ready) cold_q <= 1'b0;
      flush_q         <= countdown_start && (cold_q || partner_cold);
      rewind_q        <= countdown_start && !(cold_q || partner_cold);
      ev_partner_cold <= countdown_start && partner_cold;
    end
  end

  assign link.flush         = flush_q;
  assign link.rewind        = rewind_q || sideband_rewind;
  assign link.tx_handoff    = tx_handoff;
  assign link.tx_flit_count = tx_count_q;
  assign link.link_ready    = link_ready;

  // Training pattern
  kor_ts_gen #(
      .NumLanes(NumLanes)
  ) u_ts_gen (
      .clk      (clk),
      .word_pos (cycle_q[1:0]),
      .set_index(cycle_q[5:2]),
      .state    (ts_state_q),
      .cold     (ts_cold_q),
      .half     (ts_half_q),
      .mask     (ts_mask_q),
      .countdown(ts_countdown_q),
      .epoch    (ts_epoch),
      .echo     (ts_echo_q),
      .pattern  (map.tx_pattern)
  );

  assign map.tx_source      = tx_source_q;
  assign map.tx_half        = tx_half_q;
  assign map.tx_enable      = enable_q && rx_state_q != RxDown;
  assign map.tx_training    = tx_training_q;
  assign map.rx_select      = rx_select_q;
  assign map.rx_half        = rx_half_q;

  // RX lane outputs
  assign lanes.word_pos     = rx_position_q[1:0];
  assign lanes.aligned      = aligned_q;
  assign lanes.flit_mode    = rx_flit_mode;
  assign lanes.half         = rx_half_q;
  assign lanes.second_share = rx_second_q;

  // Monitor mask in RX physical numbering
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mon.rx_failed <= '0;
    end else begin
      mon.rx_failed <= '0;
      for (int q = 0; q < NumLanes; q++) begin
        mon.rx_failed[q] <= rx_mask_q[rx_reversed_q?NumLanes-1-q : q];
      end
    end
  end

  // Status and events
  logic link_ready_q;
  logic ev_link_up_q;
  logic ev_link_down_q;
  logic ev_retrain_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_ready_q   <= 1'b0;
      ev_link_up_q   <= 1'b0;
      ev_link_down_q <= 1'b0;
      ev_retrain_q   <= 1'b0;
    end else begin
      link_ready_q   <= link_ready;
      ev_link_up_q   <= link_ready && !link_ready_q;
      ev_link_down_q <= down_now;
      ev_retrain_q   <= restart_now && started_q;
    end
  end

  always_comb begin
    ctrl_status_t status;
    status = '0;
    if (!enable_q) status.state = LinkDisabled;
    else if (rx_state_q == RxDown) status.state = LinkDown;
    else if (tx_state_q == TxFlit) status.state = LinkFlit;
    else if (tx_state_q == TxCountdown) status.state = LinkCountdown;
    else if (rx_ready) status.state = LinkReady;
    else status.state = LinkTrain;
    status.link_up         = link_ready;
    status.rx_reversed     = rx_reversed_q;
    status.tx_half         = tx_half_q;
    status.rx_half         = rx_half_q;
    status.ack_pending     = ack_pending;
    status.rx_flit_mode    = rx_flit_mode;
    status.tx_flit_mode    = tx_state_q == TxFlit;
    status.tx_mask         = tx_mask_q;
    status.rx_mask         = rx_mask_q;
    status.tx_map          = tx_map_q;
    status.rx_map          = rx_select_q;
    status.ev_link_up      = ev_link_up_q;
    status.ev_link_down    = ev_link_down_q;
    status.ev_ack_needed   = ev_ack_needed;
    status.ev_switched     = ev_switched;
    status.ev_retrain      = ev_retrain_q;
    status.ev_partner_cold = ev_partner_cold;
    regs.ctrl_status       = status;
  end

endmodule
