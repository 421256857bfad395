// Assertions on the package link retry transmitter

module kor_plink_retry_tx_checker
  import kor_pkg::*;
  import kor_plink_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           tx_tick,
    input logic                           flush,
    input logic                           retrain,
    input logic                           start,
    input logic                           is_data,
    input logic                           replay,
    input pl_seq_t                        seq,
    input pl_desc_t    [SlotsPerFlit-1:0] desc,
    input logic                           word_valid,
    input logic        [             1:0] word_index,
    input logic                           send_new,
    input logic                           send_replay,
    input pl_seq_t                        pick_seq,
    input logic        [             2:0] pick_index,
    input pl_seq_t                        next_seq,
    input pl_seq_t                        una,
    input logic        [             3:0] queue_count,
    input logic        [             2:0] tail_index,
    input logic        [             2:0] hold_count,
    input logic                           ram_en,
    input logic                           ram_we,
    input logic                           rx_take,
    input logic                           capture_valid,
    input logic                           evaluate,
    input pl_seq_t                        capture_ack,
    input logic                           older_valid,
    input pl_req_num_t                    older_number,
    input pl_seq_t                        older_seq,
    input logic                           newest_valid,
    input pl_req_num_t                    newest_number,
    input pl_seq_t                        newest_seq,
    input logic        [             1:0] req_push,
    input pl_req_num_t                    last_number,
    input logic                           ack_error_out,
    input logic                           req_error_out,
    input logic                           protocol_error_out
);

  localparam int unsigned NumNumbers = 1 << PlReqNumWidth;
  localparam pl_seq_t WindowSeqs = pl_seq_t'(PlWindow);

  pl_seq_t unacked;

  assign unacked = next_seq - una;

  // Window bound
  window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) unacked <= WindowSeqs)
  else $error("more than %0d flits unacknowledged", PlWindow);

  window_bound_formal :
  assert property (@(posedge clk) !rst_n || unacked <= WindowSeqs);

  // Request numbers in the queue, shadowed here by queue position
  pl_req_num_t                  shadow_number[PlReqQueueDepth];
  pl_req_num_t                  serve_number;
  logic        [NumNumbers-1:0] queued;
  logic        [NumNumbers-1:0] served;

  assign serve_number = shadow_number[pick_index];

  always_ff @(posedge clk) begin
    if (req_push[0]) begin
      shadow_number[tail_index] <= older_number;
    end
    if (req_push[1]) begin
      shadow_number[tail_index+3'(req_push[0])] <= newest_number;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      queued <= '0;
      served <= '0;
    end else begin
      if (retrain) begin
        queued <= '0;
      end
      if (send_replay) begin
        queued[serve_number] <= 1'b0;
        served[serve_number] <= 1'b1;
      end
      if (req_push[0]) begin
        queued[older_number] <= 1'b1;
        served[older_number] <= 1'b0;
      end
      if (req_push[1]) begin
        queued[newest_number] <= 1'b1;
        served[newest_number] <= 1'b0;
      end
    end
  end

  served_once :
  assert property (@(posedge clk) disable iff (!rst_n) send_replay |-> !served[serve_number])
  else $error("request %0d served twice", serve_number);

  served_once_formal :
  assert property (@(posedge clk) !rst_n || !send_replay || !served[serve_number]);

  served_was_queued :
  assert property (@(posedge clk) disable iff (!rst_n) send_replay |-> queued[serve_number])
  else $error("request %0d served but never queued", serve_number);

  // Replays
  replay_unacknowledged :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_replay |-> pl_seq_t'(pick_seq - una) < unacked)
  else $error("replay of acknowledged flit %0d", pick_seq);

  never_both_kinds :
  assert property (@(posedge clk) disable iff (!rst_n) !(send_new && send_replay))
  else $error("new flit and replay in one tick");

  new_flit_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_new |=> is_data && !replay && seq == $past(
      next_seq
  ))
  else $error("new DATA flit without the next sequence number");

  nop_fields :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      start && !flush
  ) && !is_data |-> !replay && seq == '0 && desc == '0)
  else $error("NOP with a sequence number or descriptors");

  // Payload RAM use in one flit time, from one tick to the next
  logic window_read;
  logic window_write;
  logic read_now;
  logic write_now;

  assign read_now  = ram_en && !ram_we;
  assign write_now = ram_en && ram_we;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_read  <= 1'b0;
      window_write <= 1'b0;
    end else if (tx_tick) begin
      window_read  <= read_now;
      window_write <= write_now;
    end else begin
      window_read  <= window_read || read_now;
      window_write <= window_write || write_now;
    end
  end

  ram_one_use_per_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tx_tick |-> !((window_read || read_now) && (window_write || write_now)))
  else $error("payload RAM read and written in one flit time");

  ram_one_use_formal :
  assert property (@(posedge clk)
      !rst_n || tx_tick || !((window_read || read_now) && (window_write || write_now)));

  // Flit timing
  start_at_tick :
  assert property (@(posedge clk) disable iff (!rst_n) start == tx_tick)
  else $error("flit start off the TX tick");

  first_word_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      start && !flush
  ) && is_data |-> word_valid && word_index == 2'd0)
  else $error("DATA flit without its first word in the cycle after start");

  nop_sends_no_words :
  assert property (@(posedge clk) disable iff (!rst_n) $past(start) && !is_data |-> !word_valid)
  else $error("word sent for a NOP");

  words_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid && word_index != 2'd3 && !flush |=> word_valid && word_index == $past(
      word_index
  ) + 2'd1)
  else $error("payload words out of step");

  word_zero_follows_start :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && word_index == 2'd0 |-> $past(
      start
  ) && is_data)
  else $error("first word without a DATA flit start");

  // Queue and holding register
  queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 4'(PlReqQueueDepth))
  else $error("request queue over %0d entries", PlReqQueueDepth);

  hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hold_count <= 3'(SlotsPerFlit))
  else $error("holding register over four slots");

  // Until a header arrives after a warm retrain, the queue stays empty and nothing is replayed
  logic since_retrain_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) since_retrain_q <= 1'b0;
    else if (retrain) since_retrain_q <= 1'b1;
    else if (rx_take) since_retrain_q <= 1'b0;
  end

  queue_empty_after_retrain :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_retrain_q |-> queue_count == '0 && !send_replay)
  else $error("request kept over a warm retrain");

  capture_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) rx_take |-> !capture_valid || evaluate)
  else $error("received header arrived before the previous one was evaluated");

  evaluate_off_tick :
  assert property (@(posedge clk) disable iff (!rst_n) evaluate |-> !tx_tick && capture_valid)
  else $error("header evaluated in a tick cycle");

  // Protocol errors, worked out again from the stated rules
  pl_seq_t ack_span;
  logic    ack_bad;
  pl_seq_t una_after;
  logic    older_new;
  logic    newest_new;
  logic    older_never;
  logic    newest_never;
  logic    req_bad;

  function automatic logic never_sent(input pl_seq_t req_seq, input pl_seq_t low,
                                      input pl_seq_t high);
    pl_seq_t ahead;
    pl_seq_t behind;
    ahead  = req_seq - low;
    behind = low - req_seq;
    return !(ahead < pl_seq_t'(high - low)) && !(behind >= 10'd1 && behind <= WindowSeqs);
  endfunction

  always_comb begin
    ack_span = capture_ack + 10'd1 - una;
    ack_bad = ack_span > unacked;
    una_after = ack_bad ? una : capture_ack + 10'd1;
    newest_new = newest_valid && newest_number != last_number;
    older_new = newest_new && older_valid && older_number != last_number;
    older_never = older_new && never_sent(older_seq, una_after, next_seq);
    newest_never = newest_new && never_sent(newest_seq, una_after, next_seq);
    req_bad = older_never || newest_never;
  end

  ack_error_when_stated :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ack_error_out == $past(
      evaluate && ack_bad
  ))
  else $error("ack error output does not match an out-of-range ack");

  req_error_when_stated :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> req_error_out == $past(
      evaluate && req_bad
  ))
  else $error("request error output does not match a request for a flit never sent");

  protocol_error_sources :
  assert property (@(posedge clk) disable iff (!rst_n)
      protocol_error_out == (ack_error_out || req_error_out))
  else $error("protocol error without an ack or request error");

