// Per-lane training-set finder and whole-word delay line.
// Every RX lane is registered into a short history line. The four newest words of the line are
// checked for a training set (marker and check byte), and the output word is picked from the
// line at the delay set by the link controller, so that all lanes line up.

module kor_deskew #(
    parameter int unsigned NumLanes  = 18,
    parameter int unsigned DeskewMax = 8
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                [NumLanes*40-1:0] phy_rx_data,
    input logic                [   NumLanes-1:0] phy_rx_lock,
          kor_deskew_if.deskew                   ctl,
          kor_lane_if.deskew                     lanes
);

  import kor_pkg::*;

  // The finder looks at four words of the line, so keep at least that many
  localparam int unsigned HistoryDepth = (DeskewMax > 3 ? DeskewMax : 3) + 1;
  localparam int unsigned SetWords = 4;

  lane_word_t [NumLanes-1:0][HistoryDepth-1:0] history;
  logic       [NumLanes-1:0][HistoryDepth-1:0] lock_history;

  // History line
  always_ff @(posedge clk) begin
    for (int p = 0; p < NumLanes; p++) begin
      history[p][0] <= phy_rx_data[p*LaneWidth+:LaneWidth];
      for (int k = 1; k < HistoryDepth; k++) begin
        history[p][k] <= history[p][k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_history <= '0;
    end else begin
      for (int p = 0; p < NumLanes; p++) begin
        lock_history[p] <= {lock_history[p][HistoryDepth-2:0], phy_rx_lock[p]};
      end
    end
  end

  // Delayed output
  lane_word_t [NumLanes-1:0] delayed;
  logic       [NumLanes-1:0] delayed_lock;

  always_comb begin
    for (int p = 0; p < NumLanes; p++) begin
      delayed[p]      = '0;
      delayed_lock[p] = 1'b0;
      for (int k = 0; k < HistoryDepth; k++) begin
        if (ctl.delay[p] == 5'(k)) begin
          delayed[p]      = history[p][k];
          delayed_lock[p] = lock_history[p][k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    lanes.data <= delayed;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lanes.lock <= '0;
    end else begin
      lanes.lock <= delayed_lock;
    end
  end

  // Training-set finder
  logic [NumLanes-1:0] set_seen;

  always_comb begin
    for (int p = 0; p < NumLanes; p++) begin
      logic [ShareBytes*8-1:0] content;
      content = {history[p][0][31:0], history[p][1], history[p][2], history[p][3]};
      set_seen[p] = history[p][3][31:0] == TsMarker &&
          crc8_share(content) == history[p][0][39:32] && &lock_history[p][SetWords-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.found <= '0;
    end else begin
      ctl.found <= set_seen;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumLanes; p++) begin
      ctl.set_index[p] <= history[p][3][35:32];
      ctl.lane_id[p]   <= history[p][2][LaneIndexWidth-1:0];
      ctl.epoch[p]     <= history[p][1][1:0];
    end
  end

endmodule
