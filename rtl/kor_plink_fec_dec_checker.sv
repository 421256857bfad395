// Beat order, flit spacing and result ranges of the FEC decoder

module kor_plink_fec_dec_checker
  import kor_plink_pkg::*;
#(
    localparam int unsigned CountWidth = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   flush,
    input logic                                   rx_flit_mode,
    input logic                                   beat_valid,
    input logic [            1:0]                 beat_index,
    input logic                                   locate_valid,
    input logic [PlCodewords-1:0]                 fix,
    input logic [PlCodewords-1:0]                 lost,
    input logic                                   flit_valid,
    input logic                                   flit_fec_ok,
    input logic                                   stat_valid,
    input logic [    PlLanes-1:0][CountWidth-1:0] stat_corrected,
    input logic [ CountWidth-1:0]                 stat_uncorrectable
);

  localparam int unsigned FlitCycles = PlBeats;
  localparam logic [CountWidth-1:0] MaxCount = CountWidth'(PlCodewords);

  // Totals of the flit being reported
  logic [CountWidth+1:0] corrected_total;
  logic [CountWidth-1:0] fixed_codewords;
  logic [CountWidth-1:0] lost_codewords;

  always_comb begin
    corrected_total = '0;
    for (int unsigned lane = 0; lane < PlLanes; lane++) begin
      corrected_total += (CountWidth + 2)'(stat_corrected[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (locate_valid) begin
      fixed_codewords <= CountWidth'($countones(fix));
      lost_codewords  <= CountWidth'($countones(lost));
    end
  end

  // Cycles since the last flit, saturating at one flit time
  logic [2:0] since_flit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_flit <= 3'(FlitCycles);
    end else if (flit_valid) begin
      since_flit <= '0;
    end else if (since_flit != 3'(FlitCycles)) begin
      since_flit <= since_flit + 1'b1;
    end
  end

  // Beats from the deskew
  beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rx_flit_mode && beat_valid && $past(
      rx_flit_mode && beat_valid && !flush
  ) |-> beat_index == $past(
      beat_index
  ) + 2'd1)
  else $error("flit-mode beat index %0d after %0d", beat_index, $past(beat_index));

  a_beat_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rx_flit_mode && $past(
      rx_flit_mode
  ) |-> beat_valid)
  else $error("no beat in a flit-mode cycle");

  // Handshake
  flit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) flit_valid |=> !flit_valid [* 3])
  else $error("two corrected flits less than %0d cycles apart", FlitCycles);

  stat_with_flit :
  assert property (@(posedge clk) disable iff (!rst_n) stat_valid == flit_valid)
  else $error("lane statistics out of step with the corrected flit");

  // Results
  counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) flit_valid |-> stat_uncorrectable <= MaxCount
      && stat_corrected[0] <= MaxCount && stat_corrected[1] <= MaxCount
      && stat_corrected[2] <= MaxCount && stat_corrected[3] <= MaxCount)
  else $error("FEC count above %0d", PlCodewords);

  ok_without_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_valid |-> flit_fec_ok == (stat_uncorrectable == '0))
  else $error("fec_ok %0b with %0d uncorrectable codewords", flit_fec_ok, stat_uncorrectable);

  one_fix_per_codeword :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_valid |-> corrected_total == (CountWidth + 2)'(fixed_codewords)
      && stat_uncorrectable == lost_codewords
      && corrected_total + (CountWidth + 2)'(stat_uncorrectable) <= (CountWidth + 2)'(PlCodewords))
  else
    $error(
        "%0d bytes corrected and %0d codewords lost, from %0d fixed and %0d lost",
        corrected_total,
        stat_uncorrectable,
        fixed_codewords,
        lost_codewords
    );

  fixed_or_lost :
  assert property (@(posedge clk) disable iff (!rst_n) locate_valid |-> (fix & lost) == '0)
  else $error("a codeword both corrected and lost");

  // Formal twins: each a clocked assertion of one expression
  flit_spacing_twin :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flit_valid || since_flit >= 3'(FlitCycles - 1))
  else $error("two corrected flits less than %0d cycles apart", FlitCycles);

  counts_twin :
  assert property (@(posedge clk) disable iff (!rst_n) !flit_valid
      || (flit_fec_ok == (stat_uncorrectable == '0)
      && corrected_total + (CountWidth + 2)'(stat_uncorrectable) <= (CountWidth + 2)'(PlCodewords)))
  else $error("FEC results of a flit out of range");

  // Cases
  flits_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) flit_valid ##4 flit_valid);

  flit_with_loss_and_fix :
  cover property (@(posedge clk) disable iff (!rst_n) flit_valid && !flit_fec_ok
      && corrected_total != '0);

endmodule

bind kor_plink_fec_dec kor_plink_fec_dec_checker u_fec_dec_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .flush             (link.flush),
    .rx_flit_mode      (link.rx_flit_mode),
    .beat_valid        (beat.valid),
    .beat_index        (beat.index),
    .locate_valid      (locate_valid),
    .fix               (fix),
    .lost              (lost),
    .flit_valid        (flit_valid),
    .flit_fec_ok       (flit_fec_ok),
    .stat_valid        (stat.valid),
    .stat_corrected    (stat_corrected),
    .stat_uncorrectable(stat_uncorrectable)
);
