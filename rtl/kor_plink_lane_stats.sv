// Corrected-byte statistics of the four RX lanes.
// The FEC decoder's per-flit result is registered on entry. Every flit then adds its corrected
// bytes to a lifetime counter and to a windowed count per lane. Windows are tumbling and counted
// in decoded flits, and a lane whose windowed count reaches the threshold raises one event in
// that window. The flit that ends a window is charged to that window before the counts restart.

module kor_plink_lane_stats
  import kor_plink_pkg::*;
#(
    localparam int unsigned CountWidth       = 32,
    localparam int unsigned WindowWidth      = 24,
    localparam int unsigned WindowCountWidth = 16,
    localparam int unsigned CorrectedWidth   = 4
) (
    input  logic                                                                   clk,
    input  logic                                                                   rst_n,
           kor_plink_fec_stat_if.regs                                              stat,
    input  logic                      [     WindowWidth-1:0]                       window_last,
    input  logic                      [WindowCountWidth-1:0]                       threshold,
    input  logic                      [         PlLanes-1:0]                       lifetime_clear,
    output logic                      [         PlLanes-1:0][      CountWidth-1:0] lifetime,
    output logic                      [         PlLanes-1:0][WindowCountWidth-1:0] window_count,
    output logic                                                                   window_end,
    output logic                      [         PlLanes-1:0]                       threshold_event
);

  typedef logic [WindowCountWidth-1:0] window_count_t;

  logic                                                   flit_q;
  logic          [       PlLanes-1:0][CorrectedWidth-1:0] corrected_q;
  logic          [   WindowWidth-1:0]                     window_flits_q;
  logic          [       PlLanes-1:0]                     reached_q;
  window_count_t                                          count_q        [PlLanes];
  logic          [WindowCountWidth:0]                     sum            [PlLanes];
  window_count_t                                          count_next     [PlLanes];

  // Entry registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flit_q      <= 1'b0;
      corrected_q <= '0;
    end else begin
      flit_q      <= stat.valid;
      corrected_q <= stat.valid ? stat.corrected : '0;
    end
  end

  // Window position. Comparing with >= ends the window at the next flit when software shortens
  // WINDOW below the flits already counted.
  assign window_end = flit_q && window_flits_q >= window_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_flits_q <= '0;
    end else if (window_end) begin
      window_flits_q <= '0;
    end else if (flit_q) begin
      window_flits_q <= window_flits_q + 1'b1;
    end
  end

  // Windowed counts
  always_comb begin
    for (int lane = 0; lane < PlLanes; lane++) begin
      sum[lane] = {1'b0, count_q[lane]} + (WindowCountWidth + 1)'(corrected_q[lane]);
      count_next[lane] = sum[lane][WindowCountWidth] ? '1 : sum[lane][WindowCountWidth-1:0];
      threshold_event[lane] = flit_q && !reached_q[lane] && count_next[lane] >= threshold;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < PlLanes; lane++) begin
      if (!rst_n || window_end) begin
        count_q[lane]   <= '0;
        reached_q[lane] <= 1'b0;
      end else if (flit_q) begin
        count_q[lane]   <= count_next[lane];
        reached_q[lane] <= reached_q[lane] || threshold_event[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < PlLanes; lane++) begin
      window_count[lane] = count_q[lane];
    end
  end

  // Lifetime counters
  for (genvar lane = 0; lane < PlLanes; lane++) begin : g_lifetime
    kor_sat_counter #(
        .Width   (CountWidth),
        .IncWidth(CorrectedWidth)
    ) u_counter (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(lifetime_clear[lane]),
        .inc  (corrected_q[lane]),
        .count(lifetime[lane])
    );
  end

endmodule
