// Corrects one bad byte in each of the eight interleaved RS(40,38) codewords of a flit. We add
// every beat's share into the two syndromes of each codeword as the beat arrives, find the
// error position from the log tables in the cycle after the last beat, and XOR the error value
// into the stored content in the cycle after that. The result leaves three cycles after the
// last beat, and a new flit can start every four cycles.

module kor_plink_fec_dec
  import kor_plink_pkg::*;
  import kor_plink_gf_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          kor_plink_beat_if.sink    beat,
          kor_plink_rxflit_if.dec   flit,
          kor_plink_fec_stat_if.dec stat,
          kor_plink_link_if.fec     link
);

  localparam int unsigned SymbolWidth = 8;
  localparam int unsigned PositionWidth = 6;
  localparam int unsigned CountWidth = 4;
  localparam int unsigned FieldOrder = 255;
  localparam int unsigned LastSymbol = PlCodewordSymbols - 1;
  localparam logic [1:0] LastBeat = 2'(PlBeats - 1);
  localparam int unsigned EarlyBeats = PlBeats - 1;
  localparam int unsigned LastBeatOffset = EarlyBeats * PlBeatBytes;
  localparam int unsigned LastBeatContent = PlContentBytes - LastBeatOffset;

  // Beats 2 and 3 hold the symbols of beats 0 and 1 moved up by this much
  localparam int unsigned HalfFlitSymbols = (2 * PlLaneBytes / PlCodewords) * PlLanes;

  typedef logic [SymbolWidth-1:0] symbol_t;
  typedef logic [PlCodewords-1:0][SymbolWidth-1:0] syndrome_t;
  typedef logic [PositionWidth-1:0] position_t;

  function automatic symbol_t times_alpha(input symbol_t value);
    return {value[SymbolWidth-2:0], 1'b0} ^ (value[SymbolWidth-1] ? PlFieldPoly[7:0] : 8'h00);
  endfunction

  // Product with alpha^power, a fixed XOR network wherever power is a constant
  function automatic symbol_t scale(input symbol_t value, input int unsigned power);
    symbol_t factor;
    symbol_t term;
    symbol_t product;
    factor  = gf_antilog(8'(power % FieldOrder));
    term    = value;
    product = '0;
    for (int unsigned k = 0; k < SymbolWidth; k++) begin
      if (factor[k]) product ^= term;
      term = times_alpha(term);
    end
    return product;
  endfunction

  // Beat acceptance
  logic       take_beat;
  logic       in_flit;
  logic [1:0] next_index;
  logic       beat_in_order;
  logic       flit_done;

  assign take_beat = beat.valid && link.rx_flit_mode;
  assign beat_in_order = take_beat && (beat.index == '0 || (in_flit && beat.index == next_index));
  assign flit_done = beat_in_order && beat.index == LastBeat;

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      in_flit    <= 1'b0;
      next_index <= '0;
    end else begin
      in_flit    <= beat_in_order && beat.index != LastBeat;
      next_index <= beat.index + 1'b1;
    end
  end

  // Syndrome share of one beat
  syndrome_t parity_s0[2];
  syndrome_t parity_s1[2];
  syndrome_t beat_s0;
  syndrome_t beat_s1;

  always_comb begin
    for (int unsigned parity = 0; parity < 2; parity++) begin
      parity_s0[parity] = '0;
      parity_s1[parity] = '0;
      for (int unsigned lane = 0; lane < PlLanes; lane++) begin
        for (int unsigned n = 0; n < PlLaneBytes; n++) begin
          int unsigned lane_byte;
          int unsigned codeword;
          int unsigned symbol;
          lane_byte = parity * PlLaneBytes + n;
          codeword = lane_byte_codeword(lane_byte);
          symbol = lane_byte_symbol(lane, lane_byte);
          parity_s0[parity][codeword] ^= beat.data[lane][SymbolWidth*n+:SymbolWidth];
          parity_s1[parity][codeword] ^= scale(
              beat.data[lane][SymbolWidth*n+:SymbolWidth], LastSymbol - symbol
          );
        end
      end
    end

    beat_s0 = parity_s0[beat.index[0]];
    beat_s1 = parity_s1[beat.index[0]];
    if (beat.index[1]) begin
      for (int unsigned codeword = 0; codeword < PlCodewords; codeword++) begin
        beat_s1[codeword] = scale(beat_s1[codeword], FieldOrder - HalfFlitSymbols);
      end
    end
  end

  // Syndrome accumulation. The registers hold the finished syndromes for exactly one cycle
  // after the last beat, which is all the locate step needs.
  syndrome_t syndrome0;
  syndrome_t syndrome1;
  logic      syndrome_valid;

  always_ff @(posedge clk) begin
    if (take_beat) begin
      syndrome0 <= (beat.index == '0) ? beat_s0 : syndrome0 ^ beat_s0;
      syndrome1 <= (beat.index == '0) ? beat_s1 : syndrome1 ^ beat_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      syndrome_valid <= 1'b0;
    end else begin
      syndrome_valid <= flit_done;
    end
  end

  // Beat store. Beat 0 of the next flit lands while the correct step still reads this one,
  // so beat 0 is copied aside when the flit completes.
  pl_beat_t                                   early_beats       [EarlyBeats];
  pl_beat_t                                   first_beat_hold;
  logic     [LastBeatContent*SymbolWidth-1:0] last_beat_content;
  logic     [LastBeatContent*SymbolWidth-1:0] arriving_content;

  always_comb begin
    for (int unsigned b = LastBeatOffset; b < PlContentBytes; b++) begin
      arriving_content[SymbolWidth*(b-LastBeatOffset)+:SymbolWidth] =
          beat.data[content_lane(b)][SymbolWidth*(content_lane_byte(b)%PlLaneBytes)+:SymbolWidth];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < EarlyBeats; index++) begin
      if (take_beat && beat.index == 2'(index)) early_beats[index] <= beat.data;
    end
    if (flit_done) begin
      first_beat_hold   <= early_beats[0];
      last_beat_content <= arriving_content;
    end
  end

  // Locate
  logic      [PlCodewords-1:0] fix;
  logic      [PlCodewords-1:0] lost;
  position_t                   fix_symbol   [PlCodewords];
  syndrome_t                   fix_value;
  logic                        locate_valid;

  for (genvar j = 0; j < PlCodewords; j++) begin : g_locate
    logic          s0_zero;
    logic          s1_zero;
    logic    [8:0] log_distance;
    symbol_t       position;
    logic          in_range;

    assign s0_zero = syndrome0[j] == '0;
    assign s1_zero = syndrome1[j] == '0;
    assign log_distance = {1'b0, gf_log(syndrome1[j])} - {1'b0, gf_log(syndrome0[j])};

    // A negative difference wraps by adding 255, which is subtracting 1 from the low byte
    assign position = log_distance[8] ? log_distance[7:0] - 1'b1 : log_distance[7:0];
    assign in_range = position <= symbol_t'(LastSymbol);

    always_ff @(posedge clk) begin
      fix[j]        <= !s0_zero && !s1_zero && in_range;
      lost[j]       <= (s0_zero != s1_zero) || (!s0_zero && !in_range);
      fix_symbol[j] <= position_t'(LastSymbol) - position[PositionWidth-1:0];
      fix_value[j]  <= syndrome0[j];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      locate_valid <= 1'b0;
    end else begin
      locate_valid <= syndrome_valid;
    end
  end

  // Correct
  logic [PlContentWidth-1:0] received;
  logic [PlContentWidth-1:0] corrected_content;
  logic [PlLanes-1:0][CountWidth-1:0] lane_fixes;
  logic [CountWidth-1:0] lost_count;
  pl_beat_t held_beats[EarlyBeats];

  always_comb begin
    held_beats[0] = first_beat_hold;
    for (int unsigned index = 1; index < EarlyBeats; index++) begin
      held_beats[index] = early_beats[index];
    end

    for (int unsigned b = 0; b < PlContentBytes; b++) begin
      int unsigned lane;
      int unsigned lane_byte;
      int unsigned n;
      lane = content_lane(b);
      lane_byte = content_lane_byte(b);
      n = lane_byte % PlLaneBytes;
      if (b < LastBeatOffset) begin
        received[SymbolWidth*b+:SymbolWidth] =
            held_beats[lane_byte/PlLaneBytes][lane][SymbolWidth*n+:SymbolWidth];
      end else begin
        received[SymbolWidth*b+:SymbolWidth] =
            last_beat_content[SymbolWidth*(b-LastBeatOffset)+:SymbolWidth];
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < PlContentBytes; b++) begin
      int unsigned lane_byte;
      int unsigned codeword;
      position_t   symbol;
      lane_byte = content_lane_byte(b);
      codeword = lane_byte_codeword(lane_byte);
      symbol = position_t'(lane_byte_symbol(content_lane(b), lane_byte));
      corrected_content[SymbolWidth*b+:SymbolWidth] = received[SymbolWidth*b+:SymbolWidth];
      if (fix[codeword] && fix_symbol[codeword] == symbol) begin
        corrected_content[SymbolWidth*b+:SymbolWidth] ^= fix_value[codeword];
      end
    end
  end

  // Per-lane counts. Symbol s travels on lane s mod 4.
  always_comb begin
    lane_fixes = '0;
    lost_count = '0;
    for (int unsigned j = 0; j < PlCodewords; j++) begin
      for (int unsigned lane = 0; lane < PlLanes; lane++) begin
        if (fix[j] && fix_symbol[j][1:0] == 2'(lane)) lane_fixes[lane] += 1'b1;
      end
      lost_count += CountWidth'(lost[j]);
    end
  end

  // Outputs
  logic                                      flit_valid;
  logic [PlContentWidth-1:0]                 flit_content;
  logic                                      flit_fec_ok;
  logic [       PlLanes-1:0][CountWidth-1:0] stat_corrected;
  logic [    CountWidth-1:0]                 stat_uncorrectable;

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      flit_valid <= 1'b0;
    end else begin
      flit_valid <= locate_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (locate_valid) begin
      flit_content       <= corrected_content;
      flit_fec_ok        <= lost == '0;
      stat_corrected     <= lane_fixes;
      stat_uncorrectable <= lost_count;
    end
  end

  assign flit.valid         = flit_valid;
  assign flit.content       = flit_content;
  assign flit.fec_ok        = flit_fec_ok;
  assign stat.valid         = flit_valid;
  assign stat.corrected     = stat_corrected;
  assign stat.uncorrectable = stat_uncorrectable;

endmodule
