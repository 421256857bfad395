// Map, framing and counter assertions for the link controller

module kor_link_ctrl_checker
  import kor_pkg::*;
#(
    parameter int unsigned NumLanes  = 18,
    parameter int unsigned DeskewMax = 8
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  retrain_cmd,
    input logic                                  retrain,
    input logic                                  retrain_cold,
    input logic                                  partner_training,
    input logic                                  countdown_start,
    input logic                                  cold,
    input logic                                  partner_cold,
    input logic                                  rx_verdict,
    input logic                                  rx_accepted,
    input logic        [              15:0]      rx_header_count,
    input logic                                  rx_request,
    input logic                                  rx_request_half,
    input logic        [              15:0]      rx_request_flit,
    input logic                                  retry_error,
    input logic                                  credit_error,
    input logic                                  rx_switch,
    input logic                                  tx_switch,
    input logic                                  ack_pending,
    input logic                                  tx_handoff,
    input logic                                  tx_flit_mode,
    input logic                                  tx_countdown_last,
    input logic                                  tx_stop,
    input logic                                  tx_half,
    input lane_mask_t                            tx_mask,
    input lane_index_t [  LogicalLanes-1:0]      tx_map,
    input lane_index_t [      NumLanes-1:0]      tx_source,
    input logic        [FlitCountWidth-1:0]      tx_count,
    input logic                                  rx_flit_mode,
    input logic                                  rx_flit_end,
    input logic                                  rx_half,
    input logic                                  rx_reversed,
    input lane_mask_t                            rx_mask,
    input lane_index_t [  LogicalLanes-1:0]      rx_select,
    input logic        [FlitCountWidth-1:0]      rx_count,
    input logic                                  tx_engine_ready,
    input lane_mask_t                            tx_target_mask,
    input logic                                  tx_target_half,
    input lane_index_t [  LogicalLanes-1:0]      tx_engine_map,
    input logic                                  rx_engine_ready,
    input lane_mask_t                            rx_target_mask,
    input logic                                  rx_target_half,
    input lane_index_t [  LogicalLanes-1:0]      rx_engine_map,
    input logic        [      NumLanes-1:0][4:0] delay,
    input logic                                  link_ready,
    input logic                                  aligned,
    input logic                                  restart,
    input sideband_t                             sideband,
    input logic                                  rx_flit_done,
    input logic                                  rx_map_ack_valid,
    input logic        [               3:0]      rx_map_ack_id,
    input logic                                  protocol_error,
    input logic                                  enable,
    input logic        [               1:0]      word_pos,
    input lane_word_t  [      NumLanes-1:0]      tx_pattern,
    input logic        [               1:0]      epoch,
    input logic        [               1:0]      echo,
    input logic                                  tx_off,
    input logic                                  tx_train,
    input logic                                  tx_counting,
    input logic                                  rx_trained,
    input logic                                  rx_listening,
    input logic        [      NumLanes-1:0]      found,
    input logic        [      NumLanes-1:0][1:0] found_epoch,
    input logic                                  partner_valid,
    input logic        [               1:0]      partner_epoch,
    input logic                                  partner_ready,
    input logic        [               1:0]      ready_epoch,
    input logic                                  tx_resend,
    input logic        [              12:0]      train_timer
);

  localparam int unsigned HalfLogical = LogicalLanes / 2;

  // Every logical lane in use has its own healthy physical lane
  function automatic logic tx_map_ok(input lane_index_t [LogicalLanes-1:0] logical,
                                     input logic half, input lane_mask_t mask,
                                     input lane_index_t [NumLanes-1:0] source);
    logic                       ok;
    lane_index_t [MaxLanes-1:0] inverse;
    ok      = 1'b1;
    inverse = '0;
    for (int p = 0; p < NumLanes; p++) inverse[p] = source[p];
    for (int l = 0; l < LogicalLanes; l++) begin
      if (!half || l < HalfLogical) begin
        if (logical[l] >= lane_index_t'(NumLanes) || mask[logical[l]]) ok = 1'b0;
        else if (inverse[logical[l]] != lane_index_t'(l)) ok = 1'b0;
        for (int k = 0; k < l; k++) begin
          if (logical[k] == logical[l]) ok = 1'b0;
        end
      end else if (logical[l] != logical[l-HalfLogical]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic rx_map_ok(input lane_index_t [LogicalLanes-1:0] select, input logic half,
                                     input logic reversed, input lane_mask_t mask);
    logic ok;
    ok = 1'b1;
    for (int l = 0; l < LogicalLanes; l++) begin
      if (!half || l < HalfLogical) begin
        if (select[l] >= lane_index_t'(NumLanes)) begin
          ok = 1'b0;
        end else if (mask[reversed?lane_index_t'(NumLanes-1)-select[l] : select[l]]) begin
          ok = 1'b0;
        end
        for (int k = 0; k < l; k++) begin
          if (select[k] == select[l]) ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  // Maps in force
  tx_map_injective :
  assert property (@(posedge clk) disable iff (!rst_n) tx_flit_mode |-> tx_map_ok(
      tx_map, tx_half, tx_mask, tx_source
  ));

  rx_map_injective :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit_mode |-> rx_map_ok(
      rx_select, rx_half, rx_reversed, rx_mask
  ));

  tx_map_on_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_handoff |=> $stable(
      tx_source
  ) && $stable(
      tx_half
  ) && $stable(
      tx_map
  ));

  rx_map_on_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) ($changed(
      rx_select
  ) || $changed(
      rx_half
  )) |-> $past(
      rx_flit_end
  ) || $rose(
      rx_flit_mode
  ));

  // Pipelined maps agree with the package function
  tx_engine_matches :
  assert property (@(posedge clk) disable iff (!rst_n) tx_engine_ready |-> tx_engine_map == map_fn(
      tx_target_mask, tx_target_half, NumLanes
  ));

  rx_engine_matches :
  assert property (@(posedge clk) disable iff (!rst_n) rx_engine_ready |-> rx_engine_map == map_fn(
      rx_target_mask, rx_target_half, NumLanes
  ));

  // Flit mode only after the countdown
  tx_flit_after_countdown :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      tx_flit_mode
  ) |-> $past(
      tx_countdown_last && tx_handoff
  ));

  first_handoff_from_countdown :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_handoff && !tx_flit_mode |-> tx_countdown_last);

  // A reset leaves the TX off until the first restart
  logic restarted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) restarted_q <= 1'b0;
    else if (restart) restarted_q <= 1'b1;
  end

  no_handoff_before_restart :
  assert property (@(posedge clk) disable iff (!rst_n) tx_handoff |-> restarted_q);

  link_ready_needs_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ready |-> tx_flit_mode && rx_flit_mode && aligned);

  // Training epoch
  // One step at every restart, from 0 at the first after reset, and no change in between
  epoch_first_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) restart && !restarted_q |=> epoch == 2'd0);

  epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> epoch == 2'($past(
      epoch
  ) + 2'd1));

  epoch_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !restart |=> $stable(epoch));

  // Training sets carry the epoch and echo, under a check byte over all four words
  lane_word_t [NumLanes-1:0][2:0] set_words_q;

  always_ff @(posedge clk) begin
    if (word_pos != 2'd3) begin
      for (int p = 0; p < NumLanes; p++) set_words_q[p][word_pos] <= tx_pattern[p];
    end
  end

  function automatic logic set_checks_ok(input lane_word_t [NumLanes-1:0][2:0] words,
                                         input lane_word_t [NumLanes-1:0] last);
    logic ok;
    ok = 1'b1;
    for (int p = 0; p < NumLanes; p++) begin
      if (crc8_share(
              {last[p][31:0], words[p][2], words[p][1], words[p][0]}
          ) != last[p][39:32]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  set_check_byte :
  assert property (@(posedge clk) disable iff (!rst_n) word_pos == 2'd3 |-> set_checks_ok(
      set_words_q, tx_pattern
  ));

  set_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_pos == 2'd2 && !tx_off |-> tx_pattern[0][1:0] == epoch && tx_pattern[0][3:2] == echo);

  // A set sent before the first restart after an enable belongs to the training it starts
  set_before_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_pos == 2'd2 && tx_off ##1 restart |=> epoch == $past(
      tx_pattern[0][1:0], 2
  ));

  // Echo of TRAIN and READY sets, from the last good partner set on any lane. Lanes that find a
  // set in the same cycle may differ while the partner changes epoch, and any of them will do.
  logic [3:0] heard_q;
  logic [3:0] heard_before_q;

  always_ff @(posedge clk) begin
    heard_before_q <= heard_q;
    if (!rst_n) begin
      heard_q <= 4'b0001;
    end else if (rx_listening && found != '0) begin
      heard_q <= '0;
      for (int p = 0; p < NumLanes; p++) begin
        if (found[p]) heard_q[found_epoch[p]] <= 1'b1;
      end
    end
  end

  train_echo :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_train && word_pos == 2'd0 |-> heard_before_q[echo]);

  // Echo of the countdown, taken from the sets that made the partner ready and kept until the
  // TX leaves flit mode or goes back to READY sets
  countdown_echo :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      tx_counting
  ) |-> $past(
      partner_ready
  ) && echo == $past(
      ready_epoch
  ));

  countdown_echo_kept :
  assert property (@(posedge clk) disable iff (!rst_n) tx_counting && $past(
      tx_counting
  ) |-> $stable(
      echo
  ));

  // Return to READY sets on a partner set of another epoch than our countdown echoes, and only
  // then. The timer of the training goes on through the return.
  logic epoch_changed;
  logic epoch_changed_q;

  assign epoch_changed = enable && tx_counting && rx_trained && partner_valid &&
      partner_epoch != echo;

  always_ff @(posedge clk) begin
    if (!rst_n || tx_stop || !tx_counting || !rx_trained) epoch_changed_q <= 1'b0;
    else if (epoch_changed) epoch_changed_q <= 1'b1;
  end

  resend_on_epoch_change :
  assert property (@(posedge clk) disable iff (!rst_n) tx_resend |-> epoch_changed_q);

  epoch_change_resends :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_changed && !tx_stop |-> ##[1:8] (tx_stop || !rx_trained));

  resend_keeps_timer :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_resend && train_timer != '1 |=> train_timer == $past(
      train_timer
  ) + 1'b1);

  resend_from_flit :
  cover property (@(posedge clk) disable iff (!rst_n) tx_resend && tx_flit_mode);

  // Hand-off spacing
  handoff_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tx_handoff |=> !tx_handoff [* 3]);

  full_width_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_handoff ##1 !tx_half |-> ##3 (tx_handoff || tx_stop || !tx_flit_mode));

  half_width_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_handoff ##1 tx_half |-> !tx_handoff [* 7] ##1 (tx_handoff || tx_stop || !tx_flit_mode));

  // Flit counters
  tx_count_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_handoff && !tx_flit_mode |-> tx_count == '0 ##1 tx_count == FlitCountWidth'(1));

  tx_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_handoff && tx_flit_mode |=> tx_count == $past(
      tx_count
  ) + 1'b1);

  tx_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tx_flit_mode && !tx_handoff |=> $stable(
      tx_count
  ));

  rx_count_first :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rx_flit_mode) |-> rx_count == '0);

  rx_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit_end |=> rx_count == $past(
      rx_count
  ) + 1'b1);

  rx_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit_mode && !rx_flit_end |=> $stable(
      rx_count
  ) || $rose(
      rx_flit_mode
  ));

  // Deskew settings stay within the line
  delay_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) delay_ok(delay));

  function automatic logic delay_ok(input logic [NumLanes-1:0][4:0] value);
    logic ok;
    ok = 1'b1;
    for (int p = 0; p < NumLanes; p++) if (value[p] > 5'(DeskewMax)) ok = 1'b0;
    return ok;
  endfunction

  // MAP_REQ repeats and the rejected-flit hold
  // We follow the request in our own header from its first copy. The hold lasts until flit N has
  // passed and either its acknowledgement has come or flit N + 64 has ended.
  logic             request_out;
  logic             request_answered;
  logic             tracked_q;
  logic      [ 3:0] tracked_id_q;
  logic      [15:0] tracked_flit_q;
  logic             tracked_acked_q;
  logic      [15:0] since_switch;
  logic             in_hold;
  sideband_t        sideband_q;

  assign request_out = sideband.msg_type == MsgMapReq;
  assign request_answered = request_out && rx_flit_done && rx_map_ack_valid &&
      rx_map_ack_id == sideband.id;
  assign since_switch = rx_count[15:0] - tracked_flit_q;
  assign in_hold = tracked_q && (since_switch[15] ||
      (!tracked_acked_q && since_switch <= 16'(MapReqLateFlits)));

  always_ff @(posedge clk) begin
    sideband_q <= sideband;
    if (!rst_n || restart || !link_ready) begin
      tracked_q       <= 1'b0;
      tracked_acked_q <= 1'b0;
    end else if (request_out && (!tracked_q || sideband.id != tracked_id_q)) begin
      tracked_q       <= 1'b1;
      tracked_id_q    <= sideband.id;
      tracked_flit_q  <= sideband.switch_flit;
      tracked_acked_q <= 1'b0;
    end else if (request_answered) begin
      tracked_acked_q <= 1'b1;
    end
  end

  map_request_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_out && !request_answered && !restart && link_ready |=> request_out &&
      (sideband.id != sideband_q.id || sideband == sideband_q));

  no_rejected_retrain_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_hold && rx_flit_done && !rx_accepted && !retrain_cmd && !protocol_error |=> !retrain);

  // Cover points
  localparam int unsigned FirstSpare = LogicalLanes;
  localparam int unsigned HalfLanes = MaxLanes / 2;

  function automatic int unsigned spares_in_use(input lane_index_t [LogicalLanes-1:0] select,
                                                input logic reversed);
    int unsigned count;
    count = 0;
    for (int l = 0; l < LogicalLanes; l++) begin
      if ((reversed ? lane_index_t'(NumLanes - 1) - select[l] : select[l]) >=
          lane_index_t'(FirstSpare))
        count++;
    end
    return count;
  endfunction

  // Causes seen in the cycle before the controller raises its retrain
  logic                             command_q;
  logic                             rejected_q;
  logic                             mismatch_q;
  logic                             retry_error_q;
  logic                             credit_error_q;
  logic                             late_width_q;
  logic                             late_width;
  logic        [              15:0] request_flit_q;
  logic        [              15:0] request_distance;
  logic                             request_late;
  logic                             from_reset_q;
  logic                             ack_waited_q;
  logic                             half_after_ack_q;
  logic                             switch_armed_q;
  logic        [FlitCountWidth-1:0] switch_verdict_q;
  int unsigned                      spares_used;
  int unsigned                      rx_failed;

  assign spares_used = spares_in_use(rx_select, rx_reversed);
  assign rx_failed = $countones(rx_mask);
  assign request_distance = 16'(rx_request_flit - tx_count[15:0] - 16'(tx_handoff));
  assign request_late = request_distance >= 16'h8000 || request_distance < 16'd2;
  assign late_width = rx_flit_mode && rx_verdict && rx_accepted && rx_request &&
      request_late && rx_request_half != tx_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_q        <= 1'b0;
      rejected_q       <= 1'b0;
      mismatch_q       <= 1'b0;
      retry_error_q    <= 1'b0;
      credit_error_q   <= 1'b0;
      late_width_q     <= 1'b0;
      request_flit_q   <= '0;
      from_reset_q     <= 1'b1;
      ack_waited_q     <= 1'b0;
      half_after_ack_q <= 1'b0;
      switch_armed_q   <= 1'b0;
      switch_verdict_q <= '0;
    end else begin
      command_q <= retrain_cmd;
      rejected_q <= link_ready && rx_verdict && !rx_accepted;
      mismatch_q     <= link_ready && rx_verdict && rx_accepted &&
          rx_header_count != 16'(rx_count - 1'b1);
      retry_error_q <= link_ready && retry_error;
      credit_error_q <= link_ready && credit_error;
      late_width_q <= late_width;
      if (rx_verdict && rx_accepted && rx_request) request_flit_q <= rx_request_flit;
      if (link_ready) from_reset_q <= 1'b0;

      if (tx_stop) ack_waited_q <= 1'b0;
      else if (ack_pending) ack_waited_q <= 1'b1;

      if (tx_stop) begin
        half_after_ack_q <= 1'b0;
      end else if (rx_switch && ack_waited_q && rx_target_half && !rx_half) begin
        half_after_ack_q <= 1'b1;
      end

      // Flit N, the first on the new map, gets its verdict while the RX count reads N + 1
      if (rx_switch) begin
        switch_armed_q   <= 1'b1;
        switch_verdict_q <= rx_count + FlitCountWidth'(2);
      end else if (!rx_flit_mode || (rx_verdict && rx_count == switch_verdict_q) ||
                   rx_count == switch_verdict_q + 1'b1) begin
        switch_armed_q <= 1'b0;
      end
    end
  end

  // Retrain causes and their kind
  cp_retrain_command :
  cover property (@(posedge clk) disable iff (!rst_n)
      retrain && command_q && link_ready && !retrain_cold);

  cp_retrain_rejected :
  cover property (@(posedge clk) disable iff (!rst_n)
      retrain && rejected_q && !command_q && !retry_error_q && !credit_error_q && !retrain_cold);

  cp_retrain_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) retrain && mismatch_q && !retrain_cold);

  cp_retrain_sets :
  cover property (@(posedge clk) disable iff (!rst_n) partner_training && link_ready);

  cp_retrain_retry_error :
  cover property (@(posedge clk) disable iff (!rst_n) retrain && retrain_cold && retry_error_q);

  cp_retrain_credit_error :
  cover property (@(posedge clk) disable iff (!rst_n) retrain && retrain_cold && credit_error_q);

  cp_retrain_die_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      countdown_start && cold && from_reset_q && !partner_cold);

  cp_retrain_partner_cold :
  cover property (@(posedge clk) disable iff (!rst_n) countdown_start && partner_cold && !cold);

  // Ways a map changes
  cp_switch_agreed :
  cover property (@(posedge clk) disable iff (!rst_n) tx_switch && tx_count[15:0] == request_flit_q);

  cp_switch_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_switch && tx_count[15:0] != request_flit_q && tx_target_half == tx_half);

  cp_switch_late_width :
  cover property (@(posedge clk) disable iff (!rst_n) retrain && late_width_q);

  cp_burst_on_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
      switch_armed_q && rx_verdict && !rx_accepted && rx_count == switch_verdict_q);

  // Half width
  cp_half_lower :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ready && tx_half && tx_map[0] < lane_index_t'(HalfLanes));

  cp_half_upper :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ready && tx_half && tx_map[0] >= lane_index_t'(HalfLanes));

  cp_third_lane_half :
  cover property (@(posedge clk) disable iff (!rst_n)
      half_after_ack_q && rx_half && rx_verdict && rx_accepted && rx_failed >= 3);

  // Reversal with spares
  cp_reversal_spares0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ready && rx_reversed && !rx_half && spares_used == 0);

  cp_reversal_spares1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ready && rx_reversed && !rx_half && spares_used == 1);

  cp_reversal_spares2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ready && rx_reversed && !rx_half && spares_used == 2);

