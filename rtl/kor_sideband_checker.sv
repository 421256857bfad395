// Width checks of the sideband engine's repair candidates

module kor_sideband_checker
  import kor_pkg::*;
#(
    parameter int unsigned NumLanes = 18,
    parameter bit          SpareEn  = 1'b1
) (
    input logic       clk,
    input logic       rst_n,
    input lane_mask_t candidate,
    input logic       full_ok,
    input logic       half_ok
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

endmodule

bind kor_sideband kor_sideband_checker #(
    .NumLanes(NumLanes),
    .SpareEn (SpareEn)
) u_sideband_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .candidate(candidate_q),
    .full_ok  (full_ok),
    .half_ok  (half_ok)
);
