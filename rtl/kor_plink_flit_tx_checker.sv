// Beat framing, header and NOP assertions for the flit transmitter

module kor_plink_flit_tx_checker
  import kor_pkg::*;
  import kor_plink_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           tx_tick,
    input logic           flush,
    input logic           start,
    input logic           is_data,
    input logic           word_valid,
    input logic     [1:0] word_index,
    input logic           beat_valid,
    input logic     [1:0] beat_index,
    input pl_beat_t       beat_data
);

  // Payload bytes of each beat
  function automatic pl_beat_t payload_mask(input int unsigned beat_number);
    pl_beat_t    mask;
    int unsigned q;
    mask = '0;
    for (int unsigned b = PlPayloadOffset; b < PlCrcOffset; b++) begin
      q = content_lane_byte(b);
      if (q / PlLaneBytes == beat_number) begin
        mask[content_lane(b)][8*(q%PlLaneBytes)+:8] = 8'hFF;
      end
    end
    return mask;
  endfunction

  localparam pl_beat_t [PlBeats-1:0] PayloadMask = {
    payload_mask(3), payload_mask(2), payload_mask(1), payload_mask(0)
  };

  // Only the reserved fields, the kind and the descriptors of the header are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  pl_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       header_beat;
  logic       reserved_zero;
  logic       nop_beat;
  logic       nop_q;
  logic       flush_q;

  // Content bytes 0 to 39 are lanes 0 and 1 of beat 0
  assign header = {beat_data[1], beat_data[0]};
  assign header_beat = beat_valid && beat_index == 2'd0;

  always_comb begin
    reserved_zero = header.reserved_tail == '0 && header.reserved_credit == '0 &&
        header.req_older.reserved_hi == '0 && header.req_older.reserved_lo == '0 &&
        header.req_newest.reserved_hi == '0 && header.req_newest.reserved_lo == '0 &&
        header.reserved_ack == '0 && header.reserved_next == '0 && header.reserved_seq == '0 &&
        header.reserved_kind == '0;
    for (int k = 0; k < SlotsPerFlit; k++) begin
      reserved_zero = reserved_zero && header.desc[k].reserved == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nop_q <= 1'b0;
    end else if (header_beat) begin
      nop_q <= !header.is_data;
    end
  end

  assign nop_beat = header_beat ? !header.is_data : nop_q;

  // A flush ends the beats one cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  // Ticks and starts
  tick_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tick |=> !tx_tick [* 3])
  else $error("TX ticks closer than four cycles");

  start_is_tick :
  assert property (@(posedge clk) !rst_n || start == tx_tick)
  else $error("flit start away from the TX tick");

  for (genvar k = 0; k < SlotsPerFlit; k++) begin : g_word
    word_in_place :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        word_valid && word_index == 2'(k) |-> $past(
        tx_tick, k + 1
    ))
    else $error("payload word %0d outside its cycle", k);
  end

  word_in_data_flit :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && word_index == 2'd0 |-> is_data)
  else $error("payload word in a NOP");

  // Beat stream
  beats_follow_tick :
  assert property (@(posedge clk) disable iff (!rst_n || flush || flush_q)
      tx_tick |-> ##PlTxFlitLatency beat_valid && beat_index == 2'd0
      ##1 beat_valid && beat_index == 2'd1 ##1 beat_valid && beat_index == 2'd2
      ##1 beat_valid && beat_index == 2'd3)
  else $error("beats do not follow the tick at the flit latency");

  beat_zero_needs_tick :
  assert property (@(posedge clk) disable iff (!rst_n) header_beat |-> $past(
      tx_tick, PlTxFlitLatency
  ))
  else $error("beat 0 without a tick");

  beat_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush || flush_q)
      beat_valid && beat_index != 2'd3 |=> beat_valid && beat_index == $past(
      beat_index
  ) + 2'd1)
  else $error("beat index out of order");

  // Header and NOP contents
  header_reserved_zero :
  assert property (@(posedge clk) !rst_n || !header_beat || reserved_zero)
  else $error("reserved header bits sent as one");

  nop_zero_descriptors :
  assert property (@(posedge clk) !rst_n || !header_beat || header.is_data || header.desc == '0)
  else $error("NOP with a nonzero descriptor");

  nop_zero_payload :
  assert property (@(posedge clk) !rst_n || !beat_valid || !nop_beat ||
      (beat_data & PayloadMask[beat_index]) == '0)
  else $error("NOP with a nonzero payload byte");

  nop_covered :
  cover property (@(posedge clk) disable iff (!rst_n) header_beat && !header.is_data);

  data_covered :
  cover property (@(posedge clk) disable iff (!rst_n) header_beat && header.is_data);

  back_to_back_covered :
  cover property (@(posedge clk) disable iff (!rst_n) tx_tick ##4 tx_tick);

endmodule

bind kor_plink_flit_tx kor_plink_flit_tx_checker u_flit_tx_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .tx_tick   (link.tx_tick),
    .flush     (link.flush),
    .start     (flit.start),
    .is_data   (flit.is_data),
    .word_valid(flit.word_valid),
    .word_index(flit.word_index),
    .beat_valid(beat.valid),
    .beat_index(beat.index),
    .beat_data (beat.data)
);
