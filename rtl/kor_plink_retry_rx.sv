// Selective replay receiver. We mark every new DATA flit in a received map indexed by sequence
// number mod 128, place its slots, and move E past the run of received flits in the next cycle.
// A search over the rotated maps finds the oldest missing flit that is not yet requested, and a
// request for it is made once the header has carried the previous one. Coarse per-flit timers
// and an E watchdog clear requested marks so that a lost request or replay is asked for again.

module kor_plink_retry_rx
  import kor_pkg::*;
  import kor_plink_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
          kor_plink_rxhdr_if.retry_rx rxhdr,
          kor_plink_hdr_if.retry_rx   hdr,
          kor_plink_place_if.retry_rx place,
          kor_plink_link_if.retry_rx  link,
          kor_plink_reg_if.retry_rx   regs
);

  localparam int unsigned PositionWidth = $clog2(PlWindow);
  localparam int unsigned DistanceWidth = PositionWidth + 1;
  localparam int unsigned TickWidth = 15;
  localparam int unsigned ReplayCountWidth = 16;
  localparam int unsigned SlotPickWidth = $clog2(SlotsPerFlit);
  localparam pl_seq_t WindowSeq = pl_seq_t'(PlWindow);

  // A request expires on the third prescaler tick after it was made
  localparam logic [1:0] AgeExpired = 2'd2;

  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [DistanceWidth-1:0] distance_t;
  typedef logic [PlWindow-1:0] map_t;

  // Positions [first, first + length) of the circular map, length 0 to 128
  function automatic map_t span_mask(input position_t first, input distance_t length);
    position_t last;
    map_t      from_first;
    map_t      below_last;
    last = first + position_t'(length);
    from_first = ~((map_t'(1) << first) - map_t'(1));
    below_last = (map_t'(1) << last) - map_t'(1);
    if (length == '0) begin
      return '0;
    end
    if (length == distance_t'(PlWindow)) begin
      return '1;
    end
    if (first < last) begin
      return from_first & below_last;
    end
    return from_first | below_last;
  endfunction

  // Sequence state
  pl_seq_t expected;
  pl_seq_t ack_seq;
  pl_seq_t frontier;
  map_t received_map;
  map_t requested_map;
  logic [1:0] request_age[PlWindow];

  // Mark stage
  logic arrive;
  pl_seq_t seq_ahead;
  pl_seq_t seq_behind;
  pl_seq_t next_ahead;
  pl_seq_t frontier_ahead;
  pl_seq_t frontier_reach;
  position_t seq_position;
  map_t seq_onehot;
  logic in_window;
  logic behind_window;
  logic seq_error;
  logic next_error;
  logic protocol_error;
  logic flit_new;
  logic flit_duplicate;

  // Advance stage
  logic advance_go;
  logic gap_found;
  position_t gap_offset;
  distance_t advance_count;
  logic expected_moves;
  map_t advance_mask;

  // Search and request stages
  map_t window_mask;
  map_t candidates;
  logic candidate_found;
  position_t candidate_offset;
  logic candidate_valid;
  pl_seq_t candidate_seq;
  map_t candidate_onehot;
  logic write_event;
  logic fire;
  logic carried;
  pl_req_num_t req_number;
  pl_req_t req_newest;
  pl_req_t req_older;

  // Timers
  logic [TickWidth-1:0] tick_half;
  logic [TickWidth-1:0] tick_last;
  logic [TickWidth-1:0] tick_count;
  logic tick;
  map_t expire_mask;
  map_t expired;
  logic flit_missing;
  logic [ReplayCountWidth-1:0] replay_count;
  logic replay_expire;

  // Placement
  logic [SlotsPerFlit-1:0] pending;
  logic [SlotPickWidth-1:0] pick;
  logic [SlotsPerFlit-1:0][SlotWidth-1:0] slot_data;
  pl_desc_t [SlotsPerFlit-1:0] slot_desc;

  // Events
  logic event_data;
  logic event_duplicate;
  logic event_req_sent;
  logic event_req_timeout;
  logic event_replay_timeout;
  logic event_seq_error;

  // Classify
  assign arrive = rxhdr.valid && rxhdr.accepted && !link.flush;
  assign seq_ahead = rxhdr.header.seq - expected;
  assign seq_behind = expected - rxhdr.header.seq;
  assign next_ahead = rxhdr.header.next_seq - expected;
  assign frontier_ahead = frontier - expected;
  assign seq_position = rxhdr.header.seq[PositionWidth-1:0];
  assign seq_onehot = map_t'(1) << seq_position;

  assign in_window = seq_ahead < WindowSeq;
  assign behind_window = (seq_behind != '0) && (seq_behind <= WindowSeq);
  assign seq_error = rxhdr.header.is_data && !in_window && !behind_window;
  assign next_error = next_ahead > WindowSeq;
  assign protocol_error = arrive && (seq_error || next_error);

  assign flit_new = arrive && !protocol_error && rxhdr.header.is_data && in_window &&
      !received_map[seq_position];
  assign flit_duplicate = arrive && !protocol_error && rxhdr.header.is_data && !flit_new;

  // Frontier: the furthest of F, next_seq and seq + 1, as distances from E
  always_comb begin
    frontier_reach = frontier_ahead;
    if (next_ahead > frontier_reach) begin
      frontier_reach = next_ahead;
    end
    if (flit_new && (seq_ahead + 1'b1 > frontier_reach)) begin
      frontier_reach = seq_ahead + 1'b1;
    end
  end

  // Advance: E moves over the run of received bits that starts at E
  kor_plink_retry_rx_first #(
      .Width(PlWindow)
  ) u_gap_first (
      .bits  (~received_map),
      .start (expected[PositionWidth-1:0]),
      .found (gap_found),
      .offset(gap_offset)
  );

  assign advance_count  = gap_found ? distance_t'(gap_offset) : distance_t'(PlWindow);
  assign expected_moves = advance_go && (advance_count != '0);
  assign advance_mask   = advance_go ? span_mask(expected[PositionWidth-1:0], advance_count) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      advance_go <= 1'b0;
    end else begin
      advance_go <= flit_new;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      expected <= '0;
      ack_seq  <= '1;
      frontier <= '0;
    end else begin
      if (expected_moves) begin
        expected <= expected + pl_seq_t'(advance_count);
        ack_seq  <= expected + pl_seq_t'(advance_count) - 1'b1;
      end
      if (arrive && !protocol_error) begin
        frontier <= expected + frontier_reach;
      end
    end
  end

  // Search: oldest position in [E, F) that is neither received nor requested
  assign window_mask = span_mask(expected[PositionWidth-1:0], distance_t'(frontier_ahead));
  assign candidates  = window_mask & ~received_map & ~requested_map;

  kor_plink_retry_rx_first #(
      .Width(PlWindow)
  ) u_candidate_first (
      .bits  (candidates),
      .start (expected[PositionWidth-1:0]),
      .found (candidate_found),
      .offset(candidate_offset)
  );

  // A search result is used only if nothing else wrote the maps in its cycle or in the cycle
  // of the request. So the request always matches the state it is made from, without bypass.
  // A timer tick that expires no mark changes only the ages, which the search does not read,
  // so it must not block requests: at a REQUEST_TIMEOUT of 1 the tick comes every cycle.
  assign write_event = (rxhdr.valid && rxhdr.accepted) || advance_go || (|expired) ||
      replay_expire || link.retrain || link.flush;
  assign fire = candidate_valid && carried && !write_event;
  assign candidate_onehot = map_t'(1) << candidate_seq[PositionWidth-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      candidate_valid <= 1'b0;
    end else begin
      candidate_valid <= candidate_found && !write_event && !fire;
    end
  end

  always_ff @(posedge clk) begin
    candidate_seq <= expected + pl_seq_t'(candidate_offset);
  end

  // Requests. The next one waits until a header has sampled the newest.
  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      req_number <= '0;
      req_newest <= '0;
      req_older  <= '0;
      carried    <= 1'b1;
    end else if (fire) begin
      req_number <= req_number + 1'b1;
      req_older <= req_newest;
      req_newest <= '0;
      req_newest.valid <= 1'b1;
      req_newest.number <= req_number + 1'b1;
      req_newest.seq <= candidate_seq;
      carried <= 1'b0;
    end else if (hdr.sampled) begin
      carried <= 1'b1;
    end
  end

  // Request timer prescaler, half of REQUEST_TIMEOUT. The count may already be past a value
  // that software has just lowered, so the tick is taken at or beyond the last count.
  assign tick_half = TickWidth'(regs.request_timeout >> 1);
  assign tick_last = (tick_half == '0) ? '0 : tick_half - 1'b1;
  assign tick = link.link_ready && (tick_count >= tick_last);

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush || link.retrain || tick) begin
      tick_count <= '0;
    end else if (link.link_ready) begin
      tick_count <= tick_count + 1'b1;
    end
  end

  // Request ages
  always_comb begin
    for (int p = 0; p < PlWindow; p++) begin
      expire_mask[p] = requested_map[p] && (request_age[p] == AgeExpired);
    end
  end

  assign expired = tick ? expire_mask : '0;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PlWindow; p++) begin
      if (!rst_n || link.flush) begin
        request_age[p] <= '0;
      end else if (fire && candidate_onehot[p]) begin
        request_age[p] <= '0;
      end else if (tick && requested_map[p] && !expire_mask[p]) begin
        request_age[p] <= request_age[p] + 1'b1;
      end
    end
  end

  // Replay watchdog: E stuck while a flit is missing
  assign flit_missing = frontier != expected;
  assign replay_expire = link.link_ready && flit_missing && !expected_moves &&
      ({1'b0, replay_count} + 1'b1 >= {1'b0, regs.replay_timeout});

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush || link.retrain || expected_moves || !flit_missing || replay_expire)
    begin
      replay_count <= '0;
    end else if (link.link_ready) begin
      replay_count <= replay_count + 1'b1;
    end
  end

  // Map updates. The mark and the advance never meet, because flits are at least 4 cycles apart.
  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      received_map  <= '0;
      requested_map <= '0;
    end else begin
      received_map <= (received_map | (flit_new ? seq_onehot : '0)) & ~advance_mask;
      if (replay_expire || link.retrain) begin
        requested_map <= '0;
      end else begin
        requested_map <= (requested_map & ~advance_mask & ~expired &
                          ~(flit_new ? seq_onehot : '0)) | (fire ? candidate_onehot : '0);
      end
    end
  end

  // Placement, lowest pending slot first
  always_comb begin
    pick = '0;
    for (int k = SlotsPerFlit - 1; k >= 0; k--) begin
      if (pending[k]) begin
        pick = SlotPickWidth'(k);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      pending <= '0;
    end else if (flit_new) begin
      for (int k = 0; k < SlotsPerFlit; k++) begin
        pending[k] <= rxhdr.header.desc[k].slot.valid;
      end
    end else begin
      pending <= pending & ~(SlotsPerFlit'(1) << pick);
    end
  end

  always_ff @(posedge clk) begin
    if (flit_new) begin
      slot_data <= rxhdr.payload;
      slot_desc <= rxhdr.header.desc;
    end
  end

  assign place.valid = |pending && !link.flush;
  assign place.data = slot_data[pick];
  assign place.desc = slot_desc[pick];

  // Header fields
  assign hdr.ack = ack_seq;
  assign hdr.req_newest = req_newest;
  assign hdr.req_older = req_older;

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n || link.flush) begin
      event_data           <= 1'b0;
      event_duplicate      <= 1'b0;
      event_req_sent       <= 1'b0;
      event_req_timeout    <= 1'b0;
      event_replay_timeout <= 1'b0;
      event_seq_error      <= 1'b0;
    end else begin
      event_data           <= flit_new;
      event_duplicate      <= flit_duplicate;
      event_req_sent       <= fire;
      event_req_timeout    <= |expired;
      event_replay_timeout <= replay_expire;
      event_seq_error      <= protocol_error;
    end
  end

  assign regs.rx_data = event_data;
  assign regs.rx_duplicate = event_duplicate;
  assign regs.rx_req_sent = event_req_sent;
  assign regs.rx_req_timeout = event_req_timeout;
  assign regs.rx_replay_timeout = event_replay_timeout;
  assign regs.rx_seq_error = event_seq_error;
  assign link.rx_protocol_error = event_seq_error;

endmodule
