// Flit transmitter. Every TX tick we sample the fresh header fields, build the header in the
// next cycle and collect the four payload words one per cycle, while the CRC-64 and the RS
// check symbols advance with each word. Beat 0 leaves PlTxFlitLatency cycles after the tick,
// and the CRC and check symbols are done one cycle before beat 3 is registered.

module kor_plink_flit_tx
  import kor_pkg::*;
  import kor_plink_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          kor_plink_txflit_if.flit  flit,
          kor_plink_hdr_if.flit     hdr,
          kor_credit_if.pack        credit,
          kor_plink_link_if.flit_tx link,
          kor_plink_beat_if.source  beat
);

  localparam int unsigned FirstCrcBytes = PlHeaderBytes + SlotBytes;
  localparam int unsigned LastStage = 7;
  localparam int unsigned CheckLane = PlLanes - 2;

  typedef logic [PlDataSymbols-1:0][7:0] symbols_t;
  typedef logic [1:0][7:0] check_t;
  typedef logic [PlBeats-1:0][PlLanes-1:0][PlLaneBytes-1:0][7:0] flit_bytes_t;

  // Stage n is high n cycles after a tick. Word k is registered in stage k + 1, the CRC-64 and
  // the check sums run in stages 2 to 6, and beat n is registered in stage n + 4.
  logic        [       LastStage:1]                stage;

  // Sampled header fields
  pl_seq_t                                         next_seq_q;
  pl_seq_t                                         ack_q;
  pl_req_t                                         req_newest_q;
  pl_req_t                                         req_older_q;
  credit_vec_t                                     credits_q;

  // Header and payload words
  pl_header_t                                      header;
  pl_header_t                                      header_q;
  logic                                            word_is_data;
  logic        [  SlotsPerFlit-1:0][SlotWidth-1:0] word_q;

  // CRC-64
  logic        [              63:0]                crc_first;
  logic        [     SlotWidth-1:0]                crc_word;
  logic        [              63:0]                crc_next;
  logic        [              63:0]                crc_q;
  logic        [              63:0]                crc_final_q;

  // RS check symbols
  logic        [PlContentBytes-1:0][          7:0] content;
  logic        [   PlCrcOffset-1:0][          7:0] step_bytes;
  logic        [  SlotsPerFlit-1:0]                word_step;
  symbols_t    [   PlCodewords-1:0]                step_symbols;
  symbols_t    [   PlCodewords-1:0]                crc_symbols;
  check_t      [   PlCodewords-1:0]                step_check;
  check_t      [   PlCodewords-1:0]                crc_check;
  check_t      [   PlCodewords-1:0]                check_acc_q;
  check_t      [   PlCodewords-1:0]                check_q;

  // Beats
  flit_bytes_t                                     flit_bytes;
  logic        [               1:0]                load_index;
  logic                                            beat_valid_q;
  logic        [               1:0]                beat_index_q;
  pl_beat_t                                        beat_data_q;

  // Flit framing
  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      stage <= '0;
    end else begin
      stage <= {stage[LastStage-1:1], link.tx_tick};
    end
  end

  // Fresh fields at the start, which comes with the tick
  assign hdr.sampled = flit.start && !link.flush;

  always_ff @(posedge clk) begin
    if (hdr.sampled) begin
      next_seq_q   <= hdr.next_seq;
      ack_q        <= hdr.ack;
      req_newest_q <= hdr.req_newest;
      req_older_q  <= hdr.req_older;
      credits_q    <= credit.return_count;
    end
  end

  // Header, with every reserved field zero
  always_comb begin
    header            = '0;
    header.is_data    = flit.is_data;
    header.replay     = flit.replay;
    header.seq        = flit.seq;
    header.next_seq   = next_seq_q;
    header.ack        = ack_q;
    header.req_newest = req_newest_q;
    header.req_older  = req_older_q;
    header.credits    = credits_q;
    for (int k = 0; k < SlotsPerFlit; k++) begin
      if (flit.is_data) begin
        header.desc[k] = flit.desc[k];
      end
      header.desc[k].reserved = '0;
    end
    header.req_newest.reserved_hi = '0;
    header.req_newest.reserved_lo = '0;
    header.req_older.reserved_hi  = '0;
    header.req_older.reserved_lo  = '0;
  end

  always_ff @(posedge clk) begin
    if (stage[1]) begin
      header_q <= header;
    end
  end

  // Payload words, zero in a NOP and in any word that is missing or out of place
  assign word_is_data = stage[1] ? flit.is_data : header_q.is_data;

  always_ff @(posedge clk) begin
    for (int k = 0; k < SlotsPerFlit; k++) begin
      if (stage[k+1]) begin
        word_q[k] <= (word_is_data && flit.word_valid && flit.word_index == 2'(k)) ? flit.word : '0;
      end
    end
  end

  // CRC-64 over the header and word 0, then one word a cycle
  kor_plink_crc64 #(
      .DataBytes(FirstCrcBytes)
  ) u_crc_first (
      .state('1),
      .data ({word_q[0], header_q}),
      .next (crc_first)
  );

  always_comb begin
    if (stage[3]) begin
      crc_word = word_q[1];
    end else if (stage[4]) begin
      crc_word = word_q[2];
    end else begin
      crc_word = word_q[3];
    end
  end

  kor_plink_crc64 #(
      .DataBytes(SlotBytes)
  ) u_crc_word (
      .state(crc_q),
      .data (crc_word),
      .next (crc_next)
  );

  always_ff @(posedge clk) begin
    if (stage[2]) begin
      crc_q <= crc_first;
    end else if (|stage[5:3]) begin
      crc_q <= crc_next;
    end
  end

  // Content in byte order, each part read while it still holds this flit
  assign content   = {crc_final_q, word_q[3], word_q[2], word_q[1], word_q[0], header_q};

  // RS check symbols. In each of stages 2 to 5 only the bytes that arrived in the previous cycle
  // reach the encoders, and their partial check symbols are summed. The CRC bytes get encoders
  // of their own because stage 6 of one flit is stage 2 of the next.
  assign word_step = stage[5:2];

  always_comb begin
    for (int unsigned b = 0; b < PlCrcOffset; b++) begin
      if (b < PlPayloadOffset) begin
        step_bytes[b] = stage[2] ? content[b] : '0;
      end else begin
        step_bytes[b] = word_step[(b-PlPayloadOffset)/SlotBytes] ? content[b] : '0;
      end
    end
  end

  always_comb begin
    int unsigned q;
    int unsigned l;
    step_symbols = '0;
    crc_symbols  = '0;
    for (int unsigned b = 0; b < PlContentBytes; b++) begin
      q = content_lane_byte(b);
      l = content_lane(b);
      if (b < PlCrcOffset) begin
        step_symbols[lane_byte_codeword(q)][lane_byte_symbol(l, q)] = step_bytes[b];
      end else begin
        crc_symbols[lane_byte_codeword(q)][lane_byte_symbol(l, q)] = ~crc_q[8*(b-PlCrcOffset)+:8];
      end
    end
  end

  for (genvar j = 0; j < PlCodewords; j++) begin : g_codeword
    kor_plink_rs_enc u_step_enc (
        .data (step_symbols[j]),
        .check(step_check[j])
    );

    kor_plink_rs_enc u_crc_enc (
        .data (crc_symbols[j]),
        .check(crc_check[j])
    );
  end

  always_ff @(posedge clk) begin
    if (stage[2]) begin
      check_acc_q <= step_check;
    end else if (|stage[5:3]) begin
      check_acc_q <= check_acc_q ^ step_check;
    end
  end

  always_ff @(posedge clk) begin
    if (stage[6]) begin
      crc_final_q <= ~crc_q;
      check_q     <= check_acc_q ^ crc_check;
    end
  end

  // Lane striping of the whole flit
  always_comb begin
    int unsigned q;
    flit_bytes = '0;
    for (int unsigned b = 0; b < PlContentBytes; b++) begin
      q = content_lane_byte(b);
      flit_bytes[q/PlLaneBytes][content_lane(b)][q%PlLaneBytes] = content[b];
    end
    for (int unsigned j = 0; j < PlCodewords; j++) begin
      flit_bytes[PlBeats-1][CheckLane][PlLastBeatContent+j]   = check_q[j][0];
      flit_bytes[PlBeats-1][CheckLane+1][PlLastBeatContent+j] = check_q[j][1];
    end
  end

  // Beat output register
  always_comb begin
    if (stage[5]) begin
      load_index = 2'd1;
    end else if (stage[6]) begin
      load_index = 2'd2;
    end else if (stage[7]) begin
      load_index = 2'd3;
    end else begin
      load_index = 2'd0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      beat_valid_q <= 1'b0;
      beat_index_q <= '0;
    end else begin
      beat_valid_q <= |stage[7:4];
      beat_index_q <= load_index;
    end
  end

  always_ff @(posedge clk) begin
    if (|stage[7:4]) begin
      beat_data_q <= flit_bytes[load_index];
    end
  end

  assign beat.valid = beat_valid_q;
  assign beat.index = beat_index_q;
  assign beat.data  = beat_data_q;

endmodule
