// Shared widths, flit layout, header fields and codes of the package link

package kor_plink_pkg;

  import kor_pkg::SlotWidth;
  import kor_pkg::SlotsPerFlit;
  import kor_pkg::NumClasses;
  import kor_pkg::credit_vec_t;
  import kor_pkg::slot_desc_t;

  // Lanes and beats
  localparam int unsigned PlLanes = 4;
  localparam int unsigned PlLaneBytes = 20;
  localparam int unsigned PlLaneWidth = PlLaneBytes * 8;
  localparam int unsigned PlBeats = 4;
  localparam int unsigned PlBeatBytes = PlLanes * PlLaneBytes;

  // Flit content: header, payload and CRC-64, in content byte order
  localparam int unsigned PlHeaderBytes = 40;
  localparam int unsigned PlHeaderWidth = PlHeaderBytes * 8;
  localparam int unsigned PlPayloadOffset = 40;
  localparam int unsigned PlPayloadBytes = 256;
  localparam int unsigned PlPayloadWidth = PlPayloadBytes * 8;
  localparam int unsigned PlCrcOffset = 296;
  localparam int unsigned PlCrcBytes = 8;
  localparam int unsigned PlContentBytes = 304;
  localparam int unsigned PlContentWidth = PlContentBytes * 8;

  // FEC: 8 interleaved RS(40,38) codewords. Codeword j holds lane byte q of every lane for
  // q mod 8 = j, as symbol 4 * (q / 8) + lane, so symbols 38 and 39 (lanes 2 and 3 at
  // q = 72 + j) are its check symbols.
  localparam int unsigned PlCodewords = 8;
  localparam int unsigned PlCodewordSymbols = 40;
  localparam int unsigned PlDataSymbols = 38;
  localparam logic [8:0] PlFieldPoly = 9'h11D;

  // The last beat: lanes 2 and 3 send their content in lane bytes 0 to 11 and check symbols
  // in lane bytes 12 to 19
  localparam int unsigned PlLastBeatContent = 12;

  // Link layer
  localparam int unsigned PlSeqWidth = 10;
  localparam int unsigned PlWindow = 128;
  localparam int unsigned PlReplayIndexWidth = 7;
  localparam int unsigned PlReqNumWidth = 8;
  localparam int unsigned PlReqQueueDepth = 8;
  localparam int unsigned PlSlotIndexWidth = 12;

  typedef logic [PlSeqWidth-1:0] pl_seq_t;
  typedef logic [PlReqNumWidth-1:0] pl_req_num_t;
  typedef logic [PlSlotIndexWidth-1:0] pl_slot_index_t;
  typedef logic [PlLanes-1:0][PlLaneWidth-1:0] pl_beat_t;

  // Slot descriptor, 32 bits: the adapter's 16-bit descriptor and the slot's index in its class
  typedef struct packed {
    logic [3:0]     reserved;
    pl_slot_index_t index;
    slot_desc_t     slot;
  } pl_desc_t;

  // Replay request, 32 bits
  typedef struct packed {
    logic [5:0]  reserved_hi;
    pl_seq_t     seq;
    pl_req_num_t number;
    logic [6:0]  reserved_lo;
    logic        valid;
  } pl_req_t;

  // Header, 40 bytes, bit b in content byte b / 8
  typedef struct packed {
    logic [31:0]                   reserved_tail;
    pl_desc_t [SlotsPerFlit-1:0]   desc;
    logic [3:0]                    reserved_credit;
    credit_vec_t                   credits;
    pl_req_t                       req_older;
    pl_req_t                       req_newest;
    logic [5:0]                    reserved_ack;
    pl_seq_t                       ack;
    logic [5:0]                    reserved_next;
    pl_seq_t                       next_seq;
    logic [5:0]                    reserved_seq;
    pl_seq_t                       seq;
    logic [5:0]                    reserved_kind;
    logic                          replay;
    logic                          is_data;
  } pl_header_t;

  // Lane byte position of content byte b. Beats 0 to 2 carry content 0 to 239, lane-major in
  // each beat. The last beat carries content 240 to 279 on lanes 0 and 1 and content 280 to 303
  // in lane bytes 0 to 11 of lanes 2 and 3.
  function automatic int unsigned content_lane(input int unsigned b);
    if (b < 240) return (b % PlBeatBytes) / PlLaneBytes;
    if (b < 280) return (b - 240) / PlLaneBytes;
    return 2 + (b - 280) / PlLastBeatContent;
  endfunction

  function automatic int unsigned content_lane_byte(input int unsigned b);
    if (b < 240) return (b / PlBeatBytes) * PlLaneBytes + b % PlLaneBytes;
    if (b < 280) return 3 * PlLaneBytes + (b - 240) % PlLaneBytes;
    return 3 * PlLaneBytes + (b - 280) % PlLastBeatContent;
  endfunction

  // Codeword and symbol of a lane byte
  function automatic int unsigned lane_byte_codeword(input int unsigned q);
    return q % PlCodewords;
  endfunction

  function automatic int unsigned lane_byte_symbol(input int unsigned lane, input int unsigned q);
    return PlLanes * (q / PlCodewords) + lane;
  endfunction

  // Training sets: four words a lane. Word 0 is the marker, word 1 the fields below with a
  // check byte, word 2 the inverted marker and word 3 a copy of word 1.
  localparam int unsigned PlTsWords = 4;
  localparam int unsigned PlTsIndexCount = 16;
  localparam logic [PlLaneWidth-1:0] PlTsMarker = {5{32'h4B7E_D2C5}};

  typedef enum logic [2:0] {
    PlTsTrain     = 3'd1,
    PlTsReady     = 3'd2,
    PlTsCountdown = 3'd3
  } pl_ts_state_e;

  typedef struct packed {
    logic [119:0] reserved_hi;
    logic [7:0]   check;
    logic [7:0]   reserved_mid;
    logic [3:0]   countdown;
    logic         cold;
    pl_ts_state_e state;
    logic [5:0]   reserved_lane;
    logic [1:0]   lane_id;
    logic [1:0]   echo;
    logic [1:0]   epoch;
    logic [3:0]   index;
  } pl_ts_fields_t;

  // Check byte of a training set: the XOR of field bytes 0 to 3 and 8'hA5
  function automatic logic [7:0] ts_check(input pl_ts_fields_t fields);
    logic [31:0] low;
    low = fields[31:0];
    return low[7:0] ^ low[15:8] ^ low[23:16] ^ low[31:24] ^ 8'hA5;
  endfunction

  // Link states
  typedef enum logic [2:0] {
    PlLinkDisabled  = 3'd0,
    PlLinkTrain     = 3'd1,
    PlLinkReady     = 3'd2,
    PlLinkCountdown = 3'd3,
    PlLinkFlit      = 3'd4,
    PlLinkRetrain   = 3'd5,
    PlLinkDown      = 3'd7
  } pl_link_state_e;

  // Cycles from the TX flit tick to beat 0 of that flit on the flit TX beat output
  localparam int unsigned PlTxFlitLatency = 5;

endpackage
