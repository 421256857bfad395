// Repair candidate widths, TX switch placement and late requests of the sideband engine

module kor_sideband_checker
  import kor_pkg::*;
#(
    parameter int unsigned NumLanes = 18,
    parameter bit          SpareEn  = 1'b1
) (
    input logic              clk,
    input logic              rst_n,
    input lane_mask_t        candidate,
    input logic              full_ok,
    input logic              half_ok,
    input logic              restart,
    input logic              request_taken,
    input logic       [15:0] request_flit,
    input logic              request_half,
    input logic              tx_handoff,
    input logic       [15:0] tx_flit_count,
    input logic              tx_half,
    input logic              tx_map_ready,
    input logic              tx_load,
    input logic              tx_switch,
    input logic              retrain,
    input logic              repair_started
);

  localparam int unsigned HalfLanes = NumLanes / 2;

  // Healthy lanes of the candidate mask, counted apart from the package functions
  lane_mask_t  low_lanes;
  lane_mask_t  high_lanes;
  int unsigned low_healthy;
  int unsigned high_healthy;

  always_comb begin
    low_lanes  = '0;
    high_lanes = '0;
    for (int p = 0; p < NumLanes; p++) begin
      if (p < HalfLanes) low_lanes[p] = 1'b1;
      else high_lanes[p] = 1'b1;
    end
  end

  assign low_healthy  = $countones(~candidate & low_lanes);
  assign high_healthy = $countones(~candidate & high_lanes);

  // Formal twins: healthy lane counts
  full_ok_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      full_ok == (low_healthy + high_healthy >= LogicalLanes))
  else $error("full-width check wrong for failed mask %h", candidate);

  half_ok_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) half_ok == (SpareEn &&
      (low_healthy >= LogicalLanes / 2 || high_healthy >= LogicalLanes / 2)))
  else $error("half-width check wrong for failed mask %h", candidate);

  // Switch flit of the request taken last
  // The next flit to hand off is F. A request is in time when N is 2 to 32767 flits past F, and
  // a late one of the TX width in force goes out at F + 2 (full) or F + 1 (half).
  logic [15:0] next_flit;
  logic [15:0] ahead;
  logic        in_time;
  logic        width_change;
  logic        pending_q;
  logic        in_time_q;
  logic [15:0] switch_flit_q;

  assign next_flit = tx_flit_count + 16'(tx_handoff);
  assign ahead = request_flit - next_flit;
  assign in_time = ahead >= 16'd2 && ahead < 16'h8000;
  assign width_change = request_half != tx_half;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      pending_q <= 1'b0;
      in_time_q <= 1'b0;
    end else if (request_taken && (in_time || !width_change)) begin
      pending_q     <= 1'b1;
      in_time_q     <= in_time;
      switch_flit_q <= in_time ? request_flit : next_flit + (tx_half ? 16'd1 : 16'd2);
    end else if (tx_switch) begin
      pending_q <= 1'b0;
    end
  end

  tx_switch_requested :
  assert property (@(posedge clk) disable iff (!rst_n) tx_switch |-> pending_q)
  else $error("TX switch at flit %0d with no request pending", $sampled(tx_flit_count));

  tx_switch_on_switch_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_switch && pending_q && in_time_q |-> tx_flit_count == switch_flit_q)
  else
    $error(
        "TX switch at flit %0d, agreed flit %0d", $sampled(tx_flit_count), $sampled(switch_flit_q)
    );

  tx_switch_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_handoff && !restart && pending_q && in_time_q && tx_flit_count == switch_flit_q |->
      tx_switch)
  else $error("no TX switch at the agreed flit %0d", $sampled(switch_flit_q));

  tx_late_switch_on_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_switch && pending_q && !in_time_q |-> tx_flit_count == switch_flit_q)
  else
    $error(
        "late TX switch at flit %0d, due at %0d", $sampled(tx_flit_count), $sampled(switch_flit_q)
    );

  tx_late_switch_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_handoff && !restart && pending_q && !in_time_q && tx_flit_count == switch_flit_q |->
      tx_switch)
  else $error("no late TX switch at flit %0d", $sampled(switch_flit_q));

  // A late width change is never applied and retrains in the next cycle
  tx_late_width_retrains :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_taken && !restart && !in_time && width_change |=> retrain && !tx_load)
  else $error("late width change to switch flit %0d applied or not retrained", $past(request_flit));

  // Every TX switch finds the map settled, in time or late
  tx_switch_map_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tx_switch |-> tx_map_ready)
  else $error("TX switch at flit %0d before the TX map is ready", $sampled(tx_flit_count));

  // Without spares a threshold event starts nothing
  if (!SpareEn) begin : g_spares_off
    no_repair_without_spares :
    assert property (@(posedge clk) disable iff (!rst_n) !repair_started);
  end

endmodule

bind kor_sideband kor_sideband_checker #(
    .NumLanes(NumLanes),
    .SpareEn (SpareEn)
) u_sideband_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .candidate     (candidate_q),
    .full_ok       (full_ok),
    .half_ok       (half_ok),
    .restart       (restart),
    .request_taken (new_request),
    .request_flit  (rx_message_flit),
    .request_half  (rx_message_half),
    .tx_handoff    (tx_handoff),
    .tx_flit_count (tx_flit_count),
    .tx_half       (tx_half),
    .tx_map_ready  (tx_map_ready),
    .tx_load       (tx_load),
    .tx_switch     (tx_switch),
    .retrain       (retrain),
    .repair_started(repair_q != RepairIdle || sideband.msg_type == MsgMapReq || link_down)
);
