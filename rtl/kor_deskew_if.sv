// Per-lane training-set detection and delay settings between deskew and the link controller

interface kor_deskew_if #(
    parameter int unsigned NumLanes = 18
);

  import kor_pkg::*;

  // Delay of each lane in whole words, applied by the deskew stage
  logic        [NumLanes-1:0][4:0] delay;

  // A training set with a good marker and check byte ended on the undelayed lane this cycle
  logic        [NumLanes-1:0]      found;
  logic        [NumLanes-1:0][3:0] set_index;
  lane_index_t [NumLanes-1:0]      lane_id;
  logic        [NumLanes-1:0][1:0] epoch;

  modport deskew(input delay, output found, output set_index, output lane_id, output epoch);

  modport ctrl(output delay, input found, input set_index, input lane_id, input epoch);

endinterface