endmodule

bind kor_link_ctrl kor_link_ctrl_checker #(
    .NumLanes (NumLanes),
    .DeskewMax(DeskewMax)
) u_link_ctrl_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .retrain_cmd      (regs.cfg.retrain_cmd),
    .retrain          (sideband_retrain),
    .retrain_cold     (sideband_cold),
    .partner_training (partner_training),
    .countdown_start  (countdown_start),
    .cold             (cold_q),
    .partner_cold     (partner_cold),
    .rx_verdict       (link.rx_flit_done),
    .rx_accepted      (link.rx_accepted),
    .rx_header_count  (link.rx_flit_count),
    .rx_request       (rx_map_request),
    .rx_request_half  (link.rx_sideband.half),
    .rx_request_flit  (link.rx_sideband.switch_flit),
    .retry_error      (link.tx_protocol_error || link.rx_protocol_error),
    .credit_error     (link.credit_protocol_error),
    .rx_switch        (rx_switch),
    .tx_switch        (tx_switch),
    .ack_pending      (ack_pending),
    .tx_handoff       (tx_handoff),
    .tx_flit_mode     (tx_state_q == TxFlit),
    .tx_countdown_last(tx_state_q == TxCountdown && ts_countdown_q == 8'd0),
    .tx_stop          (restart_now || down_now || tx_resend || !enable_q),
    .tx_half          (tx_half_q),
    .tx_mask          (tx_mask_q),
    .tx_map           (tx_map_q),
    .tx_source        (tx_source_q),
    .tx_count         (tx_count_q),
    .rx_flit_mode     (rx_state_q == RxFlit),
    .rx_flit_end      (rx_flit_end),
    .rx_half          (rx_half_q),
    .rx_reversed      (rx_reversed_q),
    .rx_mask          (rx_mask_q),
    .rx_select        (rx_select_q),
    .rx_count         (rx_count_q),
    .tx_engine_ready  (tx_engine_ready),
    .tx_target_mask   (tx_target_mask_q),
    .tx_target_half   (tx_target_half_q),
    .tx_engine_map    (tx_engine_map),
    .rx_engine_ready  (rx_engine_ready),
    .rx_target_mask   (rx_target_mask_q),
    .rx_target_half   (rx_target_half_q),
    .rx_engine_map    (rx_engine_map),
    .delay            (deskew.delay),
    .link_ready       (link_ready),
    .aligned          (aligned_q),
    .restart          (restart_now),
    .sideband         (link.sideband),
    .rx_flit_done     (link.rx_flit_done),
    .rx_map_ack_valid (link.rx_map_ack_valid),
    .rx_map_ack_id    (link.rx_map_ack_id),
    .protocol_error   (protocol_error),
    .enable           (enable_q),
    .word_pos         (cycle_q[1:0]),
    .tx_pattern       (map.tx_pattern),
    .epoch            (epoch_q),
    .echo             (ts_echo_q),
    .tx_off           (tx_state_q == TxOff),
    .tx_train         (tx_state_q == TxTrain),
    .tx_counting      (tx_state_q == TxCountdown || tx_state_q == TxFlit),
    .rx_trained       (rx_state_q == RxTrained),
    .rx_listening     (enable_q && rx_state_q != RxOff && rx_state_q != RxFlit),
    .found            (deskew.found),
    .found_epoch      (deskew.epoch),
    .partner_valid    (partner_valid),
    .partner_epoch    (partner_epoch),
    .partner_ready    (partner_ready),
    .ready_epoch      (ready_epoch),
    .tx_resend        (tx_resend),
    .train_timer      (train_timer_q)
);