endmodule

bind kor_plink_retry_tx kor_plink_retry_tx_checker u_retry_tx_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .tx_tick           (link.tx_tick),
    .flush             (link.flush),
    .retrain           (link.retrain),
    .start             (flit.start),
    .is_data           (flit.is_data),
    .replay            (flit.replay),
    .seq               (flit.seq),
    .desc              (flit.desc),
    .word_valid        (flit.word_valid),
    .word_index        (flit.word_index),
    .send_new          (send_new),
    .send_replay       (send_replay),
    .pick_seq          (pick_seq),
    .pick_index        (pick_ptr[2:0]),
    .next_seq          (next_seq),
    .una               (una),
    .queue_count       (queue_count),
    .tail_index        (tail[2:0]),
    .hold_count        (hold_count),
    .ram_en            (ram_en),
    .ram_we            (ram_we),
    .rx_take           (rxhdr.valid && rxhdr.accepted),
    .capture_valid     (capture_valid),
    .evaluate          (evaluate),
    .capture_ack       (capture_ack),
    .older_valid       (capture_req[0].valid),
    .older_number      (capture_req[0].number),
    .older_seq         (capture_req[0].seq),
    .newest_valid      (capture_req[1].valid),
    .newest_number     (capture_req[1].number),
    .newest_seq        (capture_req[1].seq),
    .req_push          (req_push),
    .last_number       (last_number),
    .ack_error_out     (regs.tx_ack_error),
    .req_error_out     (regs.tx_req_error),
    .protocol_error_out(link.tx_protocol_error)
);
