// APB3 register block of the package link.
// Every access completes without wait states, and a read is a plain mux of the registers, so
// it sees the value before that cycle's update. Unit events are registered on entry and land
// in the saturating counters and the interrupt status one cycle later. The lane statistics
// register the FEC results the same way, so every event is readable two cycles after it.

module kor_plink_apb_regs
  import kor_plink_pkg::*;
#(
    localparam int unsigned AddrWidth = 12,
    localparam int unsigned DataWidth = 32
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                      [AddrWidth-1:0] paddr,
    input  logic                                      psel,
    input  logic                                      penable,
    input  logic                                      pwrite,
    input  logic                      [DataWidth-1:0] pwdata,
    output logic                      [DataWidth-1:0] prdata,
    output logic                                      pready,
    output logic                                      pslverr,
    output logic                                      irq,
           kor_plink_reg_if.regs                      regs,
           kor_plink_fec_stat_if.regs                 stat
);

  localparam int unsigned WordWidth = AddrWidth - 2;
  localparam int unsigned IncWidth = 8;
  localparam int unsigned IntBits = 10;
  localparam int unsigned NumCounters = 21;
  localparam int unsigned WindowWidth = 24;
  localparam int unsigned WindowCountWidth = 16;

  // Word addresses
  localparam logic [WordWidth-1:0] AddrId = WordWidth'(12'h000 >> 2);
  localparam logic [WordWidth-1:0] AddrVersion = WordWidth'(12'h004 >> 2);
  localparam logic [WordWidth-1:0] AddrCtrl = WordWidth'(12'h008 >> 2);
  localparam logic [WordWidth-1:0] AddrStatus = WordWidth'(12'h00C >> 2);
  localparam logic [WordWidth-1:0] AddrIntStatus = WordWidth'(12'h010 >> 2);
  localparam logic [WordWidth-1:0] AddrIntEnable = WordWidth'(12'h014 >> 2);
  localparam logic [WordWidth-1:0] AddrLaneStatus = WordWidth'(12'h018 >> 2);
  localparam logic [WordWidth-1:0] AddrWeight = WordWidth'(12'h01C >> 2);
  localparam logic [WordWidth-1:0] AddrBucketRate = WordWidth'(12'h020 >> 2);
  localparam logic [WordWidth-1:0] AddrBucketDepth = WordWidth'(12'h024 >> 2);
  localparam logic [WordWidth-1:0] AddrRequestTimeout = WordWidth'(12'h028 >> 2);
  localparam logic [WordWidth-1:0] AddrReplayTimeout = WordWidth'(12'h02C >> 2);
  localparam logic [WordWidth-1:0] AddrRetrainLimit = WordWidth'(12'h030 >> 2);
  localparam logic [WordWidth-1:0] AddrWindow = WordWidth'(12'h034 >> 2);
  localparam logic [WordWidth-1:0] AddrThreshold = WordWidth'(12'h038 >> 2);
  localparam logic [WordWidth-1:0] AddrLaneCorrected = WordWidth'(12'h080 >> 2);
  localparam logic [WordWidth-1:0] AddrLaneWindow = WordWidth'(12'h090 >> 2);
  localparam logic [WordWidth-1:0] AddrCounters = WordWidth'(12'h100 >> 2);

  // Identification and reset values
  localparam logic [DataWidth-1:0] IdValue = 32'h4B50_4C4B;
  localparam logic [DataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam logic [7:0] WeightReset = 8'd1;
  localparam logic [15:0] BucketRateReset = 16'h0800;
  localparam logic [15:0] BucketDepthReset = 16'h0200;
  localparam logic [15:0] RequestTimeoutReset = 16'd256;
  localparam logic [15:0] ReplayTimeoutReset = 16'd1024;
  localparam logic [15:0] RetrainLimitReset = 16'd16;
  localparam logic [WindowWidth-1:0] WindowReset = 24'd4096;
  localparam logic [WindowCountWidth-1:0] ThresholdReset = 16'd1024;

  // CTRL bits
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlRetrain = 1;
  localparam int unsigned CtrlClearCounters = 2;

  // Counter order from 0x100 upward
  typedef enum int unsigned {
    CntUncorrectable  = 0,
    CntRxFlits        = 1,
    CntCrcRejects     = 2,
    CntFecRejects     = 3,
    CntTxData         = 4,
    CntTxReplays      = 5,
    CntRxData         = 6,
    CntRxDuplicates   = 7,
    CntReqSent        = 8,
    CntReqQueued      = 9,
    CntReqDropped     = 10,
    CntReqTimeouts    = 11,
    CntReplayTimeouts = 12,
    CntRetrains       = 13,
    CntColdRestarts   = 14,
    CntFlushDropped   = 15,
    CntAckErrors      = 16,
    CntReqErrors      = 17,
    CntSeqErrors      = 18,
    CntPlaceErrors    = 19,
    CntCreditErrors   = 20
  } counter_e;

  // Interrupt status bits
  typedef enum int unsigned {
    IntLinkUp         = 0,
    IntLinkDown       = 1,
    IntTrainFail      = 2,
    IntRetrain        = 3,
    IntColdRestart    = 4,
    IntProtocolError  = 5,
    IntUncorrectable  = 6,
    IntThreshold      = 7,
    IntRequestTimeout = 8,
    IntReplayTimeout  = 9
  } int_bit_e;

  logic [       WordWidth-1:0]                       word;
  logic                                              aligned;
  logic                                              access;
  logic                                              mapped;
  logic                                              write;
  logic                                              read;
  logic [       DataWidth-1:0]                       read_data;

  // Configuration
  logic                                              enable_q;
  logic [                 7:0]                       weight0_q;
  logic [                 7:0]                       weight1_q;
  logic [                15:0]                       bucket_rate_q;
  logic [                15:0]                       bucket_depth_q;
  logic [                15:0]                       request_timeout_q;
  logic [                15:0]                       replay_timeout_q;
  logic [                15:0]                       retrain_limit_q;
  logic                                              request_timeout_zero_q;
  logic                                              replay_timeout_zero_q;
  logic                                              retrain_limit_zero_q;
  logic [     WindowWidth-1:0]                       window_q;
  logic [     WindowWidth-1:0]                       window_last_q;
  logic [WindowCountWidth-1:0]                       threshold_q;
  logic                                              threshold_zero_q;
  logic                                              retrain_pulse_q;

  // Interrupts and lane status
  logic [         IntBits-1:0]                       int_status_q;
  logic [         IntBits-1:0]                       int_enable_q;
  logic [         IntBits-1:0]                       int_events;
  logic [         IntBits-1:0]                       int_events_q;
  logic [         IntBits-1:0]                       int_set;
  logic [         IntBits-1:0]                       int_clear;
  logic [         PlLanes-1:0]                       lane_status_q;
  logic [         PlLanes-1:0]                       lane_status_clear;

  // Counters
  logic                                              clear_all;
  logic [     NumCounters-1:0]                       counter_clear;
  logic [     NumCounters-1:0][        IncWidth-1:0] counter_inc;
  logic [     NumCounters-1:0][        IncWidth-1:0] counter_inc_q;
  logic [     NumCounters-1:0][       DataWidth-1:0] counter_q;
  logic [         PlLanes-1:0]                       lane_clear;
  logic [         PlLanes-1:0][       DataWidth-1:0] lane_corrected;
  logic [         PlLanes-1:0][WindowCountWidth-1:0] lane_window;
  logic [         PlLanes-1:0]                       threshold_event;
  logic                                              window_end;

  // Access decode
  assign word    = paddr[AddrWidth-1:2];
  assign aligned = paddr[1:0] == 2'b00;
  assign access  = rst_n && psel && penable;
  assign write   = access && pwrite && mapped;
  assign read    = access && !pwrite && mapped;

  always_comb begin
    mapped = 1'b0;
    if (aligned) begin
      unique case (word)
        AddrId, AddrVersion, AddrCtrl, AddrStatus, AddrIntStatus, AddrIntEnable, AddrLaneStatus,
        AddrWeight, AddrBucketRate, AddrBucketDepth, AddrRequestTimeout, AddrReplayTimeout,
        AddrRetrainLimit, AddrWindow, AddrThreshold:
        mapped = 1'b1;
        default: begin
          if (word >= AddrLaneCorrected && word < AddrLaneCorrected + WordWidth'(PlLanes)) begin
            mapped = 1'b1;
          end
          if (word >= AddrLaneWindow && word < AddrLaneWindow + WordWidth'(PlLanes)) begin
            mapped = 1'b1;
          end
          if (word >= AddrCounters && word < AddrCounters + WordWidth'(NumCounters)) begin
            mapped = 1'b1;
          end
        end
      endcase
    end
  end

  // Read mux
  always_comb begin
    read_data = '0;
    unique case (word)
      AddrId: read_data = IdValue;
      AddrVersion: read_data = VersionValue;
      AddrCtrl: read_data[CtrlEnable] = enable_q;
      AddrStatus: begin
        read_data[2:0]  = regs.state;
        read_data[3]    = regs.link_up;
        read_data[4]    = regs.rx_reversed;
        read_data[5]    = regs.rx_trained;
        read_data[11:8] = regs.lane_fail;
      end
      AddrIntStatus: read_data[IntBits-1:0] = int_status_q;
      AddrIntEnable: read_data[IntBits-1:0] = int_enable_q;
      AddrLaneStatus: read_data[PlLanes-1:0] = lane_status_q;
      AddrWeight: read_data[15:0] = {weight1_q, weight0_q};
      AddrBucketRate: read_data[15:0] = bucket_rate_q;
      AddrBucketDepth: read_data[15:0] = bucket_depth_q;
      AddrRequestTimeout: read_data[15:0] = request_timeout_q;
      AddrReplayTimeout: read_data[15:0] = replay_timeout_q;
      AddrRetrainLimit: read_data[15:0] = retrain_limit_q;
      AddrWindow: read_data[WindowWidth-1:0] = window_q;
      AddrThreshold: read_data[WindowCountWidth-1:0] = threshold_q;
      default: begin
        for (int lane = 0; lane < PlLanes; lane++) begin
          if (word == AddrLaneCorrected + WordWidth'(lane)) read_data = lane_corrected[lane];
          if (word == AddrLaneWindow + WordWidth'(lane)) begin
            read_data[WindowCountWidth-1:0] = lane_window[lane];
          end
        end
        for (int index = 0; index < NumCounters; index++) begin
          if (word == AddrCounters + WordWidth'(index)) read_data = counter_q[index];
        end
      end
    endcase
  end

  assign prdata  = read ? read_data : '0;
  assign pready  = rst_n;
  assign pslverr = access && !mapped;

  // Configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q          <= 1'b1;
      weight0_q         <= WeightReset;
      weight1_q         <= WeightReset;
      bucket_rate_q     <= BucketRateReset;
      bucket_depth_q    <= BucketDepthReset;
      request_timeout_q <= RequestTimeoutReset;
      replay_timeout_q  <= ReplayTimeoutReset;
      retrain_limit_q   <= RetrainLimitReset;
      window_q          <= WindowReset;
      threshold_q       <= ThresholdReset;
      int_enable_q      <= '0;
    end else if (write) begin
      unique case (word)
        AddrCtrl: enable_q <= pwdata[CtrlEnable];
        AddrIntEnable: int_enable_q <= pwdata[IntBits-1:0];
        AddrWeight: begin
          weight0_q <= pwdata[7:0];
          weight1_q <= pwdata[15:8];
        end
        AddrBucketRate: bucket_rate_q <= pwdata[15:0];
        AddrBucketDepth: bucket_depth_q <= pwdata[15:0];
        AddrRequestTimeout: request_timeout_q <= pwdata[15:0];
        AddrReplayTimeout: replay_timeout_q <= pwdata[15:0];
        AddrRetrainLimit: retrain_limit_q <= pwdata[15:0];
        AddrWindow: window_q <= pwdata[WindowWidth-1:0];
        AddrThreshold: threshold_q <= pwdata[WindowCountWidth-1:0];
        default: ;
      endcase
    end
  end

  // A written 0 is used as 1. We note the zero at the write, so the value used is the register
  // with one OR on bit 0, and the window end compare gets its last position ready-made.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_timeout_zero_q <= 1'b0;
      replay_timeout_zero_q  <= 1'b0;
      retrain_limit_zero_q   <= 1'b0;
      threshold_zero_q       <= 1'b0;
      window_last_q          <= WindowReset - 1'b1;
    end else if (write) begin
      unique case (word)
        AddrRequestTimeout: request_timeout_zero_q <= pwdata[15:0] == '0;
        AddrReplayTimeout: replay_timeout_zero_q <= pwdata[15:0] == '0;
        AddrRetrainLimit: retrain_limit_zero_q <= pwdata[15:0] == '0;
        AddrThreshold: threshold_zero_q <= pwdata[WindowCountWidth-1:0] == '0;
        AddrWindow: begin
          window_last_q <= (pwdata[WindowWidth-1:0] == '0) ? '0 : pwdata[WindowWidth-1:0] - 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Retrain command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retrain_pulse_q <= 1'b0;
    end else begin
      retrain_pulse_q <= write && word == AddrCtrl && pwdata[CtrlRetrain];
    end
  end

  // Configuration out
  assign regs.enable = enable_q;
  assign regs.retrain_cmd = retrain_pulse_q;
  assign regs.weight0 = weight0_q;
  assign regs.weight1 = weight1_q;
  assign regs.bucket_rate = bucket_rate_q;
  assign regs.bucket_depth = bucket_depth_q;
  assign regs.request_timeout = {
    request_timeout_q[15:1], request_timeout_q[0] | request_timeout_zero_q
  };
  assign regs.replay_timeout = {
    replay_timeout_q[15:1], replay_timeout_q[0] | replay_timeout_zero_q
  };
  assign regs.retrain_limit = {retrain_limit_q[15:1], retrain_limit_q[0] | retrain_limit_zero_q};

  // Interrupt events
  always_comb begin
    int_events = '0;
    int_events[IntLinkUp] = regs.ev_link_up;
    int_events[IntLinkDown] = regs.ev_link_down;
    int_events[IntTrainFail] = regs.ev_train_fail;
    int_events[IntRetrain] = regs.ev_retrain;
    int_events[IntColdRestart] = regs.ev_cold;
    int_events[IntProtocolError]  = regs.tx_ack_error || regs.tx_req_error || regs.rx_seq_error
        || regs.place_error || regs.credit_error;
    int_events[IntUncorrectable] = stat.valid && stat.uncorrectable != '0;
    int_events[IntRequestTimeout] = regs.rx_req_timeout;
    int_events[IntReplayTimeout] = regs.rx_replay_timeout;
  end

  // Counter increments
  always_comb begin
    counter_inc                    = '0;
    counter_inc[CntUncorrectable]  = stat.valid ? IncWidth'(stat.uncorrectable) : '0;
    counter_inc[CntRxFlits]        = IncWidth'(regs.rx_flit);
    counter_inc[CntCrcRejects]     = IncWidth'(regs.rx_crc_reject);
    counter_inc[CntFecRejects]     = IncWidth'(regs.rx_fec_reject);
    counter_inc[CntTxData]         = IncWidth'(regs.tx_data);
    counter_inc[CntTxReplays]      = IncWidth'(regs.tx_replay);
    counter_inc[CntRxData]         = IncWidth'(regs.rx_data);
    counter_inc[CntRxDuplicates]   = IncWidth'(regs.rx_duplicate);
    counter_inc[CntReqSent]        = IncWidth'(regs.rx_req_sent);
    counter_inc[CntReqQueued]      = IncWidth'(regs.tx_req_queued);
    counter_inc[CntReqDropped]     = IncWidth'(regs.tx_req_dropped);
    counter_inc[CntReqTimeouts]    = IncWidth'(regs.rx_req_timeout);
    counter_inc[CntReplayTimeouts] = IncWidth'(regs.rx_replay_timeout);
    counter_inc[CntRetrains]       = IncWidth'(regs.ev_retrain);
    counter_inc[CntColdRestarts]   = IncWidth'(regs.ev_cold);
    counter_inc[CntFlushDropped]   = IncWidth'(regs.tx_flush_dropped);
    counter_inc[CntAckErrors]      = IncWidth'(regs.tx_ack_error);
    counter_inc[CntReqErrors]      = IncWidth'(regs.tx_req_error);
    counter_inc[CntSeqErrors]      = IncWidth'(regs.rx_seq_error);
    counter_inc[CntPlaceErrors]    = IncWidth'(regs.place_error);
    counter_inc[CntCreditErrors]   = IncWidth'(regs.credit_error);
  end

  // Entry registers. The protocol errors in particular come late in the cycle out of deep decode
  // logic in the units, so nothing is added or ORed before this register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_events_q  <= '0;
      counter_inc_q <= '0;
    end else begin
      int_events_q  <= int_events;
      counter_inc_q <= counter_inc;
    end
  end

  // Interrupt and lane status. A bit set by an event in the cycle software clears it stays set.
  always_comb begin
    int_set = int_events_q;
    int_set[IntThreshold] = |threshold_event;
  end

  assign int_clear = write && word == AddrIntStatus ? pwdata[IntBits-1:0] : '0;
  assign lane_status_clear = write && word == AddrLaneStatus ? pwdata[PlLanes-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q  <= '0;
      lane_status_q <= '0;
    end else begin
      int_status_q  <= (int_status_q & ~int_clear) | int_set;
      lane_status_q <= (lane_status_q & ~lane_status_clear) | threshold_event;
    end
  end

  assign irq = rst_n && |(int_status_q & int_enable_q);

  // Counter clears, by a write of any data or by the clear command
  assign clear_all = write && word == AddrCtrl && pwdata[CtrlClearCounters];

  always_comb begin
    for (int index = 0; index < NumCounters; index++) begin
      counter_clear[index] = clear_all || (write && word == AddrCounters + WordWidth'(index));
    end
    for (int lane = 0; lane < PlLanes; lane++) begin
      lane_clear[lane] = clear_all || (write && word == AddrLaneCorrected + WordWidth'(lane));
    end
  end

  for (genvar index = 0; index < NumCounters; index++) begin : g_counter
    kor_sat_counter #(
        .Width   (DataWidth),
        .IncWidth(IncWidth)
    ) u_counter (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(counter_clear[index]),
        .inc  (counter_inc_q[index]),
        .count(counter_q[index])
    );
  end

  // Lane statistics
  kor_plink_lane_stats u_lane_stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .stat           (stat),
      .window_last    (window_last_q),
      .threshold      ({threshold_q[WindowCountWidth-1:1], threshold_q[0] | threshold_zero_q}),
      .lifetime_clear (lane_clear),
      .lifetime       (lane_corrected),
      .window_count   (lane_window),
      .window_end     (window_end),
      .threshold_event(threshold_event)
  );

endmodule
