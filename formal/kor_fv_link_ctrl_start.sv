// Formal wrapper: the link controller hands off no flit after a reset until it restarts

module kor_fv_link_ctrl_start #(
    parameter int unsigned NumLanes  = 18,
    parameter bit          SpareEn   = 1'b1,
    parameter int unsigned DeskewMax = 8
) (
    input logic clk,
    input logic rst_n
);

  // Every input of the controller is left undriven and set free by the script
  kor_lane_if #(.NumLanes(NumLanes)) lane_bus ();
  kor_deskew_if #(.NumLanes(NumLanes)) deskew_bus ();
  kor_map_if #(.NumLanes(NumLanes)) map_bus ();
  kor_monitor_if monitor_bus ();
  kor_link_if link_bus ();
  kor_reg_if reg_bus ();

  kor_link_ctrl #(
      .NumLanes (NumLanes),
      .SpareEn  (SpareEn),
      .DeskewMax(DeskewMax)
  ) u_link_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .lanes (lane_bus),
      .deskew(deskew_bus),
      .map   (map_bus),
      .mon   (monitor_bus),
      .link  (link_bus),
      .regs  (reg_bus)
  );

endmodule

module kor_fv_link_ctrl_start_checker (
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic tx_handoff,
    input logic tx_off,
    input logic first_restart_due
);

  logic started_q;
  logic restarted_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) restarted_q <= 1'b0;
    else if (restart) restarted_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The hand-off rule, and the two helpers that make it inductive
  always_comb begin
    if (started_q && !restarted_q) begin
      assert (!tx_handoff);
      assert (tx_off);
      assert (first_restart_due);
    end
  end

  // The TX leaves its off state once restarted
  always_comb begin
    if (started_q && restarted_q) cover (!tx_off);
  end

endmodule

bind kor_link_ctrl kor_fv_link_ctrl_start_checker u_start_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .restart          (restart_now),
    .tx_handoff       (tx_handoff),
    .tx_off           (tx_state_q == TxOff),
    .first_restart_due(!started_q)
);
