// Sequence order and window assertions for both halves of the link retry unit

module kor_retry_checker
  import kor_pkg::*;
#(
    parameter bit Transmit = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic restart,
    // Each side reads only the ports of its own properties
    /* verilator lint_off UNUSEDSIGNAL */
    input logic nak_open,
    input logic nak_again,
    input logic nak_timer,
    input logic nak_close,
    input logic timer_rewind,
    input logic handoff,
    input logic send,
    input seq_t seq,
    input seq_t low,
    input seq_t high,
    input logic link_ready,
    input logic desc_empty,
    input logic slot_valid,
    input logic slot_desc_valid,
    input logic pending_empty,
    input epoch_t epoch,
    // Transmitter internals
    input seq_t oldest,
    input seq_t replay_seq,
    input logic replay_active,
    input logic replay_passed,
    input logic read_start,
    input logic drop_stage,
    input logic stage_owned,
    input seq_t stage_seq,
    input logic send_new,
    input logic send_replay,
    input logic ram_en,
    input logic ram_we,
    input logic [ReplayIndexWidth+$clog2(SlotsPerFlit)-1:0] ram_addr,
    // Receiver flit and slot contents
    input logic accepted,
    input logic is_data,
    input logic [PayloadWidth-1:0] payload,
    input slot_desc_t [SlotsPerFlit-1:0] desc,
    input logic [SlotWidth-1:0] slot_data,
    input slot_desc_t slot_desc,
    input logic nak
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

    // Formal twins: replay window, replay RAM ownership and replay progress
    localparam int unsigned StepWidth = $clog2(SlotsPerFlit);

    typedef logic [ReplayIndexWidth-1:0] entry_t;

    replay_between :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_t'(replay_seq - oldest) <= seq_t'(high - oldest))
    else $error("replay pointer outside the unacknowledged flits");

    stage_unacknowledged :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_owned |-> seq_t'(stage_seq - oldest) < seq_t'(high - oldest))
    else $error("flit %0d staged for replay is not unacknowledged", stage_seq);

    new_entry_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        send_new |-> seq_t'(high - low) < WindowSize)
    else $error("new DATA flit takes an entry still held");

    replay_unacknowledged :
    assert property (@(posedge clk) disable iff (!rst_n)
        send_replay |-> seq_t'(stage_seq - low) < seq_t'(high - low))
    else $error("replay flit %0d already acknowledged when sent", stage_seq);

    // The newest DATA flit and the cycles since its hand-off
    entry_t                 newest_entry;
    logic   [  StepWidth:0] write_age;
    logic                   writing;
    entry_t                 address_entry;
    logic   [StepWidth-1:0] address_step;

    assign writing = write_age < (StepWidth + 1)'(SlotsPerFlit);
    assign address_entry = ram_addr[StepWidth+:ReplayIndexWidth];
    assign address_step = ram_addr[StepWidth-1:0];

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        write_age    <= (StepWidth + 1)'(SlotsPerFlit);
        newest_entry <= '0;
      end else if (send_new) begin
        write_age    <= '0;
        newest_entry <= high[ReplayIndexWidth-1:0];
      end else if (writing) begin
        write_age <= write_age + 1'b1;
      end
    end

    write_owned :
    assert property (@(posedge clk) disable iff (!rst_n) ram_en && ram_we |->
        writing && address_entry == newest_entry && address_step == write_age[StepWidth-1:0])
    else $error("replay RAM written outside the newest flit's four slots");

    write_complete :
    assert property (@(posedge clk) disable iff (!rst_n) writing |-> ram_en && ram_we)
    else $error("replay RAM write of the newest flit skipped a slot");

    read_first :
    assert property (@(posedge clk) disable iff (!rst_n) ram_en && !ram_we && read_start |->
        address_entry == replay_seq[ReplayIndexWidth-1:0] && address_step == '0)
    else $error("replay read starts away from the replay pointer");

    read_staged :
    assert property (@(posedge clk) disable iff (!rst_n) ram_en && !ram_we && !read_start |->
        stage_owned && address_entry == stage_seq[ReplayIndexWidth-1:0])
    else $error("replay RAM read for a flit that is not staged");

    // NOPs sent while a replay waits, since the last event that restarts the count
    logic [2:0] replay_nops;

    always_ff @(posedge clk) begin
      if (!rst_n || flush || restart || drop_stage || replay_passed || !link_ready ||
          !replay_active || send_replay) begin
        replay_nops <= '0;
      end else if (handoff && replay_nops != '1) begin
        replay_nops <= replay_nops + 3'd1;
      end
    end

    replay_progress :
    assert property (@(posedge clk) disable iff (!rst_n) replay_nops <= 3'd2)
    else $error("replay waited more than two NOP flits");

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

    // Formal twins: every valid slot of an in-order flit leaves once, in slot order and back to
    // back, and a loss holds NAK until the expected flit arrives. The reference keeps its own
    // expected sequence number and a queue of the slots still owed.
    localparam int unsigned QueueDepth = 2 * SlotsPerFlit;
    localparam int unsigned QueueIndexWidth = $clog2(QueueDepth);

    typedef logic [QueueIndexWidth-1:0] queue_index_t;
    typedef logic [QueueIndexWidth:0] queue_count_t;

    typedef struct packed {
      slot_desc_t           desc;
      logic [SlotWidth-1:0] data;
    } owed_slot_t;

    seq_t                          expected;
    seq_t                          distance;
    logic                          deliver;
    logic                          rejected;
    logic                          newer;
    owed_slot_t   [QueueDepth-1:0] owed_slots;
    queue_index_t                  owed_front;
    queue_count_t                  owed;

    assign distance = seq - expected;
    assign deliver = handoff && !flush && accepted && is_data && distance == '0;
    assign rejected = handoff && !flush && !accepted;
    assign newer = handoff && !flush && accepted && is_data && distance != '0 &&
        distance < seq_t'(128);

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        expected   <= '0;
        owed_front <= '0;
        owed       <= '0;
      end else begin
        queue_count_t tail;
        tail = owed;
        for (int k = 0; k < SlotsPerFlit; k++) begin
          if (deliver && desc[k].valid) begin
            owed_slots[owed_front+queue_index_t'(tail)] <= '{
                desc: desc[k],
                data: payload[k*SlotWidth+:SlotWidth]
            };
            tail = tail + 1'b1;
          end
        end
        owed       <= tail - queue_count_t'(slot_valid);
        owed_front <= owed_front + queue_index_t'(slot_valid);
        if (deliver) begin
          expected <= expected + 8'd1;
        end
      end
    end

    no_slot_invented :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> owed != '0)
    else $error("slot out that no in-order flit carried");

    slots_back_to_back :
    assert property (@(posedge clk) disable iff (!rst_n) owed != '0 |-> slot_valid)
    else $error("gap while slots of an in-order flit are owed");

    owed_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) owed <= queue_count_t'(SlotsPerFlit))
    else $error("more than one flit of slots owed");

    slot_data_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid && owed != '0 |->
        slot_data === owed_slots[owed_front].data)
    else $error("slot data out of order");

    slot_desc_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid && owed != '0 |->
        slot_desc == owed_slots[owed_front].desc)
    else $error("slot descriptor out of order");

    loss_requests_replay :
    assert property (@(posedge clk) disable iff (!rst_n) rejected || newer |=> nak)
    else $error("rejected or newer flit raised no NAK");

    request_held_until_delivery :
    assert property (@(posedge clk) disable iff (!rst_n) nak && !flush && !deliver |=> nak)
    else $error("NAK dropped before the expected flit arrived");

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
    .epoch(honoured_epoch),
    .oldest(oldest),
    .replay_seq(replay_seq),
    .replay_active(replay_active),
    .replay_passed(replay_passed),
    .read_start(read_start),
    .drop_stage(drop_stage),
    .stage_owned(stage_owned),
    .stage_seq(stage_seq),
    .send_new(send_new),
    .send_replay(send_replay),
    .ram_en(ram_en),
    .ram_we(ram_we),
    .ram_addr(ram_addr),
    .accepted(1'b0),
    .is_data(1'b0),
    .payload('0),
    .desc('0),
    .slot_data('0),
    .slot_desc('0),
    .nak(1'b0)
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
    .epoch(nak_epoch),
    .oldest('0),
    .replay_seq('0),
    .replay_active(1'b0),
    .replay_passed(1'b0),
    .read_start(1'b0),
    .drop_stage(1'b0),
    .stage_owned(1'b0),
    .stage_seq('0),
    .send_new(1'b0),
    .send_replay(1'b0),
    .ram_en(1'b0),
    .ram_we(1'b0),
    .ram_addr('0),
    .accepted(flit.accepted),
    .is_data(flit.is_data),
    .payload(flit.payload),
    .desc(flit.desc),
    .slot_data(slot.data),
    .slot_desc(slot.desc),
    .nak(waiting)
);
