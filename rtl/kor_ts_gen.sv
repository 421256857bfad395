// Training-set words for every TX physical lane.
// The fields of a set are held by the controller for its four words. The check byte is computed
// once for lane ID 0 and corrected per lane by a constant, because the CRC is affine in its input.

module kor_ts_gen #(
    parameter int unsigned NumLanes = 18
) (
    input  logic                               clk,
    input  logic                [         1:0] word_pos,
    input  logic                [         3:0] set_index,
    input  kor_pkg::ts_state_e                 state,
    input  logic                               cold,
    input  logic                               half,
    input  kor_pkg::lane_mask_t                mask,
    input  logic                [         7:0] countdown,
    input  logic                [         1:0] epoch,
    input  logic                [         1:0] echo,
    output kor_pkg::lane_word_t [NumLanes-1:0] pattern
);

  import kor_pkg::*;

  localparam int unsigned ContentBits = ShareBytes * 8;

  function automatic lane_word_t word0(input logic [3:0] index);
    return {4'h0, index, TsMarker};
  endfunction

  function automatic lane_word_t word1(input lane_index_t id, input ts_state_e set_state,
                                       input logic set_cold, input logic set_half,
                                       input lane_mask_t set_mask, input logic [7:0] count);
    return {count, set_mask, 1'b0, set_half, set_cold, set_state, 3'b000, id};
  endfunction

  function automatic lane_word_t word2(input logic [1:0] set_epoch, input logic [1:0] set_echo);
    return {36'h0, set_echo, set_epoch};
  endfunction

  function automatic logic [ContentBits-1:0] content(
      input lane_word_t first, input lane_word_t second, input lane_word_t third);
    return {32'h0, third, second, first};
  endfunction

  // Check byte of lane ID 0, ready by word 3
  logic [7:0] check_q;

  always_ff @(posedge clk) begin
    check_q <= crc8_share(content(word0(set_index), word1('0, state, cold, half, mask, countdown),
                                  word2(epoch, echo)));
  end

  // Lane words
  always_comb begin
    for (int p = 0; p < NumLanes; p++) begin
      logic [7:0] id_term;
      id_term = crc8_share(content('0, word1(lane_index_t'(p), ts_state_e'(3'd0), 1'b0, 1'b0, '0,
                                             8'h00), '0)) ^ crc8_share('0);
      unique case (word_pos)
        2'd0: pattern[p] = word0(set_index);
        2'd1: pattern[p] = word1(lane_index_t'(p), state, cold, half, mask, countdown);
        2'd2: pattern[p] = word2(epoch, echo);
        default: pattern[p] = {check_q ^ id_term, 32'h0};
      endcase
    end
  end

endmodule
