// Sequence order and window assertions for both halves of the link retry unit

module kor_retry_checker
  import kor_pkg::*;
#(
    parameter bit Transmit = 1'b1
) (
    input logic   clk,
    input logic   rst_n,
    input logic   flush,
    input logic   restart,
    // Each side reads only the ports of its own properties
    /* verilator lint_off UNUSEDSIGNAL */
    input logic   nak_open,
    input logic   nak_again,
    input logic   nak_timer,
    input logic   nak_close,
    input logic   timer_rewind,
    input logic   handoff,
    input logic   send,
    input seq_t   seq,
    input seq_t   low,
    input seq_t   high,
    input logic   link_ready,
    input logic   desc_empty,
    input logic   slot_valid,
    input logic   slot_desc_valid,
    input logic   pending_empty,
    input epoch_t epoch
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam seq_t WindowSize = seq_t'(ReplayDepth);

  // Last DATA sequence number, forgotten at a rewind or flush
  seq_t last_seq;
  logic last_known;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || restart) begin
      last_known <= 1'b0;
      last_seq   <= '0;
    end else if (send) begin
      last_known <= 1'b1;
      last_seq   <= seq;
    end
  end

  // DATA flits go out, and are delivered, in sequence order between rewinds. The sender may
  // skip ahead only to its oldest unacknowledged flit, when an ack overtakes a replay.
  sequence_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      send && last_known && !restart && !flush |-> seq == last_seq + 8'd1 || seq == low)
  else $error("DATA flit out of sequence order");

  if (Transmit) begin : g_transmit

    window_bound :
    assert property (@(posedge clk) disable iff (!rst_n) seq_t'(high - low) <= WindowSize)
    else $error("more than the replay depth unacknowledged");

    data_in_window :
    assert property (@(posedge clk) disable iff (!rst_n) send |-> seq_t'(high - seq) <= WindowSize)
    else $error("DATA flit outside the replay window");

    data_needs_ready :
    assert property (@(posedge clk) disable iff (!rst_n) send |-> link_ready)
    else $error("DATA flit while the link layer is not ready");

    nop_is_empty :
    assert property (@(posedge clk) disable iff (!rst_n) handoff && !send |-> desc_empty)
    else $error("NOP flit with slot descriptors");

    replay_covered :
    cover property (@(posedge clk) disable iff (!rst_n) restart);

  end else begin : g_receive

    slot_is_valid :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> slot_desc_valid)
    else $error("slot out without a valid descriptor");

    delivery_done_before_next :
    assert property (@(posedge clk) disable iff (!rst_n) send |-> pending_empty)
    else $error("in-order flit while slots of the previous one are still pending");

    epoch_steps_by_one :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        flush
    ) && epoch != $past(
        epoch
    ) |-> epoch == $past(
        epoch
    ) + 8'd1)
    else $error("NAK epoch moved by more than one");

    nak_covered :
    cover property (@(posedge clk) disable iff (!rst_n) epoch != $past(epoch));

  end

  // Cover points
  if (Transmit) begin : g_transmit_cover

    cp_replay_timer_rewind :
    cover property (@(posedge clk) disable iff (!rst_n) timer_rewind && link_ready);

  end else begin : g_receive_cover

    logic timer_asked_q;

    always_ff @(posedge clk) begin
      if (!rst_n || flush || nak_close || nak_open) timer_asked_q <= 1'b0;
      else if (nak_timer) timer_asked_q <= 1'b1;
    end

    cp_nak_open :
    cover property (@(posedge clk) disable iff (!rst_n) nak_open);

    cp_nak_again :
    cover property (@(posedge clk) disable iff (!rst_n) nak_again);

    cp_nak_timer :
    cover property (@(posedge clk) disable iff (!rst_n) nak_timer);

    cp_nak_closed_after_timer :
    cover property (@(posedge clk) disable iff (!rst_n) nak_close && timer_asked_q);

  end

endmodule

bind kor_retry_tx kor_retry_checker #(
    .Transmit(1'b1)
) u_retry_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(link.flush),
    .restart(rewind),
    .nak_open(1'b0),
    .nak_again(1'b0),
    .nak_timer(1'b0),
    .nak_close(1'b0),
    .timer_rewind(timer_rewind && !link.flush),
    .handoff(flit.valid),
    .send(flit.valid && flit.is_data),
    .seq(flit.seq),
    .low(oldest_next),
    .high(next_seq),
    .link_ready(link.link_ready),
    .desc_empty(flit.desc == '0),
    .slot_valid(1'b0),
    .slot_desc_valid(1'b0),
    .pending_empty(1'b1),
    .epoch(honoured_epoch)
);

bind kor_retry_rx kor_retry_checker #(
    .Transmit(1'b0)
) u_retry_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(link.flush),
    .restart(1'b0),
    .nak_open(open_epoch),
    .nak_again(reopen && epoch_hit),
    .nak_timer(reopen && timeout && !epoch_hit && !link.rx_new_epoch),
    .nak_close(in_order && waiting),
    .timer_rewind(1'b0),
    .handoff(flit.valid),
    .send(in_order),
    .seq(flit.seq),
    .low(expected),
    .high(expected),
    .link_ready(link.link_ready),
    .desc_empty(1'b1),
    .slot_valid(slot.valid),
    .slot_desc_valid(slot.desc.valid),
    .pending_empty(pending == '0),
    .epoch(nak_epoch)
);
