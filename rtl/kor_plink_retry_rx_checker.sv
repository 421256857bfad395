// Sequence, map, placement and request invariants of the retry receiver

module kor_plink_retry_rx_checker
  import kor_pkg::*;
  import kor_plink_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic                          retrain,
    input logic                          rx_valid,
    input logic                          rx_accepted,
    input logic                          rx_is_data,
    input pl_seq_t                       rx_seq,
    input pl_seq_t                       rx_next_seq,
    input pl_desc_t [  SlotsPerFlit-1:0] rx_desc,
    input logic     [PlPayloadWidth-1:0] rx_payload,
    input logic                          sampled,
    input pl_seq_t                       ack,
    input pl_req_t                       req_newest,
    input pl_req_t                       req_older,
    input logic                          place_valid,
    input logic     [     SlotWidth-1:0] place_data,
    input pl_desc_t                      place_desc,
    input pl_seq_t                       expected,
    input pl_seq_t                       frontier,
    input logic     [      PlWindow-1:0] received_map,
    input logic     [      PlWindow-1:0] requested_map,
    input logic                          advance_go,
    input logic                          flit_new,
    input logic                          fire,
    input pl_seq_t                       candidate_seq
);

  localparam int unsigned PositionWidth = $clog2(PlWindow);
  localparam pl_seq_t WindowSeq = pl_seq_t'(PlWindow);

  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [PlWindow-1:0] map_t;

  // Circular positions [first, first + length), written as a plain loop on purpose so that it
  // shares nothing with the design
  function automatic map_t positions_between(input pl_seq_t first, input pl_seq_t length);
    map_t mask;
    mask = '0;
    for (int k = 0; k < PlWindow; k++) begin
      if (pl_seq_t'(k) < length) begin
        mask[position_t'(first+pl_seq_t'(k))] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Our own view of the arrivals
  pl_seq_t                                     arrival_ahead;
  pl_seq_t                                     arrival_behind;
  pl_seq_t                                     arrival_next;
  position_t                                   arrival_position;
  logic                                        arrival_error;
  logic                                        arrival_in_window;
  logic                                        arrival_fresh;
  map_t                                        arrived;
  pl_seq_t                                     expected_last;
  map_t                                        passed;
  map_t                                        window;

  // Expected placements
  logic      [SlotsPerFlit-1:0]                expected_pending;
  logic      [SlotsPerFlit-1:0][SlotWidth-1:0] expected_data;
  pl_desc_t  [SlotsPerFlit-1:0]                expected_desc;
  int                                          expected_slot;

  // Requests
  logic                                        sampled_since;
  logic                                        flit_gap;
  logic                                        fire_last;
  logic                                        held_last;
  pl_req_t                                     newest_last;
  pl_req_t                                     older_last;
  pl_seq_t                                     candidate_last;

  assign arrival_ahead = rx_seq - expected;
  assign arrival_behind = expected - rx_seq;
  assign arrival_next = rx_next_seq - expected;
  assign arrival_position = rx_seq[PositionWidth-1:0];
  assign arrival_error = (arrival_next > WindowSeq) || (rx_is_data &&
      arrival_ahead >= WindowSeq && (arrival_behind == '0 || arrival_behind > WindowSeq));
  assign arrival_in_window = rx_valid && rx_accepted && !flush && !arrival_error &&
      rx_is_data && arrival_ahead < WindowSeq;
  assign arrival_fresh = arrival_in_window && !arrived[arrival_position];

  // Positions E passed since last cycle, and the window [E, F)
  assign passed = positions_between(expected_last, expected - expected_last);
  assign window = positions_between(expected, frontier - expected);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      arrived       <= '0;
      expected_last <= '0;
    end else begin
      arrived <= (arrived & ~passed) | (arrival_in_window ? (map_t'(1) << arrival_position) : '0);
      expected_last <= expected;
    end
  end

  // Slots of every fresh flit, in slot order
  always_comb begin
    expected_slot = 0;
    for (int k = SlotsPerFlit - 1; k >= 0; k--) begin
      if (expected_pending[k]) begin
        expected_slot = k;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      expected_pending <= '0;
    end else if (arrival_fresh) begin
      for (int k = 0; k < SlotsPerFlit; k++) begin
        expected_pending[k] <= rx_desc[k].slot.valid;
      end
      expected_data <= rx_payload;
      expected_desc <= rx_desc;
    end else if (place_valid) begin
      expected_pending[expected_slot] <= 1'b0;
    end
  end

  // A header sampled the newest request since it was made
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sampled_since <= 1'b1;
    end else if (fire) begin
      sampled_since <= 1'b0;
    end else if (sampled) begin
      sampled_since <= 1'b1;
    end
  end

  // Request registers of the last cycle
  always_ff @(posedge clk) begin
    fire_last      <= rst_n && !flush && fire;
    held_last      <= rst_n && !flush && !fire;
    newest_last    <= req_newest;
    older_last     <= req_older;
    candidate_last <= candidate_seq;
  end

  // Arrivals
  flit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |=> !rx_valid [* 3])
  else $error("flits less than 4 cycles apart");

  mark_matches_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) flit_new == arrival_fresh)
  else $error("new flit decision differs from the arrivals seen");

  mark_not_with_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !(flit_new && advance_go))
  else $error("mark and advance in one cycle");

  // Placement
  no_place_received :
  assert property (@(posedge clk) !rst_n || !(place_valid && expected_pending == '0));

  place_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      place_valid |-> place_desc == expected_desc[expected_slot] &&
      place_data == expected_data[expected_slot])
  else $error("slot placed out of order or with the wrong content");

  place_without_gap :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      expected_pending != '0 |-> place_valid)
  else $error("placement of a flit stalled");

  place_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n) place_valid |-> place_desc.slot.valid)
  else $error("empty slot placed");

  // Sequence state
  ack_in_order :
  assert property (@(posedge clk) !rst_n || (ack == expected - 1'b1 && (passed & ~arrived) == '0));

  frontier_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) pl_seq_t'(frontier - expected) <= WindowSeq)
  else $error("E passed the frontier");

  expected_not_received :
  assert property (@(posedge clk) disable iff (!rst_n)
      !advance_go |-> !received_map[expected[PositionWidth-1:0]])
  else $error("received bit set at E");

  maps_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (received_map & ~window) == '0 && (requested_map & ~window) == '0)
  else $error("map bit outside [E, F)");

  received_arrived :
  assert property (@(posedge clk) disable iff (!rst_n) (received_map & ~arrived) == '0)
  else $error("received bit without an accepted flit");

  requested_missing :
  assert property (@(posedge clk) disable iff (!rst_n) (requested_map & received_map) == '0)
  else $error("requested flit already received");

  // Requests
  assign flit_gap = !received_map[candidate_seq[PositionWidth-1:0]] &&
      !requested_map[candidate_seq[PositionWidth-1:0]] &&
      !arrived[candidate_seq[PositionWidth-1:0]] &&
      pl_seq_t'(candidate_seq - expected) < pl_seq_t'(frontier - expected);

  request_missing :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> flit_gap)
  else $error("request for seq %0d, which is not missing or already requested", candidate_seq);

  request_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> (positions_between(
      expected, candidate_seq - expected
  ) & window & ~received_map & ~requested_map) == '0)
  else $error("request for seq %0d skips an older missing flit", candidate_seq);

  request_carried :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> sampled_since)
  else $error("new request before a header carried the previous one");

  request_numbered :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_last |-> req_newest.valid && req_newest.number == newest_last.number + 1'b1 &&
      req_newest.seq == candidate_last && req_older == newest_last)
  else $error("request not numbered in sequence");

  request_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_older.valid |-> req_newest.valid && req_newest.number == req_older.number + 1'b1)
  else $error("older and newest requests not consecutive");

  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_last |-> req_newest == newest_last && req_older == older_last)
  else $error("request changed without a new request");

  // A warm retrain clears every requested mark
  retrain_clears :
  assert property (@(posedge clk) disable iff (!rst_n) retrain |=> requested_map == '0)
  else $error("requested marks kept over a retrain");

endmodule

bind kor_plink_retry_rx kor_plink_retry_rx_checker u_retry_rx_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (link.flush),
    .retrain      (link.retrain),
    .rx_valid     (rxhdr.valid),
    .rx_accepted  (rxhdr.accepted),
    .rx_is_data   (rxhdr.header.is_data),
    .rx_seq       (rxhdr.header.seq),
    .rx_next_seq  (rxhdr.header.next_seq),
    .rx_desc      (rxhdr.header.desc),
    .rx_payload   (rxhdr.payload),
    .sampled      (hdr.sampled),
    .ack          (hdr.ack),
    .req_newest   (hdr.req_newest),
    .req_older    (hdr.req_older),
    .place_valid  (place.valid),
    .place_data   (place.data),
    .place_desc   (place.desc),
    .expected     (expected),
    .frontier     (frontier),
    .received_map (received_map),
    .requested_map(requested_map),
    .advance_go   (advance_go),
    .flit_new     (flit_new),
    .fire         (fire),
    .candidate_seq(candidate_seq)
);
