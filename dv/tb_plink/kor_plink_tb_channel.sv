// One direction of the package link channel model.
// We follow the TX stream by its training sets to find flit mode and the beat 0 of every flit,
// decode each header, and apply the chosen and random faults to the clean TX words. The faulted
// words then go through the delay line, the per-lane skew and the optional lane reversal, and
// one line per flit goes to the flit log of the run.

module kor_plink_tb_channel
  import kor_plink_tb_pkg::*;
#(
    parameter string Name = "ab",
    parameter string Side = "A",
    parameter int unsigned LineDepth = 1024
) (
    input  logic                 clk,
    input  logic                 tx_rst_n,
    input  logic [         63:0] cycle,
    input  logic [TbPhyBits-1:0] tx_data,
    output logic [TbPhyBits-1:0] rx_data,
    output logic [  TbLanes-1:0] rx_lock,

    // Shape, per TX lane
    input logic [          9:0] delay,
    input logic [TbLanes*6-1:0] skew,
    input logic                 reversed,

    // Random faults
    input logic [          63:0] seed,
    input logic [TbLanes*32-1:0] ber,
    input logic [          31:0] loss_rate,

    // Lane faults, per TX lane
    input logic [TbLanes-1:0] dead_mask,
    input logic [TbLanes-1:0] freeze_mask,
    input logic [TbLanes-1:0] lock_low,
    input logic [TbLanes-1:0] lock_drop_mask,
    input logic [       15:0] lock_drop_cycles,
    input logic               lock_drop_go,

    // Chosen flits
    input  logic [TbRules*TbRuleBits-1:0] rules,
    input  logic [           TbRules-1:0] rule_go,
    output logic [        TbRules*16-1:0] rule_hits,
    output logic [        TbRules*64-1:0] rule_cycle,

    // Counts of the TX stream
    output logic                  flit_mode,
    output logic [          15:0] mode_entries,
    output logic [          63:0] mode_cycle,
    output logic [          31:0] flit_index,
    output logic [          63:0] flits,
    output logic [          63:0] data_flits,
    output logic [          63:0] replay_flits,
    output logic [          63:0] nop_flits,
    output logic [          63:0] lost_flits,
    output logic [          63:0] hit_flits,
    output logic [           9:0] last_seq,
    output logic [TbLanes*32-1:0] error_bits
);

  localparam int unsigned IndexWidth = $clog2(LineDepth);
  localparam int unsigned HeaderBits = 2 * TbLaneBits;

  typedef logic [TbLaneBits-1:0] lane_word_t;

  pl_tb_rule_t rule[TbRules];

  // TX stream tracking
  lane_word_t recent[3];
  logic [7:0] start_timer;
  logic in_flit;
  logic [1:0] beat;
  logic [31:0] next_index;
  logic set_seen;
  logic [39:0] set_fields;
  logic marker_now;
  logic flit_now;
  logic [1:0] beat_now;
  logic first_beat;
  logic tracked;
  logic [31:0] index_now;

  // Rules
  logic [TbRules-1:0] rule_seen_go;
  logic [TbRules-1:0] armed;
  logic [15:0] match_count[TbRules];
  logic [TbRules-1:0] match;
  logic [TbRules-1:0] fire;
  logic [TbRules-1:0] active_q;
  logic [TbRules-1:0] active;
  logic lose_random_q;
  logic lose_random;
  logic lose_now;

  // Flit being sent
  logic [HeaderBits-1:0] header_q;
  logic [63:0] start_cycle_q;
  logic [TbRules-1:0] applied_q;
  logic lost_q;
  logic [15:0] random_bits_q;
  logic nonzero_q;

  // Faults
  logic [63:0] random_state[TbLanes];
  logic [63:0] loaded_seed;
  logic [63:0] loss_state;
  lane_word_t flip[TbLanes];
  lane_word_t faulted[TbLanes];
  lane_word_t frozen[TbLanes];
  logic [TbLanes-1:0] random_error;
  logic lock_drop_seen;
  logic [15:0] lock_drop_left;
  logic [TbLanes-1:0] lock_drop_lanes;

  // Delay line
  logic [TbPhyBits-1:0] line[LineDepth];
  logic [IndexWidth-1:0] write_index;

  integer log_file;
  bit log_beats;
  logic tx_rst_q;
  logic tx_live;
  logic [TbPhyBits-1:0] sent_q[3];
  logic [TbPhyBits-1:0] faulted_q[3];
  logic [TbPhyBits-1:0] faulted_flat;
  logic dead_q;
  logic frozen_q;

  function automatic logic [63:0] xorshift(input logic [63:0] state);
    logic [63:0] next;
    next = state ^ (state << 13);
    next = next ^ (next >> 7);
    next = next ^ (next << 17);
    return next;
  endfunction

  function automatic logic [31:0] word_threshold(input logic [31:0] rate);
    logic [39:0] product;
    product = 40'(rate) * 40'(TbLaneBits);
    return product > 40'hFFFF_FFFF ? 32'hFFFF_FFFF : product[31:0];
  endfunction

  function automatic string injection_text(
      input logic [TbRules-1:0] applied, input pl_tb_rule_t rules_now[TbRules], input logic lost,
      input logic [15:0] random_bits, input logic dead, input logic frozen_lane);
    string text;
    text = "";
    for (int r = 0; r < TbRules; r++) begin
      if (applied[r] && rules_now[r].byte_en != '0) text = {text, ",bytes"};
      if (applied[r] && rules_now[r].burst_en) text = {text, ",burst"};
    end
    if (lost) text = {text, ",loss"};
    if (random_bits != 0) text = {text, ",ber"};
    if (dead) text = {text, ",dead"};
    if (frozen_lane) text = {text, ",frozen"};
    return text == "" ? "none" : text.substr(1, text.len() - 1);
  endfunction

  for (genvar r = 0; r < TbRules; r++) begin : g_rule
    assign rule[r] = rules[r*TbRuleBits+:TbRuleBits];
  end

  initial begin
    recent = '{default: '0};
    start_timer = '0;
    in_flit = 1'b0;
    beat = '0;
    next_index = '0;
    rule_seen_go = '0;
    armed = '0;
    match_count = '{default: '0};
    active_q = '0;
    lose_random_q = 1'b0;
    header_q = '0;
    start_cycle_q = '0;
    applied_q = '0;
    lost_q = 1'b0;
    random_bits_q = '0;
    nonzero_q = 1'b0;
    loaded_seed = '0;
    loss_state = 64'h1;
    frozen = '{default: '0};
    lock_drop_seen = 1'b0;
    lock_drop_left = '0;
    lock_drop_lanes = '0;
    write_index = '0;
    rx_data = '0;
    rule_hits = '0;
    rule_cycle = '0;
    mode_entries = '0;
    mode_cycle = '0;
    flit_index = '0;
    flits = '0;
    data_flits = '0;
    replay_flits = '0;
    nop_flits = '0;
    lost_flits = '0;
    hit_flits = '0;
    last_seq = '0;
    error_bits = '0;
    for (int lane = 0; lane < TbLanes; lane++) begin
      random_state[lane] = 64'h1;
    end
    // A wire carries no unknown value, so words never sent arrive as zeros
    for (int index = 0; index < LineDepth; index++) begin
      line[index] = '0;
    end
    tx_rst_q = 1'b0;
    dead_q = 1'b0;
    frozen_q = 1'b0;
    log_beats = $test$plusargs("FLIT_LOG_BEATS");
    log_file = $fopen($sformatf("flits_%s.log", Name), "w");
  end

  final $fclose(log_file);

  // phy_tx_data is registered, so in the first cycle of a reset it still carries the beat
  // sent before it, and a flit whose last beat falls there reaches the far side whole
  assign tx_live = tx_rst_n || tx_rst_q;

  // Training sets and flit framing
  always_comb begin
    logic [7:0] check;
    logic [2:0] state;
    set_fields = recent[1][39:0];
    check = set_fields[7:0] ^ set_fields[15:8] ^ set_fields[23:16] ^ set_fields[31:24] ^ 8'hA5;
    state = set_fields[18:16];
    set_seen = recent[2] == TbTsMarkerWord && recent[0] == ~TbTsMarkerWord &&
        tx_data[TbLaneBits-1:0] == recent[1] && set_fields[39:32] == check && state >= 3'd1 &&
        state <= 3'd3;

    marker_now = 1'b1;
    for (int lane = 0; lane < TbLanes; lane++) begin
      if (tx_data[lane*TbLaneBits+:TbLaneBits] != TbTsMarkerWord) marker_now = 1'b0;
    end
    flit_now = tx_live && (start_timer == 8'd1 || in_flit);
    beat_now = start_timer == 8'd1 ? 2'd0 : beat;
    first_beat = flit_now && beat_now == 2'd0 && !marker_now;
    tracked = flit_now && !(beat_now == 2'd0 && marker_now);
    index_now = start_timer == 8'd1 ? '0 : next_index;
  end

  // Rule matching at beat 0, on the clean header
  always_comb begin
    logic kind;
    logic replay;
    logic [9:0] seq;
    kind = tx_data[0];
    replay = tx_data[1];
    seq = tx_data[17:8];
    // A rule being loaded in this cycle takes no flit
    for (int r = 0; r < TbRules; r++) begin
      if (rule_go[r] != rule_seen_go[r]) begin
        match[r] = 1'b0;
      end else if (rule[r].by_count) begin
        match[r] = armed[r] && first_beat && index_now == rule[r].count;
      end else begin
        match[r] = armed[r] && first_beat && (!rule[r].kind_en || kind == rule[r].kind) &&
            (!rule[r].seq_en || seq == rule[r].seq) &&
            (!rule[r].replay_en || replay == rule[r].replay);
      end
      fire[r] = match[r] && match_count[r] >= rule[r].skip;
    end
    active = first_beat ? fire : (tracked ? active_q : '0);
    lose_random = first_beat ? loss_state[31:0] < loss_rate : tracked && lose_random_q;
    lose_now = lose_random;
    for (int r = 0; r < TbRules; r++) begin
      if (active[r] && rule[r].lose) lose_now = 1'b1;
    end
  end

  // Flip masks of the current beat
  always_comb begin
    int unsigned q;
    int unsigned position;
    int unsigned first;
    int unsigned last;
    lane_word_t  word;

    // A word gets at most one random bit error, with 160 times the bit rate, which is
    // exact to within the square of that rate
    for (int lane = 0; lane < TbLanes; lane++) begin
      flip[lane] = '0;
      random_error[lane] = random_state[lane][31:0] < word_threshold(ber[lane*32+:32]);
      if (random_error[lane]) begin
        flip[lane][32'(random_state[lane][55:40])%TbLaneBits] = 1'b1;
      end
    end

    for (int r = 0; r < TbRules; r++) begin
      for (int index = 0; index < TbRuleBytes; index++) begin
        q = 32'(rule[r].byte_q[index]);
        if (active[r] && rule[r].byte_en[index] && q / TbLaneBytes == 32'(beat_now)) begin
          flip[rule[r].byte_lane[index]][8*(q%TbLaneBytes)+:8] ^= rule[r].byte_value[index];
        end
      end
      first = 32'(rule[r].burst_offset);
      last  = first + 32'(rule[r].burst_length) - 1;
      for (int bit_index = 0; bit_index < TbLaneBits; bit_index++) begin
        position = TbLaneBits * 32'(beat_now) + 32'(bit_index);
        if (active[r] && rule[r].burst_en && rule[r].burst_length != 0 && position >= first &&
            position <= last) begin
          if (!rule[r].burst_random || position == first || position == last) begin
            flip[rule[r].burst_lane][bit_index] ^= 1'b1;
          end else begin
            flip[rule[r].burst_lane][bit_index] ^= random_state[rule[r].burst_lane][bit_index%64];
          end
        end
      end
    end

    // Equal errors on symbols 0 and 1 of codeword 0 give S0 = 0 and S1 != 0, which no
    // decoder can take for one bad byte
    if (lose_now && beat_now == 2'd0) begin
      flip[0][7:0] ^= 8'hFF;
      flip[1][7:0] ^= 8'hFF;
    end

    for (int lane = 0; lane < TbLanes; lane++) begin
      word = tx_data[lane*TbLaneBits+:TbLaneBits] ^ flip[lane];
      if (dead_mask[lane]) begin
        word = {random_state[lane][31:0], random_state[lane], ~random_state[lane]};
      end else if (freeze_mask[lane]) begin
        word = frozen[lane];
      end
      faulted[lane] = word;
    end
  end

  always_comb begin
    for (int lane = 0; lane < TbLanes; lane++) begin
      faulted_flat[lane*TbLaneBits+:TbLaneBits] = faulted[lane];
    end
  end

  // One line per flit in the format of the protocol checker of the reference model, called
  // in beat 3. The received beats are given for every flit with an injection, so that the
  // checker can judge it, and the sent beats on request.
  task automatic log_flit();
    int unsigned late_skew;
    string line_text;
    string injections;
    logic [15:0] random_bits;
    logic dead;
    logic frozen_lane;
    late_skew = 0;
    for (int lane = 0; lane < TbLanes; lane++) begin
      if (32'(skew[lane*6+:6]) > late_skew) late_skew = 32'(skew[lane*6+:6]);
    end
    random_bits = random_bits_q + 16'($countones(random_error));
    dead = dead_q || dead_mask != '0;
    frozen_lane = frozen_q || freeze_mask != '0;
    injections = injection_text(applied_q, rule, lost_q, random_bits, dead, frozen_lane);
    line_text = $sformatf(
        "F %0d %s %080h rxc=%0d inj=%s",
        start_cycle_q,
        Side,
        header_q,
        start_cycle_q + 3 + 64'(delay) + 64'(late_skew),
        injections
    );
    if (injections != "none") begin
      line_text = {
        line_text,
        $sformatf(
            " rx=%0160h:%0160h:%0160h:%0160h",
            faulted_q[0],
            faulted_q[1],
            faulted_q[2],
            faulted_flat
        )
      };
    end
    if (log_beats) begin
      line_text = {
        line_text,
        $sformatf(" tx=%0160h:%0160h:%0160h:%0160h", sent_q[0], sent_q[1], sent_q[2], tx_data)
      };
    end
    $fdisplay(log_file, "%s", line_text);
    $fflush(log_file);
  endtask

  always @(posedge clk) begin
    // Random streams, reloaded when the seed changes
    for (int lane = 0; lane < TbLanes; lane++) begin
      if (seed != loaded_seed) begin
        random_state[lane] <= seed ^ (64'h9E37_79B9_7F4A_7C15 * 64'(lane + 1)) ^ 64'h1;
      end else begin
        random_state[lane] <= xorshift(random_state[lane]);
      end
      if (random_error[lane]) begin
        error_bits[lane*32+:32] <= error_bits[lane*32+:32] + 1;
      end
      if (!freeze_mask[lane]) frozen[lane] <= faulted[lane];
    end
    loaded_seed <= seed;
    if (seed != loaded_seed) loss_state <= seed ^ 64'hD1B5_4A32_D192_ED03;
    else if (first_beat) loss_state <= xorshift(loss_state);

    // TX framing
    recent[2] <= recent[1];
    recent[1] <= recent[0];
    recent[0] <= tx_data[TbLaneBits-1:0];
    if (!tx_live) begin
      start_timer <= '0;
      in_flit <= 1'b0;
      beat <= '0;
    end else begin
      // A set after a countdown set means the countdown was abandoned, so no flit follows
      if (!in_flit && set_seen && set_fields[18:16] == TbTsCountdown) begin
        start_timer <= 8'(4 * set_fields[23:20] + 1);
      end else if (!in_flit && set_seen) begin
        start_timer <= '0;
      end else if (start_timer != 0) begin
        start_timer <= start_timer - 1;
      end
      if (tracked) begin
        in_flit <= 1'b1;
        beat <= beat_now + 2'd1;
      end else if (flit_now) begin
        in_flit <= 1'b0;
        beat <= '0;
      end
    end
    // A TX that goes back to Ready after its last countdown set sends a marker where beat 0
    // would be, and that is no flit mode entry
    if (start_timer == 8'd1 && tracked) begin
      mode_entries <= mode_entries + 1;
      mode_cycle   <= cycle;
    end

    // Rule arming and hits
    for (int r = 0; r < TbRules; r++) begin
      if (rule_go[r] != rule_seen_go[r]) begin
        armed[r] <= 1'b1;
        match_count[r] <= '0;
        rule_hits[r*16+:16] <= '0;
      end else if (match[r]) begin
        if (match_count[r] != 16'hFFFF) match_count[r] <= match_count[r] + 1;
        if (fire[r] && !rule[r].every) armed[r] <= 1'b0;
      end
      if (fire[r]) begin
        rule_hits[r*16+:16]  <= rule_hits[r*16+:16] + 1;
        rule_cycle[r*64+:64] <= cycle;
      end
    end
    rule_seen_go <= rule_go;

    // Flit record, kept from beat 0 and written out after beat 3
    if (tracked) begin
      if (beat_now != 2'd3) begin
        sent_q[beat_now] <= tx_data;
        faulted_q[beat_now] <= faulted_flat;
      end
      dead_q   <= (first_beat ? 1'b0 : dead_q) || dead_mask != '0;
      frozen_q <= (first_beat ? 1'b0 : frozen_q) || freeze_mask != '0;
      if (first_beat) begin
        header_q <= tx_data[HeaderBits-1:0];
        start_cycle_q <= cycle;
        applied_q <= active;
        active_q <= active;
        lose_random_q <= lose_random;
        lost_q <= lose_now;
        random_bits_q <= 16'($countones(random_error));
        nonzero_q <= tx_data != '0;
        next_index <= index_now + 1;
        flit_index <= index_now;
      end else begin
        random_bits_q <= random_bits_q + 16'($countones(random_error));
        if (tx_data != '0) nonzero_q <= 1'b1;
      end
      if (beat_now == 2'd3) begin
        if (!nonzero_q && tx_data == '0) begin
          // A disabled sender sends zeros, and an all-zero flit fails its CRC, so this
          // is the end of flit mode rather than a flit
          in_flit <= 1'b0;
          beat <= '0;
        end else begin
          flits <= flits + 1;
          if (header_q[0]) data_flits <= data_flits + 1;
          else nop_flits <= nop_flits + 1;
          if (header_q[0] && header_q[1]) replay_flits <= replay_flits + 1;
          if (header_q[0] && !header_q[1]) last_seq <= header_q[17:8];
          if (lost_q) lost_flits <= lost_flits + 1;
          if (applied_q != '0 || lost_q || random_bits_q != 0 ||
              random_error != '0 || dead_mask != '0 || freeze_mask != '0) begin
            hit_flits <= hit_flits + 1;
          end
          log_flit();
        end
      end
    end

    // The checker takes a reset of the sender as a cold restart
    tx_rst_q <= tx_rst_n;
    if (tx_rst_q && !tx_rst_n) $fdisplay(log_file, "R %0d cold", cycle);

    // Lock drop window
    if (lock_drop_go != lock_drop_seen) begin
      lock_drop_seen  <= lock_drop_go;
      lock_drop_left  <= lock_drop_cycles;
      lock_drop_lanes <= lock_drop_mask;
    end else if (lock_drop_left != 0) begin
      lock_drop_left <= lock_drop_left - 1;
    end

    // Delay line with per-lane skew and reversal
    for (int lane = 0; lane < TbLanes; lane++) begin
      line[write_index][lane*TbLaneBits+:TbLaneBits] <= faulted[lane];
    end
    write_index <= write_index + 1;
    for (int rx_lane = 0; rx_lane < TbLanes; rx_lane++) begin
      int unsigned source_lane;
      int unsigned total;
      logic [IndexWidth-1:0] read_index;
      source_lane = reversed ? TbLanes - 1 - rx_lane : rx_lane;
      total = 32'(delay) + 32'(skew[source_lane*6+:6]);
      read_index = write_index - IndexWidth'(total - 1);
      if (total <= 1) begin
        rx_data[rx_lane*TbLaneBits+:TbLaneBits] <= faulted[source_lane];
      end else begin
        rx_data[rx_lane*TbLaneBits+:TbLaneBits] <=
            line[read_index][source_lane*TbLaneBits+:TbLaneBits];
      end
    end
  end

  always_comb begin
    for (int rx_lane = 0; rx_lane < TbLanes; rx_lane++) begin
      logic [1:0] source_lane;
      source_lane = reversed ? 2'(TbLanes - 1 - rx_lane) : 2'(rx_lane);
      rx_lock[rx_lane] = !(dead_mask[source_lane] || lock_low[source_lane] ||
                           (lock_drop_lanes[source_lane] && lock_drop_left != 0));
    end
  end

  assign flit_mode = in_flit;

  // The line must hold the longest lane
  always @(posedge clk) begin
    for (int lane = 0; lane < TbLanes; lane++) begin
      if (32'(delay) + 32'(skew[lane*6+:6]) >= LineDepth) begin
        $error("%m: delay %0d plus skew %0d exceeds the line", delay, skew[lane*6+:6]);
      end
    end
  end

endmodule
