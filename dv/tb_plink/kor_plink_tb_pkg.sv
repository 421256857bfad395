// Types and constants of the package link testbench

package kor_plink_tb_pkg;

  localparam int unsigned TbLanes = 4;
  localparam int unsigned TbLaneBits = 160;
  localparam int unsigned TbLaneBytes = TbLaneBits / 8;
  localparam int unsigned TbPhyBits = TbLanes * TbLaneBits;
  localparam int unsigned TbRules = 4;
  localparam int unsigned TbRuleBytes = 4;

  localparam logic [31:0] TbTsMarker = 32'h4B7E_D2C5;
  localparam logic [TbLaneBits-1:0] TbTsMarkerWord = {5{TbTsMarker}};
  localparam logic [2:0] TbTsCountdown = 3'd3;

  // One injection rule of a channel. A rule picks a flit at its beat 0, either by its count
  // since flit mode began or by its header fields, lets skip matches pass first, and then
  // applies its bad bytes, burst and loss to that flit (and to every later match with every).
  typedef struct packed {
    logic                        every;
    logic                        by_count;
    logic [31:0]                 count;
    logic                        kind_en;
    logic                        kind;
    logic                        seq_en;
    logic [9:0]                  seq;
    logic                        replay_en;
    logic                        replay;
    logic [15:0]                 skip;
    logic                        lose;
    logic [TbRuleBytes-1:0]      byte_en;
    logic [TbRuleBytes-1:0][1:0] byte_lane;
    logic [TbRuleBytes-1:0][6:0] byte_q;
    logic [TbRuleBytes-1:0][7:0] byte_value;
    logic                        burst_en;
    logic [1:0]                  burst_lane;
    logic [9:0]                  burst_offset;
    logic [9:0]                  burst_length;
    logic                        burst_random;
  } pl_tb_rule_t;

  localparam int unsigned TbRuleBits = $bits(pl_tb_rule_t);

endpackage
