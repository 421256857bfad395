// Saturating event counter with the carry chain split for the clock.
// Only the low part adds the increment. The high part either holds or takes its own value plus
// one, chosen by the carry out of the low part, and both that value and the all-ones test come
// from the register alone, so the path from the increment is one short add and a mux. A clear
// that meets an increment keeps the increment, as in kor_sat_counter.

module kor_tm_event_counter #(
    parameter int unsigned Width    = 48,
    parameter int unsigned IncWidth = 14,
    parameter int unsigned LowWidth = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic [IncWidth-1:0] inc,
    output logic [   Width-1:0] count
);

  localparam int unsigned HighWidth = Width - LowWidth;

  if (IncWidth > LowWidth || LowWidth >= Width) begin : g_width_check
    $error("The increment must fit the low part, and the low part must leave a high part");
  end

  logic [   LowWidth:0] low_sum;
  logic [HighWidth-1:0] high_next;
  logic                 high_full;

  assign low_sum   = {1'b0, count[LowWidth-1:0]} + (LowWidth + 1)'(inc);
  assign high_next = count[Width-1:LowWidth] + 1'b1;
  assign high_full = &count[Width-1:LowWidth];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= Width'(inc);
    end else if (low_sum[LowWidth] && high_full) begin
      count <= '1;
    end else if (low_sum[LowWidth]) begin
      count <= {high_next, low_sum[LowWidth-1:0]};
    end else begin
      count[LowWidth-1:0] <= low_sum[LowWidth-1:0];
    end
  end

endmodule
