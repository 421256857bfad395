// Lane order, delay and beat stream assertions for the deskew

module kor_plink_deskew_checker
  import kor_plink_pkg::*;
#(
    parameter int unsigned DeskewMax = 8
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            trained,
    input logic                            reversed,
    input logic         [PlLanes-1:0][1:0] lane_id,
    input logic         [PlLanes-1:0][5:0] phase,
    input logic         [PlLanes-1:0][5:0] delay,
    input logic                            flit_mode,
    input logic                            beat_valid,
    input logic         [        1:0]      beat_index,
    input logic                            reading,
    input logic         [        1:0]      epoch,
    input logic                            set_valid,
    input pl_ts_state_e                    set_state,
    input logic         [        3:0]      set_countdown,
    input logic         [        1:0]      set_echo
);

  function automatic logic order_ok(input logic [PlLanes-1:0][1:0] ids, input logic crossed);
    logic ok;
    ok = 1'b1;
    for (int p = 0; p < PlLanes; p++) begin
      if (ids[p] != (crossed ? 2'(PlLanes - 1 - p) : 2'(p))) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic delays_ok(input logic [PlLanes-1:0][5:0] lane_phase,
                                     input logic [PlLanes-1:0][5:0] lane_delay);
    logic ok;
    ok = 1'b1;
    for (int p = 0; p < PlLanes; p++) begin
      if (lane_delay[p] > 6'(DeskewMax)) ok = 1'b0;
      if (lane_phase[p] + lane_delay[p] != lane_phase[0] + lane_delay[0]) ok = 1'b0;
    end
    return ok;
  endfunction

  // Trained lanes come in straight or reversed order only
  assert property (@(posedge clk) disable iff (!rst_n) trained |-> order_ok(lane_id, reversed));
  assert property (@(posedge clk) !rst_n || !trained || order_ok(lane_id, reversed));

  // Delays within the limit, and every lane lined up on the same set
  assert property (@(posedge clk) disable iff (!rst_n) trained |-> delays_ok(phase, delay));
  assert property (@(posedge clk) !rst_n || !trained || delays_ok(phase, delay));

  // Beats only in flit mode, counting 0 to 3 from the first
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> flit_mode && trained);
  assert property (@(posedge clk) !rst_n || !beat_valid || (flit_mode && trained));
  assert property (@(posedge clk) disable iff (!rst_n) $rose(beat_valid) |-> beat_index == '0);
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && $past(
      beat_valid
  ) |-> beat_index == $past(
      beat_index
  ) + 2'd1);

  // Flit start named by the arming set
  // Only a countdown set that echoes our epoch arms, and any other valid set disarms. The start
  // is kept as a cycle count of its own, 4k + 1 cycles after the arming set with countdown k.
  logic       armed_q;
  logic [7:0] cycle_q;
  logic [7:0] start_cycle_q;
  logic       arming;
  logic       stale_countdown;

  assign arming = reading && set_valid && !flit_mode && !armed_q && set_state == PlTsCountdown &&
      set_echo == epoch;
  assign stale_countdown = reading && set_valid && !flit_mode && set_state == PlTsCountdown &&
      set_echo != epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle_q <= '0;
    else cycle_q <= cycle_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !reading || flit_mode) begin
      armed_q       <= 1'b0;
      start_cycle_q <= '0;
    end else if (set_valid && set_state != PlTsCountdown) begin
      armed_q <= 1'b0;
    end else if (arming) begin
      armed_q       <= 1'b1;
      start_cycle_q <= cycle_q + {2'b00, set_countdown, 2'b00} + 8'd1;
    end
  end

  start_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      flit_mode
  ) |-> armed_q && cycle_q == start_cycle_q);
  assert property (@(posedge clk) !rst_n || !flit_mode || $past(
      flit_mode
  ) || (armed_q && cycle_q == start_cycle_q));

  start_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading && armed_q && cycle_q == start_cycle_q |-> flit_mode);

  cover property (@(posedge clk) disable iff (!rst_n) trained && reversed);
  cover property (@(posedge clk) disable iff (!rst_n) stale_countdown);

endmodule

bind kor_plink_deskew kor_plink_deskew_checker #(
    .DeskewMax(DeskewMax)
) u_deskew_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .trained      (train.trained),
    .reversed     (train.reversed),
    .lane_id      (id_q),
    .phase        (phase_q),
    .delay        (delay_q),
    .flit_mode    (train.flit_mode),
    .beat_valid   (beat.valid),
    .beat_index   (beat.index),
    .reading      (train.run && !train.start && train.trained),
    .epoch        (train.epoch),
    .set_valid    (aligned_set),
    .set_state    (aligned_fields[0].state),
    .set_countdown(aligned_fields[0].countdown),
    .set_echo     (aligned_fields[0].echo)
);
