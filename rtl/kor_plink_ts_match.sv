// Training-set check over four consecutive words of one lane

module kor_plink_ts_match
  import kor_plink_pkg::*;
(
    input  logic          [PlLaneWidth-1:0] word0,
    input  logic          [PlLaneWidth-1:0] word1,
    input  logic          [PlLaneWidth-1:0] word2,
    input  logic          [PlLaneWidth-1:0] word3,
    output logic                            found,
    output pl_ts_fields_t                   fields
);

  logic state_ok;

  assign fields = pl_ts_fields_t'(word1);
  assign state_ok = fields.state == PlTsTrain || fields.state == PlTsReady ||
      fields.state == PlTsCountdown;
  assign found = word0 == PlTsMarker && word2 == ~PlTsMarker && word3 == word1 &&
      fields.check == ts_check(
      fields
  ) && state_ok;

endmodule
