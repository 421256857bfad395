// Shared widths, header fields, codes and helper functions of the adapter

package kor_pkg;

  // Lanes and flits
  localparam int unsigned LaneWidth = 40;
  localparam int unsigned MaxLanes = 18;
  localparam int unsigned LogicalLanes = 16;
  localparam int unsigned LaneIndexWidth = 5;
  localparam int unsigned BeatsPerFlit = 4;
  localparam int unsigned BeatWidth = LogicalLanes * LaneWidth;
  localparam int unsigned FlitBytes = 320;
  localparam int unsigned ContentBytes = 304;
  localparam int unsigned ShareBytes = 19;
  localparam int unsigned HeaderBytes = 44;
  localparam int unsigned PayloadOffset = 44;
  localparam int unsigned CrcOffset = 300;

  // Slots and classes
  localparam int unsigned SlotBytes = 64;
  localparam int unsigned SlotWidth = SlotBytes * 8;
  localparam int unsigned SlotsPerFlit = 4;
  localparam int unsigned PayloadWidth = SlotsPerFlit * SlotWidth;
  localparam int unsigned NumClasses = 3;
  localparam int unsigned CellBytes = 64;
  localparam int unsigned CtrlBytes = 8;

  typedef enum logic [1:0] {
    ClassCell0 = 2'd0,
    ClassCell1 = 2'd1,
    ClassCtrl  = 2'd2
  } class_e;

  // Link layer
  localparam int unsigned SeqWidth = 8;
  localparam int unsigned EpochWidth = 8;
  localparam int unsigned ReplayDepth = 32;
  localparam int unsigned ReplayIndexWidth = 5;
  localparam int unsigned CreditWidth = 12;
  localparam int unsigned FlitCountWidth = 32;

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef credit_t [NumClasses-1:0] credit_vec_t;
  typedef logic [LaneWidth-1:0] lane_word_t;
  typedef logic [LaneIndexWidth-1:0] lane_index_t;
  typedef logic [MaxLanes-1:0] lane_mask_t;

  // Header byte offsets
  localparam int unsigned HdrRecordA = 0;
  localparam int unsigned HdrFlags = 10;
  localparam int unsigned HdrSeq = 11;
  localparam int unsigned HdrEpoch = 12;
  localparam int unsigned HdrFlitCount = 14;
  localparam int unsigned HdrSideband = 16;
  localparam int unsigned HdrDesc = 24;
  localparam int unsigned HdrRecordB = 34;
  localparam int unsigned RecordBytes = 10;

  // Slot descriptor, 16 bits
  typedef struct packed {
    logic [5:0] end_pos;
    logic [5:0] count_m1;
    logic       has_end;
    class_e     cls;
    logic       valid;
  } slot_desc_t;

  // Link record, 64 bits, followed by its CRC-16 on the wire
  typedef struct packed {
    logic [3:0]  reserved_hi;
    credit_vec_t credits;
    epoch_t      nak_epoch;
    logic [1:0]  reserved_lo;
    logic [3:0]  map_ack_id;
    logic        map_ack_valid;
    logic        nak;
    seq_t        ack;
  } link_record_t;

  // Sideband message, 64 bits
  typedef enum logic [3:0] {
    MsgNone   = 4'd0,
    MsgMapReq = 4'd1
  } msg_type_e;

  typedef struct packed {
    logic [15:0] reserved_hi;
    logic [15:0] switch_flit;
    logic [4:0]  reserved_lo;
    logic        half;
    lane_mask_t  mask;
    logic [3:0]  id;
    msg_type_e   msg_type;
  } sideband_t;

  // Flits after the switch flit for which an unanswered MAP_REQ still holds off the retrain
  localparam int unsigned MapReqLateFlits = 64;

  // Training sets
  localparam logic [31:0] TsMarker = 32'hD2D2_4B7E;
  localparam int unsigned TsCountdownSets = 8;

  typedef enum logic [2:0] {
    TsTrain     = 3'd1,
    TsReady     = 3'd2,
    TsCountdown = 3'd3
  } ts_state_e;

  typedef enum logic [2:0] {
    LinkDisabled  = 3'd0,
    LinkTrain     = 3'd1,
    LinkReady     = 3'd2,
    LinkCountdown = 3'd3,
    LinkFlit      = 3'd4,
    LinkDown      = 3'd7
  } link_state_e;

  // Register-block configuration
  typedef struct packed {
    logic        enable;
    logic        retrain_cmd;
    logic        mgmt_ack;
    logic [23:0] window;
    logic [15:0] threshold;
    logic [15:0] lead;
    logic [15:0] replay_timeout;
    logic [15:0] retrain_limit;
    logic [7:0]  weight0;
    logic [7:0]  weight1;
    logic [15:0] bucket_rate;
    logic [15:0] bucket_depth;
  } cfg_t;

  // Event pulses and status, counted and shown by the register block
  typedef logic [6:0] byte_count_t;

  typedef struct packed {
    logic [NumClasses-1:0]        ingress_error;
    byte_count_t [NumClasses-1:0] tx_bytes;
    logic                         credit_error;
  } arb_events_t;

  typedef struct packed {byte_count_t [NumClasses-1:0] rx_bytes;} rxbuf_events_t;

  typedef struct packed {
    logic       tx_flit;
    logic       replay;
    logic [5:0] dropped;
    logic       ack_error;
  } retry_tx_events_t;

  typedef struct packed {
    logic nak;
    logic seq_error;
  } retry_rx_events_t;

  typedef struct packed {
    logic rx_flit;
    logic rx_rejected;
  } unpack_events_t;

  typedef struct packed {
    lane_mask_t lane_error;
    logic       multi_error;
    logic       threshold;
  } monitor_events_t;

  typedef struct packed {
    link_state_e                    state;
    logic                           link_up;
    logic                           rx_reversed;
    logic                           tx_half;
    logic                           rx_half;
    logic                           ack_pending;
    logic                           rx_flit_mode;
    logic                           tx_flit_mode;
    lane_mask_t                     tx_mask;
    lane_mask_t                     rx_mask;
    lane_index_t [LogicalLanes-1:0] tx_map;
    lane_index_t [LogicalLanes-1:0] rx_map;
    logic                           ev_link_up;
    logic                           ev_link_down;
    logic                           ev_ack_needed;
    logic                           ev_switched;
    logic                           ev_retrain;
    logic                           ev_partner_cold;
  } ctrl_status_t;

  // Lane check byte: CRC-8, polynomial 0x2F, initial 0xFF, MSB first, final XOR 0xFF
  function automatic logic [7:0] crc8_share(input logic [ShareBytes*8-1:0] content);
    logic [7:0] crc;
    crc = 8'hFF;
    for (int i = 0; i < ShareBytes; i++) begin
      crc = crc ^ content[i*8+:8];
      for (int b = 0; b < 8; b++) begin
        crc = crc[7] ? ((crc << 1) ^ 8'h2F) : (crc << 1);
      end
    end
    return crc ^ 8'hFF;
  endfunction

  // Lane map: logical lane to TX physical lane for a failed mask and width. Full width takes
  // the 16 lowest healthy lanes; half width takes the first 8 healthy lanes of the healthier
  // half (0 to 8, or 9 to 17; the lower on a tie) for logical lanes l and l + 8.
  function automatic lane_index_t [LogicalLanes-1:0] map_fn(
      input lane_mask_t failed, input logic half, input int unsigned num_lanes);
    lane_index_t [LogicalLanes-1:0] map;
    int unsigned next;
    int unsigned low_healthy;
    int unsigned high_healthy;
    int unsigned first;
    int unsigned last;
    for (int l = 0; l < LogicalLanes; l++) map[l] = lane_index_t'(l);

    if (!half) begin
      next = 0;
      for (int p = 0; p < MaxLanes; p++) begin
        if (p < num_lanes && !failed[p] && next < LogicalLanes) begin
          map[next] = lane_index_t'(p);
          next++;
        end
      end
    end else begin
      low_healthy  = 0;
      high_healthy = 0;
      for (int p = 0; p < MaxLanes; p++) begin
        if (p < num_lanes && !failed[p]) begin
          if (p < num_lanes / 2) low_healthy++;
          else high_healthy++;
        end
      end
      first = (high_healthy > low_healthy) ? num_lanes / 2 : 0;
      last  = (high_healthy > low_healthy) ? num_lanes : num_lanes / 2;
      next  = 0;
      for (int p = 0; p < MaxLanes; p++) begin
        if (p >= first && p < last && !failed[p] && next < LogicalLanes / 2) begin
          map[next]   = lane_index_t'(p);
          map[next+8] = lane_index_t'(p);
          next++;
        end
      end
    end
    return map;
  endfunction

  // Healthy lane count needed by each width
  function automatic logic map_full_ok(input lane_mask_t failed, input int unsigned num_lanes);
    int unsigned healthy;
    healthy = 0;
    for (int p = 0; p < MaxLanes; p++) begin
      if (p < num_lanes && !failed[p]) healthy++;
    end
    return healthy >= LogicalLanes;
  endfunction

  function automatic logic map_half_ok(input lane_mask_t failed, input int unsigned num_lanes);
    int unsigned low_healthy;
    int unsigned high_healthy;
    low_healthy  = 0;
    high_healthy = 0;
    for (int p = 0; p < MaxLanes; p++) begin
      if (p < num_lanes && !failed[p]) begin
        if (p < num_lanes / 2) low_healthy++;
        else high_healthy++;
      end
    end
    return (low_healthy >= LogicalLanes / 2) || (high_healthy >= LogicalLanes / 2);
  endfunction

endpackage
