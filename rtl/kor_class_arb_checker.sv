// Assertions on the class arbiter, its ingress queues and transmit credits

module kor_class_arb_checker
  import kor_pkg::*;
#(
    parameter bit CtrlEn = 1'b1,
    parameter int unsigned CellBufSlots = 128,
    parameter int unsigned CtrlBufSlots = 32,
    parameter int unsigned BucketWidth = 25,
    parameter int unsigned DeficitWidth = 10
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic        [  NumClasses-1:0] ready,
    input logic                           flush,
    input logic                           link_ready,
    input logic                           cell0_tready,
    input logic                           cell1_tready,
    input logic                           ctrl_tready,
    input logic                           slot_valid,
    input logic        [   SlotWidth-1:0] slot_data,
    input slot_desc_t                     slot_desc,
    input logic                           slot_take,
    input logic        [             1:0] offer_class,
    input credit_t                        available     [NumClasses],
    input credit_t                        sent          [NumClasses],
    input logic        [             1:0] pop_classes,
    input logic                           control_popped,
    input logic                           tokens_next,
    input logic                           credit_error,
    input logic        [ BucketWidth-1:0] bucket,
    input logic        [            15:0] bucket_rate,
    input logic        [            15:0] bucket_depth,
    input logic        [  NumClasses-1:0] eligible,
    input logic                           turn,
    input logic                           turn_next,
    input logic                           turn_positive,
    input logic        [             1:0] backlogged,
    input logic signed [DeficitWidth-1:0] deficit       [         2]
);

  // Ports closed in reset
  ingress_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cell0_tready && !cell1_tready && !ctrl_tready)
  else $error("ingress ready while in reset");

  if (!CtrlEn) begin : g_control_absent
    control_port_tied_off :
    assert property (@(posedge clk) !ctrl_tready && !control_popped)
    else $error("control class active in a build without it");
  end

  // Offer
  offer_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_valid && !slot_take && !flush) ##1 (
      slot_valid && offer_class == $past(
      offer_class
  )) |-> slot_data == $past(
      slot_data
  ) && slot_desc == $past(
      slot_desc
  ))
  else $error("offered slot changed while waiting in its class");

  offer_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> available[offer_class] != '0)
  else $error("slot offered without credit");

  offer_needs_link :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> $past(link_ready))
  else $error("slot offered while the link layer was not ready");

  offer_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> slot_desc.valid && 2'(
      slot_desc.cls
  ) == offer_class && (!slot_desc.has_end || slot_desc.end_pos <= slot_desc.count_m1))
  else $error("malformed slot descriptor");

  control_slot_one_message :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid && offer_class == 2'(ClassCtrl) |->
      (slot_desc.has_end ? slot_desc.end_pos == slot_desc.count_m1 : slot_desc.count_m1 == 6'h3F))
  else $error("control slot not closed at a message end or at 64 bytes");

  // Credits
  for (genvar c = 0; c < NumClasses; c++) begin : g_credit
    localparam credit_t Pool = credit_t'((c == NumClasses - 1) ? CtrlBufSlots : CellBufSlots);

    credit_within_pool :
    assert property (@(posedge clk) disable iff (!rst_n) available[c] <= Pool)
    else $error("class %0d holds more credit than the partner buffer", c);
  end

  credits_cleared_by_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> available[0] == '0 && available[1] == '0
      && available[2] == '0 && !slot_valid)
  else $error("credit or offer survived a flush");

  // Ingress queues
  let fifo_overflow(push, pop, count, depth) = push && !pop && count == depth;
  let fifo_underflow(pop, count) = pop && count == '0;

  cell0_beats_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_overflow(
      u_cell0_pack.u_beat_fifo.push, u_cell0_pack.u_beat_fifo.pop, u_cell0_pack.u_beat_fifo.count, 2
  ) && !fifo_underflow(
      u_cell0_pack.u_beat_fifo.pop, u_cell0_pack.u_beat_fifo.count
  ))
  else $error("cell 0 beat queue overflow or underflow");

  cell0_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_overflow(
      u_cell0_pack.u_slot_fifo.push, u_cell0_pack.u_slot_fifo.pop, u_cell0_pack.u_slot_fifo.count, 2
  ) && !fifo_underflow(
      u_cell0_pack.u_slot_fifo.pop, u_cell0_pack.u_slot_fifo.count
  ))
  else $error("cell 0 slot queue overflow or underflow");

  cell1_beats_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_overflow(
      u_cell1_pack.u_beat_fifo.push, u_cell1_pack.u_beat_fifo.pop, u_cell1_pack.u_beat_fifo.count, 2
  ) && !fifo_underflow(
      u_cell1_pack.u_beat_fifo.pop, u_cell1_pack.u_beat_fifo.count
  ))
  else $error("cell 1 beat queue overflow or underflow");

  cell1_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_overflow(
      u_cell1_pack.u_slot_fifo.push, u_cell1_pack.u_slot_fifo.pop, u_cell1_pack.u_slot_fifo.count, 2
  ) && !fifo_underflow(
      u_cell1_pack.u_slot_fifo.pop, u_cell1_pack.u_slot_fifo.count
  ))
  else $error("cell 1 slot queue overflow or underflow");

  if (CtrlEn) begin : g_control_queues
    control_beats_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) !fifo_overflow(
        g_ctrl.u_ctrl_pack.u_beat_fifo.push,
        g_ctrl.u_ctrl_pack.u_beat_fifo.pop,
        g_ctrl.u_ctrl_pack.u_beat_fifo.count,
        2
    ) && !fifo_underflow(
        g_ctrl.u_ctrl_pack.u_beat_fifo.pop, g_ctrl.u_ctrl_pack.u_beat_fifo.count
    ))
    else $error("control beat queue overflow or underflow");

    control_slots_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) !fifo_overflow(
        g_ctrl.u_ctrl_pack.u_slot_fifo.push,
        g_ctrl.u_ctrl_pack.u_slot_fifo.pop,
        g_ctrl.u_ctrl_pack.u_slot_fifo.count,
        2
    ) && !fifo_underflow(
        g_ctrl.u_ctrl_pack.u_slot_fifo.pop, g_ctrl.u_ctrl_pack.u_slot_fifo.count
    ))
    else $error("control slot queue overflow or underflow");
  end

  // Token bucket against a plain model: the rate from the previous cycle is added, a control
  // slot takes 64 bytes or empties the bucket, and the sum is capped at the depth
  longint expected_bucket;
  longint rate_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_bucket <= 0;
      rate_seen       <= 0;
    end else begin
      longint level;
      level = expected_bucket + rate_seen;
      if (control_popped) level = (level > SlotBytes * 256) ? level - SlotBytes * 256 : 0;
      if (level > longint'(bucket_depth) * 256) level = longint'(bucket_depth) * 256;
      expected_bucket <= level;
      rate_seen       <= longint'(bucket_rate);
    end
  end

  bucket_follows_rule :
  assert property (@(posedge clk) disable iff (!rst_n) longint'(bucket) == expected_bucket)
  else $error("token bucket %0d, expected %0d", bucket, expected_bucket);

  // Deficit round robin
  for (genvar c = 0; c < 2; c++) begin : g_deficit
    deficit_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) deficit[c] >= -256 && deficit[c] <= 255)
    else $error("cell %0d deficit %0d out of range", c, deficit[c]);

    deficit_cleared_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !backlogged[c] |=> deficit[c] == '0)
    else $error("cell %0d kept a deficit while it had no data or no credit", c);
  end

  no_empty_slot_while_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) eligible != '0 |=> slot_valid)
  else $error("no slot offered while a class was eligible");

  turn_served_first :
  assert property (@(posedge clk) disable iff (!rst_n) eligible[{1'b0, turn_next}] && turn_positive
      && !(eligible[NumClasses-1] && tokens_next) |=> slot_valid && offer_class == {1'b0, turn})
  else $error("the cell class with the turn was passed over");

  // Formal twins: one credit per slot taken
  for (genvar c = 0; c < NumClasses; c++) begin : g_spent
    credit_t taken;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        taken <= '0;
      end else if (slot_valid && slot_take && slot_desc.cls == class_e'(c)) begin
        taken <= taken + 1'b1;
      end
    end

    spent_once :
    assert property (@(posedge clk) disable iff (!rst_n) sent[c] == taken)
    else $error("class %0d spent %0d credits for %0d slots taken", c, sent[c], taken);
  end

  // Scheduling cases
  control_priority_seen :
  cover property (@(posedge clk) disable iff (!rst_n) control_popped && tokens_next);

  cell_classes_alternate :
  cover property (@(posedge clk) disable iff (!rst_n) pop_classes[0] ##1 pop_classes[1]);

  credit_error_seen :
  cover property (@(posedge clk) disable iff (!rst_n) credit_error);

  bubble_filled_by_other_class :
  cover property (@(posedge clk) disable iff (!rst_n) pop_classes[!turn] && backlogged[turn]
      && deficit[turn] > 0);

  debt_repaid_on_turn :
  cover property (@(posedge clk) disable iff (!rst_n) turn_next != turn && deficit[turn_next] < 0);

  // Cover points
  localparam int unsigned RunWidth = 16;
  localparam int unsigned StallCycles = 2048;
  localparam logic [BucketWidth-1:0] SlotCharge = BucketWidth'(SlotBytes * 256);

  logic [RunWidth-1:0] stall_run_q      [2];
  logic [RunWidth-1:0] others_sent_q    [2];
  logic [         1:0] stalled;
  logic [         1:0] others_full;
  logic [         1:0] cell_popped_q;
  logic                control_popped_q;

  // A run of cycles in which a cell class holds a slot without a credit, and the slots the
  // other classes send meanwhile
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      stalled[c] = link_ready && ready[c] && available[c] == '0;
      others_full[c] = stall_run_q[c] >= RunWidth'(StallCycles) &&
          32'(others_sent_q[c]) * 8 >= 32'(stall_run_q[c]) * 7;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_popped_q    <= '0;
      control_popped_q <= 1'b0;
      for (int c = 0; c < 2; c++) begin
        stall_run_q[c]   <= '0;
        others_sent_q[c] <= '0;
      end
    end else begin
      cell_popped_q    <= pop_classes;
      control_popped_q <= control_popped;
      for (int c = 0; c < 2; c++) begin
        if (!stalled[c]) begin
          stall_run_q[c]   <= '0;
          others_sent_q[c] <= '0;
        end else if (stall_run_q[c] != '1) begin
          stall_run_q[c]   <= stall_run_q[c] + 1'b1;
          others_sent_q[c] <= others_sent_q[c] + RunWidth'(pop_classes[1-c] || control_popped);
        end
      end
    end
  end

  cp_stalled_class :
  cover property (@(posedge clk) disable iff (!rst_n) others_full != '0);

  // Credits run out with a slot waiting
  cp_credit_out_cell0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ready && ready[0] && available[0] == '0 && cell_popped_q[0]);

  cp_credit_out_cell1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ready && ready[1] && available[1] == '0 && cell_popped_q[1]);

  cp_credit_out_ctrl :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ready && ready[2] && available[2] == '0 && control_popped_q);

  // Control held back by the bucket while a cell class sends
  cp_bucket_empty_ctrl_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_ready && bucket < SlotCharge && ready[2] && available[2] != '0 && pop_classes != '0);

endmodule

bind kor_class_arb kor_class_arb_checker #(
    .CtrlEn(CtrlEn),
    .CellBufSlots(CellBufSlots),
    .CtrlBufSlots(CtrlBufSlots),
    .BucketWidth(BucketWidth),
    .DeficitWidth(DeficitWidth)
) u_class_arb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready_next),
    .flush(link.flush),
    .link_ready(link.link_ready),
    .cell0_tready(s_cell0.tready),
    .cell1_tready(s_cell1.tready),
    .ctrl_tready(s_ctrl.tready),
    .slot_valid(slot.valid),
    .slot_data(slot.data),
    .slot_desc(slot.desc),
    .slot_take(slot.take),
    .offer_class(offer_class),
    .available(available),
    .sent(sent),
    .pop_classes(pop[1:0]),
    .control_popped(pop[2]),
    .tokens_next(tokens_next),
    .credit_error(credit_error),
    .bucket(bucket),
    .bucket_rate(regs.cfg.bucket_rate),
    .bucket_depth(regs.cfg.bucket_depth),
    .eligible(eligible),
    .turn(turn),
    .turn_next(turn_next),
    .turn_positive(turn_positive),
    .backlogged(backlogged),
    .deficit(deficit)
);
