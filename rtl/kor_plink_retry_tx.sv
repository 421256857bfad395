// Retry transmitter of the package link. Slots are taken into a four-slot holding register ahead
// of each TX tick, and the kind of every flit is settled from registered state in the cycle
// before its tick: a replay from the request queue, a new DATA flit or a NOP. In the four cycles
// from the tick the one-port payload RAM either stores the new flit in entry seq mod 128 or
// reads a replay back, never both. Acks and requests of each accepted header are captured and
// worked out a cycle later, held off the decision and tick cycles so that the window and the
// queue do not move between a decision and its tick.

module kor_plink_retry_tx
  import kor_pkg::*;
  import kor_plink_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
          kor_slot_if.link            slot,
          kor_plink_txflit_if.retry   flit,
          kor_plink_hdr_if.retry_tx   hdr,
          kor_plink_rxhdr_if.retry_tx rxhdr,
          kor_plink_link_if.retry_tx  link,
          kor_plink_reg_if.retry_tx   regs
);

  localparam int unsigned TickPeriod = PlBeats;
  localparam int unsigned PhaseWidth = 3;
  localparam int unsigned SlotPosWidth = $clog2(SlotsPerFlit);
  localparam int unsigned FillWidth = SlotPosWidth + 1;
  localparam int unsigned PayloadRamDepth = PlWindow * SlotsPerFlit;
  localparam int unsigned DescRamWidth = SlotsPerFlit * $bits(pl_desc_t);
  localparam int unsigned QueueIndexWidth = $clog2(PlReqQueueDepth);
  localparam int unsigned QueuePtrWidth = QueueIndexWidth + 1;
  localparam int unsigned Older = 0;
  localparam int unsigned Newest = 1;
  localparam int unsigned NumReqs = 2;
  localparam pl_seq_t WindowSeqs = pl_seq_t'(PlWindow);
  localparam logic [PhaseWidth-1:0] PhaseIdle = '1;
  localparam logic [PhaseWidth-1:0] PhaseDecide = PhaseWidth'(TickPeriod - 1);

  typedef logic [PlReplayIndexWidth-1:0] entry_t;
  typedef logic [SlotPosWidth-1:0] slot_pos_t;
  typedef logic [FillWidth-1:0] fill_t;
  typedef logic [QueueIndexWidth-1:0] queue_index_t;
  typedef logic [QueuePtrWidth-1:0] queue_ptr_t;
  typedef pl_desc_t [SlotsPerFlit-1:0] flit_desc_t;
  typedef logic [SlotsPerFlit-1:0][SlotWidth-1:0] flit_words_t;

  // Tick phase
  logic           [     PhaseWidth-1:0] phase;
  logic                                 decide;
  logic                                 stall;

  // Holding register and slot indices
  flit_words_t                          hold_data;
  flit_desc_t                           hold_desc;
  fill_t                                hold_count;
  logic           [   SlotsPerFlit-1:0] hold_mask;
  flit_desc_t                           hold_desc_masked;
  logic                                 take;
  logic                                 moved;
  slot_pos_t                            take_pos;
  pl_slot_index_t                       class_index      [     NumClasses];
  pl_slot_index_t                       moved_index;
  pl_desc_t                             moved_desc;

  // Sequence window
  pl_seq_t                              next_seq;
  pl_seq_t                              una;
  pl_seq_t                              unacked;
  logic                                 window_open;

  // Decision and commit
  logic                                 any_slot;
  logic                                 choose_replay;
  logic                                 choose_new;
  logic                                 pick_replay;
  logic                                 pick_new;
  queue_ptr_t                           pick_ptr;
  pl_seq_t                              pick_seq;
  logic                                 send_new;
  logic                                 send_replay;

  // Request queue
  pl_seq_t                              queue_seq        [PlReqQueueDepth];
  queue_ptr_t                           head;
  queue_ptr_t                           tail;
  queue_ptr_t                           queue_count;
  queue_ptr_t                           queue_free;
  logic           [PlReqQueueDepth-1:0] stale;
  logic                                 fresh_found;
  queue_ptr_t                           fresh_ptr;
  pl_seq_t                              fresh_seq;
  queue_ptr_t                           purge_head;

  // Header capture and evaluation
  logic                                 capture_valid;
  logic                                 capture_stale;
  logic                                 discard;
  pl_seq_t                              capture_ack;
  pl_req_t                              capture_req      [        NumReqs];
  logic                                 evaluate;
  pl_seq_t                              ack_next;
  pl_seq_t                              ack_span;
  logic                                 ack_ok;
  logic                                 ack_error;
  pl_seq_t                              una_after;
  pl_seq_t                              unacked_after;
  pl_seq_t                              req_ahead        [        NumReqs];
  pl_seq_t                              req_behind       [        NumReqs];
  logic           [        NumReqs-1:0] req_open;
  logic           [        NumReqs-1:0] req_acked;
  logic           [        NumReqs-1:0] req_new;
  logic           [        NumReqs-1:0] req_take;
  logic           [        NumReqs-1:0] req_push;
  logic           [        NumReqs-1:0] req_drop;
  logic           [        NumReqs-1:0] req_never;
  pl_req_num_t                          last_number;
  queue_ptr_t                           push_count;

  // Payload RAM stream
  logic                                 stream_busy;
  logic                                 stream_write;
  slot_pos_t                            stream_step;
  entry_t                               stream_entry;
  logic           [   SlotsPerFlit-1:0] stream_mask;
  logic                                 ram_en;
  logic                                 ram_we;
  slot_pos_t                            ram_pos;
  entry_t                               ram_entry;
  logic           [      SlotWidth-1:0] ram_wdata;
  logic           [      SlotWidth-1:0] ram_rdata;
  logic           [   SlotsPerFlit-1:0] word_mask;

  // Flit output
  logic                                 out_is_data;
  logic                                 out_replay;
  pl_seq_t                              out_seq;
  flit_desc_t                           out_desc;
  logic                                 desc_en;
  logic           [   DescRamWidth-1:0] desc_rdata;
  logic                                 word_valid;
  slot_pos_t                            word_index;
  logic                                 word_from_ram;
  logic           [      SlotWidth-1:0] word_held;

  // Events
  logic                                 event_data;
  logic                                 event_replay;
  logic           [                1:0] event_queued;
  logic           [                1:0] event_dropped;
  logic                                 event_ack_error;
  logic                                 event_req_error;

  // Tick phase. The link controller gives no notice of the first tick after flit mode starts,
  // so that tick and any tick off the four-cycle beat find no decision and send a NOP.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PhaseIdle;
    end else if (link.tx_tick) begin
      phase <= PhaseWidth'(1);
    end else if (phase != PhaseIdle) begin
      phase <= phase + PhaseWidth'(1);
    end
  end

  assign decide = phase == PhaseDecide;
  assign stall = decide || link.tx_tick;

  // Commit and take
  assign send_new = link.tx_tick && pick_new && !link.flush;
  assign send_replay = link.tx_tick && pick_replay && !link.flush && !link.retrain;
  assign take = !link.flush && (send_new || hold_count != fill_t'(SlotsPerFlit));
  assign moved = take && slot.valid;
  assign take_pos = send_new ? '0 : slot_pos_t'(hold_count);
  assign slot.take = take;

  always_comb begin
    moved_index = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (slot.desc.cls == class_e'(c)) begin
        moved_index = class_index[c];
      end
    end
    moved_desc = '{reserved: '0, index: moved_index, slot: slot.desc};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      for (int c = 0; c < NumClasses; c++) begin
        class_index[c] <= '0;
      end
    end else if (moved) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (slot.desc.cls == class_e'(c)) begin
          class_index[c] <= class_index[c] + pl_slot_index_t'(1);
        end
      end
    end
  end

  // Holding register. A sent flit leaves its words in place, and slots of the next flit
  // overwrite them from position 0 no earlier than the cycle each old word is read.
  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      hold_count <= '0;
    end else if (send_new) begin
      hold_count <= fill_t'(moved);
    end else if (moved) begin
      hold_count <= hold_count + fill_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (moved) begin
      hold_data[take_pos] <= slot.data;
      hold_desc[take_pos] <= moved_desc;
    end
  end

  always_comb begin
    for (int k = 0; k < SlotsPerFlit; k++) begin
      hold_mask[k] = hold_count > fill_t'(k);
      hold_desc_masked[k] = hold_mask[k] ? hold_desc[k] : '0;
    end
  end

  // Sequence window
  assign unacked = next_seq - una;
  assign window_open = unacked < WindowSeqs;

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      next_seq <= '0;
      una      <= '0;
    end else begin
      if (send_new) begin
        next_seq <= next_seq + pl_seq_t'(1);
      end
      if (evaluate && ack_ok) begin
        una <= ack_next;
      end
    end
  end

  // Queue search. An entry is stale once its flit leaves the window, and the first live entry
  // from the head that is not stale is the one to serve.
  assign queue_count = tail - head;
  assign queue_free  = queue_ptr_t'(PlReqQueueDepth) - queue_count;

  always_comb begin
    for (int i = 0; i < PlReqQueueDepth; i++) begin
      stale[i] = pl_seq_t'(queue_seq[i] - una) >= unacked;
    end
  end

  always_comb begin
    queue_index_t index;
    fresh_found = 1'b0;
    fresh_ptr   = tail;
    fresh_seq   = '0;
    for (int j = 0; j < PlReqQueueDepth; j++) begin
      index = queue_index_t'(head) + queue_index_t'(j);
      if (!fresh_found && queue_ptr_t'(j) < queue_count && !stale[index]) begin
        fresh_found = 1'b1;
        fresh_ptr   = head + queue_ptr_t'(j);
        fresh_seq   = queue_seq[index];
      end
    end
  end

  assign purge_head = fresh_ptr;

  // Decision, one cycle ahead of the expected tick
  assign any_slot = hold_count != '0 || moved;
  assign choose_replay = link.link_ready && fresh_found;
  assign choose_new = link.link_ready && !fresh_found && any_slot && window_open;

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush || link.retrain) begin
      pick_replay <= 1'b0;
      pick_new    <= 1'b0;
    end else begin
      pick_replay <= decide && choose_replay;
      pick_new    <= decide && choose_new;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      pick_ptr <= fresh_ptr;
      pick_seq <= fresh_seq;
    end
  end

  // Header capture. Flits arrive at least four cycles apart and evaluation waits at most two
  // cycles, so a captured header is always worked out before the next one lands.
  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      capture_valid <= 1'b0;
    end else if (rxhdr.valid && rxhdr.accepted) begin
      capture_valid <= 1'b1;
    end else if (evaluate) begin
      capture_valid <= 1'b0;
    end
  end

  // A header taken in or before the retrain cycle is still worked out for its ack and request
  // numbers, but its requests must not outlive the queue, or they would come back as stale
  // replays once the link is up again.
  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      capture_stale <= 1'b0;
    end else if (rxhdr.valid && rxhdr.accepted) begin
      capture_stale <= link.retrain;
    end else if (link.retrain) begin
      capture_stale <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rxhdr.valid && rxhdr.accepted) begin
      capture_ack <= rxhdr.header.ack;
      capture_req[Older] <= rxhdr.header.req_older;
      capture_req[Newest] <= rxhdr.header.req_newest;
    end
  end

  assign evaluate = capture_valid && !stall && !link.flush;

  // Ack
  assign ack_next = capture_ack + pl_seq_t'(1);
  assign ack_span = ack_next - una;
  assign ack_ok = ack_span <= unacked;
  assign ack_error = evaluate && !ack_ok;
  assign una_after = ack_ok ? ack_next : una;
  assign unacked_after = next_seq - una_after;

  // Requests, older first
  always_comb begin
    for (int r = 0; r < NumReqs; r++) begin
      req_ahead[r]  = capture_req[r].seq - una_after;
      req_behind[r] = una_after - capture_req[r].seq;
      req_open[r]   = req_ahead[r] < unacked_after;
      req_acked[r]  = req_behind[r] != '0 && req_behind[r] <= WindowSeqs;
    end
  end

  // Headers arrive in order and the older request is always the one before the newest, so a
  // number other than the last one taken is new. A window compare on the numbers would take a
  // request for a copy once the far end had made 128 requests that all got lost.
  always_comb begin
    req_new[Newest] = capture_req[Newest].valid && capture_req[Newest].number != last_number;
    req_new[Older] = req_new[Newest] && capture_req[Older].valid &&
        capture_req[Older].number != last_number;
  end

  // Stale requests are taken into the emptied queue and lost with it
  assign discard = link.retrain || capture_stale;

  always_comb begin
    queue_ptr_t room;
    room = discard ? queue_ptr_t'(PlReqQueueDepth) : queue_free;
    req_take[Older] = evaluate && req_new[Older] && req_open[Older] && room != '0;
    req_take[Newest] = evaluate && req_new[Newest] && req_open[Newest] &&
        room > queue_ptr_t'(req_take[Older]);
    for (int r = 0; r < NumReqs; r++) begin
      req_push[r]  = req_take[r] && !discard;
      req_drop[r]  = evaluate && req_new[r] && (req_acked[r] || (req_open[r] && !req_take[r]));
      req_never[r] = evaluate && req_new[r] && !req_open[r] && !req_acked[r];
    end
    push_count = queue_ptr_t'(req_push[Older]) + queue_ptr_t'(req_push[Newest]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      last_number <= '0;
    end else if (evaluate) begin
      last_number <= req_new[Newest] ? capture_req[Newest].number : last_number;
    end
  end

  // Queue pointers. Leading stale entries are dropped every cycle, and a served entry is the
  // head itself because the decision cycle has already dropped those ahead of it.
  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      head <= '0;
      tail <= '0;
    end else begin
      if (link.retrain) begin
        head <= tail;
      end else if (send_replay) begin
        head <= pick_ptr + queue_ptr_t'(1);
      end else begin
        head <= purge_head;
      end
      tail <= tail + push_count;
    end
  end

  always_ff @(posedge clk) begin
    if (req_push[Older]) begin
      queue_seq[queue_index_t'(tail)] <= capture_req[Older].seq;
    end
    if (req_push[Newest]) begin
      queue_seq[queue_index_t'(tail+queue_ptr_t'(req_push[Older]))] <= capture_req[Newest].seq;
    end
  end

  // Payload RAM stream. The access for word k happens in cycle tick + k, one cycle before the
  // word goes out, because a replay needs its first read in the tick cycle and a new flit
  // written a cycle later would still be writing then.
  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      stream_busy <= 1'b0;
    end else if (send_new || send_replay) begin
      stream_busy <= 1'b1;
    end else if (stream_busy && stream_step == slot_pos_t'(SlotsPerFlit - 1)) begin
      stream_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (send_new || send_replay) begin
      stream_write <= send_new;
      stream_step  <= slot_pos_t'(1);
      stream_entry <= ram_entry;
      stream_mask  <= hold_mask;
    end else if (stream_busy) begin
      stream_step <= stream_step + slot_pos_t'(1);
    end
  end

  always_comb begin
    ram_en    = !link.flush && (send_new || send_replay || stream_busy);
    ram_we    = stream_busy ? stream_write : send_new;
    ram_pos   = stream_busy ? stream_step : '0;
    ram_entry = stream_busy ? stream_entry :
        entry_t'(send_new ? next_seq : pick_seq);
    word_mask = stream_busy ? stream_mask : hold_mask;
    ram_wdata = word_mask[ram_pos] ? hold_data[ram_pos] : '0;
  end

  kor_ram_1rw #(
      .Depth(PayloadRamDepth),
      .Width(SlotWidth)
  ) u_payload_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr ({ram_entry, ram_pos}),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Descriptors and indices of a flit sit in their own RAM, written or read in the tick cycle
  assign desc_en = send_new || send_replay;

  kor_ram_1rw #(
      .Depth(PlWindow),
      .Width(DescRamWidth)
  ) u_desc_ram (
      .clk  (clk),
      .en   (desc_en),
      .we   (send_new),
      .addr (ram_entry),
      .wdata(hold_desc_masked),
      .rdata(desc_rdata)
  );

  // Flit output
  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      out_is_data <= 1'b0;
      out_replay  <= 1'b0;
      out_seq     <= '0;
      out_desc    <= '0;
    end else if (link.tx_tick) begin
      out_is_data <= send_new || send_replay;
      out_replay  <= send_replay;
      out_seq     <= send_new ? next_seq : (send_replay ? pick_seq : '0);
      out_desc    <= send_new ? hold_desc_masked : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      word_valid    <= 1'b0;
      word_index    <= '0;
      word_from_ram <= 1'b0;
    end else begin
      word_valid    <= ram_en;
      word_index    <= ram_pos;
      word_from_ram <= ram_en && !ram_we;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_en && ram_we) begin
      word_held <= ram_wdata;
    end
  end

  assign flit.start      = link.tx_tick;
  assign flit.is_data    = out_is_data;
  assign flit.replay     = out_replay;
  assign flit.seq        = out_seq;
  assign flit.desc       = out_replay ? flit_desc_t'(desc_rdata) : out_desc;
  assign flit.word_valid = word_valid;
  assign flit.word_index = word_index;
  assign flit.word       = word_from_ram ? ram_rdata : word_held;

  assign hdr.next_seq    = send_new ? next_seq + pl_seq_t'(1) : next_seq;

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_data      <= 1'b0;
      event_replay    <= 1'b0;
      event_queued    <= '0;
      event_dropped   <= '0;
      event_ack_error <= 1'b0;
      event_req_error <= 1'b0;
    end else begin
      event_data      <= send_new;
      event_replay    <= send_replay;
      event_queued    <= 2'(req_take[Older]) + 2'(req_take[Newest]);
      event_dropped   <= 2'(req_drop[Older]) + 2'(req_drop[Newest]);
      event_ack_error <= ack_error;
      event_req_error <= req_never != '0;
    end
  end

  assign regs.tx_data = event_data;
  assign regs.tx_replay = event_replay;
  assign regs.tx_req_queued = event_queued;
  assign regs.tx_req_dropped = event_dropped;
  assign regs.tx_flush_dropped = link.flush ? 8'(unacked) : '0;
  assign regs.tx_ack_error = event_ack_error;
  assign regs.tx_req_error = event_req_error;
  assign link.tx_protocol_error = event_ack_error || event_req_error;

endmodule
