// Outputs of one kor_plink that must stay quiet while it is in reset

module kor_plink_tb_reset_checker #(
    parameter int unsigned PhyBits = 640
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [PhyBits-1:0] phy_tx_data,
    input  logic               pready,
    input  logic               pslverr,
    input  logic               irq,
    output logic [       31:0] violations
);

  logic reset_seen;
  logic quiet_due;

  initial begin
    violations = '0;
    reset_seen = 1'b0;
  end

  // Registered outputs can take up reset only at the first edge that sees it, so the rule
  // is checked from the second cycle of a reset on
  assign quiet_due = !rst_n && reset_seen;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (quiet_due && phy_tx_data != '0) $error("%m: phy_tx_data not zero in reset");
    if (quiet_due && (pready || pslverr || irq)) begin
      $error("%m: pready, pslverr or irq high in reset");
    end
    violations <= violations + 32'(quiet_due && phy_tx_data != '0) +
        32'(quiet_due && (pready || pslverr || irq));
  end

endmodule
