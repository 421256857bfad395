// APB3 register block of the adapter.
// Every access completes in its access phase without wait states, and read data is a plain
// mux of the registers, so a read sees the value before that cycle's update. The event pulses
// and byte counts of the units are registered on entry and then added to saturating counters
// and interrupt status bits, one cycle after the unit raised them. Configuration and the
// retrain and acknowledgement pulses leave from registers.

module kor_apb_regs
  import kor_pkg::*;
#(
    parameter  int unsigned NumLanes  = 18,
    parameter  bit          SpareEn   = 1'b1,
    parameter  bit          CtrlEn    = 1'b1,
    localparam int unsigned AddrWidth = 12,
    localparam int unsigned DataWidth = 32
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic           [AddrWidth-1:0] paddr,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic           [DataWidth-1:0] pwdata,
    output logic           [DataWidth-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    output logic                           irq,
           kor_reg_if.regs                 regs
);

  localparam int unsigned WordWidth = AddrWidth - 2;
  localparam int unsigned IncWidth = 8;
  localparam int unsigned IntBits = 9;
  localparam int unsigned NumCounters = 18;

  // Word addresses
  localparam logic [WordWidth-1:0] AddrId = WordWidth'(12'h000 >> 2);
  localparam logic [WordWidth-1:0] AddrVersion = WordWidth'(12'h004 >> 2);
  localparam logic [WordWidth-1:0] AddrBuild = WordWidth'(12'h008 >> 2);
  localparam logic [WordWidth-1:0] AddrCtrl = WordWidth'(12'h00C >> 2);
  localparam logic [WordWidth-1:0] AddrStatus = WordWidth'(12'h010 >> 2);
  localparam logic [WordWidth-1:0] AddrTxMask = WordWidth'(12'h014 >> 2);
  localparam logic [WordWidth-1:0] AddrRxMask = WordWidth'(12'h018 >> 2);
  localparam logic [WordWidth-1:0] AddrTxMap0 = WordWidth'(12'h01C >> 2);
  localparam logic [WordWidth-1:0] AddrTxMap1 = WordWidth'(12'h020 >> 2);
  localparam logic [WordWidth-1:0] AddrTxMap2 = WordWidth'(12'h024 >> 2);
  localparam logic [WordWidth-1:0] AddrRxMap0 = WordWidth'(12'h028 >> 2);
  localparam logic [WordWidth-1:0] AddrRxMap1 = WordWidth'(12'h02C >> 2);
  localparam logic [WordWidth-1:0] AddrRxMap2 = WordWidth'(12'h030 >> 2);
  localparam logic [WordWidth-1:0] AddrIntStatus = WordWidth'(12'h034 >> 2);
  localparam logic [WordWidth-1:0] AddrIntEnable = WordWidth'(12'h038 >> 2);
  localparam logic [WordWidth-1:0] AddrMgmtAck = WordWidth'(12'h03C >> 2);
  localparam logic [WordWidth-1:0] AddrWindow = WordWidth'(12'h040 >> 2);
  localparam logic [WordWidth-1:0] AddrThreshold = WordWidth'(12'h044 >> 2);
  localparam logic [WordWidth-1:0] AddrLead = WordWidth'(12'h048 >> 2);
  localparam logic [WordWidth-1:0] AddrReplayTimeout = WordWidth'(12'h04C >> 2);
  localparam logic [WordWidth-1:0] AddrRetrainLimit = WordWidth'(12'h050 >> 2);
  localparam logic [WordWidth-1:0] AddrWeight = WordWidth'(12'h054 >> 2);
  localparam logic [WordWidth-1:0] AddrBucketRate = WordWidth'(12'h058 >> 2);
  localparam logic [WordWidth-1:0] AddrBucketDepth = WordWidth'(12'h05C >> 2);
  localparam logic [WordWidth-1:0] AddrLaneErr = WordWidth'(12'h080 >> 2);
  localparam logic [WordWidth-1:0] AddrCounters = WordWidth'(12'h100 >> 2);

  // Reset values
  localparam logic [DataWidth-1:0] IdValue = 32'h4B44_3244;
  localparam logic [DataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam logic [23:0] WindowReset = 24'd4096;
  localparam logic [15:0] ThresholdReset = 16'd8;
  localparam logic [15:0] LeadReset = 16'd64;
  localparam logic [15:0] ReplayTimeoutReset = 16'd256;
  localparam logic [15:0] RetrainLimitReset = 16'd32;
  localparam logic [7:0] WeightReset = 8'd4;
  localparam logic [15:0] BucketRateReset = 16'h0800;
  localparam logic [15:0] BucketDepthReset = 16'h0200;

  // Counter order from 0x100 upward
  typedef enum int unsigned {
    CntMultiErr   = 0,
    CntTxFlits    = 1,
    CntRxFlits    = 2,
    CntRxRejected = 3,
    CntReplays    = 4,
    CntNaks       = 5,
    CntRetrains   = 6,
    CntDropped    = 7,
    CntTxBytes0   = 8,
    CntTxBytes1   = 9,
    CntTxBytes2   = 10,
    CntRxBytes0   = 11,
    CntRxBytes1   = 12,
    CntRxBytes2   = 13,
    CntIngErr0    = 14,
    CntIngErr1    = 15,
    CntIngErr2    = 16,
    CntProtoErr   = 17
  } counter_e;

  // Interrupt status bits
  typedef enum int unsigned {
    IntLinkUp       = 0,
    IntLinkDown     = 1,
    IntAckNeeded    = 2,
    IntSwitched     = 3,
    IntRetrain      = 4,
    IntThreshold    = 5,
    IntIngressError = 6,
    IntPartnerCold  = 7,
    IntProtoError   = 8
  } int_bit_e;

  logic [  WordWidth-1:0]                word;
  logic                                  access;
  logic                                  write;
  logic                                  read;
  logic                                  aligned;
  logic                                  mapped;
  logic [  DataWidth-1:0]                read_data;

  logic                                  enable_q;
  logic [           23:0]                window_q;
  logic [           15:0]                threshold_q;
  logic [           15:0]                lead_q;
  logic [           15:0]                lead_used_q;
  logic [           15:0]                replay_timeout_q;
  logic [           15:0]                retrain_limit_q;
  logic [            7:0]                weight0_q;
  logic [            7:0]                weight1_q;
  logic [           15:0]                bucket_rate_q;
  logic [           15:0]                bucket_depth_q;
  logic                                  retrain_pulse_q;
  logic                                  mgmt_ack_pulse_q;
  logic [    IntBits-1:0]                int_status_q;
  logic [    IntBits-1:0]                int_enable_q;
  logic [    IntBits-1:0]                int_events;
  logic [    IntBits-1:0]                int_events_q;

  logic [   NumLanes-1:0][DataWidth-1:0] lane_err_q;
  logic [   NumLanes-1:0]                lane_err_clear;
  logic [NumCounters-1:0][DataWidth-1:0] counter_q;
  logic [NumCounters-1:0][ IncWidth-1:0] counter_inc;
  logic [NumCounters-1:0][ IncWidth-1:0] counter_inc_q;
  logic [   NumLanes-1:0]                lane_err_inc_q;
  logic [NumCounters-1:0]                counter_clear;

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
        AddrId, AddrVersion, AddrBuild, AddrCtrl, AddrStatus, AddrTxMask, AddrRxMask, AddrTxMap0,
        AddrTxMap1, AddrTxMap2, AddrRxMap0, AddrRxMap1, AddrRxMap2, AddrIntStatus, AddrIntEnable,
        AddrMgmtAck, AddrWindow, AddrThreshold, AddrLead, AddrReplayTimeout, AddrRetrainLimit,
        AddrWeight, AddrBucketRate, AddrBucketDepth:
        mapped = 1'b1;
        default: begin
          if (word >= AddrLaneErr && word < AddrLaneErr + WordWidth'(NumLanes)) mapped = 1'b1;
          if (word >= AddrCounters && word < AddrCounters + WordWidth'(NumCounters)) mapped = 1'b1;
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
      AddrBuild: begin
        read_data[0]    = SpareEn;
        read_data[1]    = CtrlEn;
        read_data[12:8] = 5'(NumLanes);
      end
      AddrCtrl: read_data[0] = enable_q;
      AddrStatus: begin
        read_data[2:0] = regs.ctrl_status.state;
        read_data[3]   = regs.ctrl_status.link_up;
        read_data[4]   = regs.ctrl_status.rx_reversed;
        read_data[5]   = regs.ctrl_status.tx_half;
        read_data[6]   = regs.ctrl_status.rx_half;
        read_data[7]   = regs.ctrl_status.ack_pending;
        read_data[8]   = regs.ctrl_status.rx_flit_mode;
        read_data[9]   = regs.ctrl_status.tx_flit_mode;
      end
      AddrTxMask: read_data[MaxLanes-1:0] = regs.ctrl_status.tx_mask;
      AddrRxMask: read_data[MaxLanes-1:0] = regs.ctrl_status.rx_mask;
      AddrTxMap0: read_data[29:0] = regs.ctrl_status.tx_map[5:0];
      AddrTxMap1: read_data[29:0] = regs.ctrl_status.tx_map[11:6];
      AddrTxMap2: read_data[19:0] = regs.ctrl_status.tx_map[15:12];
      AddrRxMap0: read_data[29:0] = regs.ctrl_status.rx_map[5:0];
      AddrRxMap1: read_data[29:0] = regs.ctrl_status.rx_map[11:6];
      AddrRxMap2: read_data[19:0] = regs.ctrl_status.rx_map[15:12];
      AddrIntStatus: read_data[IntBits-1:0] = int_status_q;
      AddrIntEnable: read_data[IntBits-1:0] = int_enable_q;
      AddrWindow: read_data[23:0] = window_q;
      AddrThreshold: read_data[15:0] = threshold_q;
      AddrLead: read_data[15:0] = lead_q;
      AddrReplayTimeout: read_data[15:0] = replay_timeout_q;
      AddrRetrainLimit: read_data[15:0] = retrain_limit_q;
      AddrWeight: read_data[15:0] = {weight1_q, weight0_q};
      AddrBucketRate: read_data[15:0] = bucket_rate_q;
      AddrBucketDepth: read_data[15:0] = bucket_depth_q;
      default: begin
        for (int p = 0; p < NumLanes; p++) begin
          if (word == AddrLaneErr + WordWidth'(p)) read_data = lane_err_q[p];
        end
        for (int c = 0; c < NumCounters; c++) begin
          if (word == AddrCounters + WordWidth'(c)) read_data = counter_q[c];
        end
      end
    endcase
  end

  assign prdata  = read ? read_data : '0;
  // No transfer completes while the block is in reset
  assign pready  = rst_n;
  assign pslverr = rst_n && access && !mapped;

  // Configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q         <= 1'b1;
      window_q         <= WindowReset;
      threshold_q      <= ThresholdReset;
      lead_q           <= LeadReset;
      replay_timeout_q <= ReplayTimeoutReset;
      retrain_limit_q  <= RetrainLimitReset;
      weight0_q        <= WeightReset;
      weight1_q        <= WeightReset;
      bucket_rate_q    <= BucketRateReset;
      bucket_depth_q   <= BucketDepthReset;
      int_enable_q     <= '0;
    end else if (write) begin
      unique case (word)
        AddrCtrl: enable_q <= pwdata[0];
        AddrIntEnable: int_enable_q <= pwdata[IntBits-1:0];
        AddrWindow: window_q <= pwdata[23:0];
        AddrThreshold: threshold_q <= pwdata[15:0];
        AddrLead: lead_q <= pwdata[15:0];
        AddrReplayTimeout: replay_timeout_q <= pwdata[15:0];
        AddrRetrainLimit: retrain_limit_q <= pwdata[15:0];
        AddrWeight: begin
          weight0_q <= pwdata[7:0];
          weight1_q <= pwdata[15:8];
        end
        AddrBucketRate: bucket_rate_q <= pwdata[15:0];
        AddrBucketDepth: bucket_depth_q <= pwdata[15:0];
        default: ;
      endcase
    end
  end

  // A written 0 of LEAD is taken as 1 at the write rather than at the output, so that the
  // compare stays off the sideband's switch-flit adder
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_used_q <= LeadReset;
    end else if (write && word == AddrLead) begin
      lead_used_q <= (pwdata[15:0] == '0) ? 16'd1 : pwdata[15:0];
    end
  end

  // Command pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retrain_pulse_q  <= 1'b0;
      mgmt_ack_pulse_q <= 1'b0;
    end else begin
      retrain_pulse_q  <= write && word == AddrCtrl && pwdata[1];
      mgmt_ack_pulse_q <= write && word == AddrMgmtAck && pwdata[0];
    end
  end

  // Configuration out, with the zero values that mean one
  always_comb begin
    regs.cfg                = '0;
    regs.cfg.enable         = enable_q;
    regs.cfg.retrain_cmd    = retrain_pulse_q;
    regs.cfg.mgmt_ack       = mgmt_ack_pulse_q;
    regs.cfg.window         = (window_q == '0) ? 24'd1 : window_q;
    regs.cfg.threshold      = (threshold_q == '0) ? 16'd1 : threshold_q;
    regs.cfg.lead           = lead_used_q;
    regs.cfg.replay_timeout = replay_timeout_q;
    regs.cfg.retrain_limit  = retrain_limit_q;
    regs.cfg.weight0        = (weight0_q == '0) ? 8'd1 : weight0_q;
    regs.cfg.weight1        = (weight1_q == '0) ? 8'd1 : weight1_q;
    regs.cfg.bucket_rate    = bucket_rate_q;
    regs.cfg.bucket_depth   = bucket_depth_q;
  end

  // Interrupt events
  always_comb begin
    int_events = '0;
    int_events[IntLinkUp] = regs.ctrl_status.ev_link_up;
    int_events[IntLinkDown] = regs.ctrl_status.ev_link_down;
    int_events[IntAckNeeded] = regs.ctrl_status.ev_ack_needed;
    int_events[IntSwitched] = regs.ctrl_status.ev_switched;
    int_events[IntRetrain] = regs.ctrl_status.ev_retrain;
    int_events[IntThreshold] = regs.monitor_events.threshold;
    int_events[IntIngressError] = |regs.arb_events.ingress_error;
    int_events[IntPartnerCold] = regs.ctrl_status.ev_partner_cold;
    int_events[IntProtoError]   = regs.retry_tx_events.ack_error || regs.retry_rx_events.seq_error
        || regs.arb_events.credit_error;
  end

  // Status bits are cleared by writing ones, and an event in the same cycle wins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q <= '0;
    end else begin
      if (write && word == AddrIntStatus) begin
        int_status_q <= (int_status_q & ~pwdata[IntBits-1:0]) | int_events_q;
      end else begin
        int_status_q <= int_status_q | int_events_q;
      end
    end
  end

  assign irq = |(int_status_q & int_enable_q);

  // Counter increments
  always_comb begin
    counter_inc = '0;
    counter_inc[CntMultiErr] = IncWidth'(regs.monitor_events.multi_error);
    counter_inc[CntTxFlits] = IncWidth'(regs.retry_tx_events.tx_flit);
    counter_inc[CntRxFlits] = IncWidth'(regs.unpack_events.rx_flit);
    counter_inc[CntRxRejected] = IncWidth'(regs.unpack_events.rx_rejected);
    counter_inc[CntReplays] = IncWidth'(regs.retry_tx_events.replay);
    counter_inc[CntNaks] = IncWidth'(regs.retry_rx_events.nak);
    counter_inc[CntRetrains] = IncWidth'(regs.ctrl_status.ev_retrain);
    counter_inc[CntDropped] = IncWidth'(regs.retry_tx_events.dropped);
    counter_inc[CntTxBytes0] = IncWidth'(regs.arb_events.tx_bytes[ClassCell0]);
    counter_inc[CntTxBytes1] = IncWidth'(regs.arb_events.tx_bytes[ClassCell1]);
    counter_inc[CntTxBytes2] = IncWidth'(regs.arb_events.tx_bytes[ClassCtrl]);
    counter_inc[CntRxBytes0] = IncWidth'(regs.rxbuf_events.rx_bytes[ClassCell0]);
    counter_inc[CntRxBytes1] = IncWidth'(regs.rxbuf_events.rx_bytes[ClassCell1]);
    counter_inc[CntRxBytes2] = IncWidth'(regs.rxbuf_events.rx_bytes[ClassCtrl]);
    counter_inc[CntIngErr0] = IncWidth'(regs.arb_events.ingress_error[ClassCell0]);
    counter_inc[CntIngErr1] = IncWidth'(regs.arb_events.ingress_error[ClassCell1]);
    counter_inc[CntIngErr2] = IncWidth'(regs.arb_events.ingress_error[ClassCtrl]);
    counter_inc[CntProtoErr]   = IncWidth'(regs.retry_tx_events.ack_error)
        + IncWidth'(regs.retry_rx_events.seq_error) + IncWidth'(regs.arb_events.credit_error);
  end

  // Event inputs are registered here because some of them, the protocol errors in particular,
  // arrive late in the cycle from deep decode logic in the units.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_events_q   <= '0;
      counter_inc_q  <= '0;
      lane_err_inc_q <= '0;
    end else begin
      int_events_q   <= int_events;
      counter_inc_q  <= counter_inc;
      lane_err_inc_q <= regs.monitor_events.lane_error[NumLanes-1:0];
    end
  end

  always_comb begin
    for (int c = 0; c < NumCounters; c++) begin
      counter_clear[c] = write && word == AddrCounters + WordWidth'(c);
    end
    for (int p = 0; p < NumLanes; p++) begin
      lane_err_clear[p] = write && word == AddrLaneErr + WordWidth'(p);
    end
  end

  // Event counters
  for (genvar c = 0; c < NumCounters; c++) begin : g_counter
    kor_sat_counter #(
        .Width(DataWidth),
        .IncWidth(IncWidth)
    ) u_counter (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(counter_clear[c]),
        .inc  (counter_inc_q[c]),
        .count(counter_q[c])
    );
  end

  // Lifetime lane error counters
  for (genvar p = 0; p < NumLanes; p++) begin : g_lane_err
    kor_sat_counter #(
        .Width(DataWidth),
        .IncWidth(IncWidth)
    ) u_counter (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(lane_err_clear[p]),
        .inc  (IncWidth'(lane_err_inc_q[p])),
        .count(lane_err_q[p])
    );
  end

endmodule
