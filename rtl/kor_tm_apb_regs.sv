// APB3 register block of the traffic manager.
// Accesses complete without wait states, and a read is a plain mux of the registers, so it
// sees the value before that cycle's update. Cell events, flush progress and the XOFF state
// are registered on entry and land in the counters and interrupt status one cycle later.
// The 48-bit byte counters are read through one shadow register loaded by a low-word read.

module kor_tm_apb_regs #(
    parameter int unsigned PAUSE_RESPONSE = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                [11:0] paddr,
    input  logic                       psel,
    input  logic                       penable,
    input  logic                       pwrite,
    input  logic                [31:0] pwdata,
    output logic                [31:0] prdata,
    output logic                       pready,
    output logic                       pslverr,
    output logic                       irq,
           kor_tm_cfg_if.regs          cfg,
           kor_tm_acct_if.regs         acct,
           kor_tm_flush_if.regs        flush,
           kor_tm_queue_if.regs        queue,
           kor_tm_event_if.regs        in0,
           kor_tm_event_if.regs        in1,
           kor_tm_event_if.regs        out0,
           kor_tm_event_if.regs        out1
);

  import kor_tm_pkg::*;

  localparam int unsigned AddrWidth = 12;
  localparam int unsigned DataWidth = 32;
  localparam int unsigned WordWidth = AddrWidth - 2;
  localparam int unsigned BlockWidth = 4;
  localparam int unsigned OffsetWidth = 4;
  localparam int unsigned ShadowWidth = WideCounterWidth - CounterWidth;

  // Address regions, paddr[11:10]
  localparam logic [1:0] RegionGlobal = 2'd0;
  localparam logic [1:0] RegionPg = 2'd1;
  localparam logic [1:0] RegionQueue = 2'd2;

  // Global word addresses
  localparam logic [WordWidth-1:0] AddrId = WordWidth'(12'h000 >> 2);
  localparam logic [WordWidth-1:0] AddrVersion = WordWidth'(12'h004 >> 2);
  localparam logic [WordWidth-1:0] AddrBuild = WordWidth'(12'h008 >> 2);
  localparam logic [WordWidth-1:0] AddrCtrl = WordWidth'(12'h00C >> 2);
  localparam logic [WordWidth-1:0] AddrFlush = WordWidth'(12'h010 >> 2);
  localparam logic [WordWidth-1:0] AddrStatus = WordWidth'(12'h014 >> 2);
  localparam logic [WordWidth-1:0] AddrMaxLength = WordWidth'(12'h018 >> 2);
  localparam logic [WordWidth-1:0] AddrHeadroomPool = WordWidth'(12'h01C >> 2);
  localparam logic [WordWidth-1:0] AddrReserve = WordWidth'(12'h020 >> 2);
  localparam logic [WordWidth-1:0] AddrSharedSize = WordWidth'(12'h024 >> 2);
  localparam logic [WordWidth-1:0] AddrSharedUsed = WordWidth'(12'h028 >> 2);
  localparam logic [WordWidth-1:0] AddrHeadroomUsed = WordWidth'(12'h02C >> 2);
  localparam logic [WordWidth-1:0] AddrFreeUnits = WordWidth'(12'h030 >> 2);
  localparam logic [WordWidth-1:0] AddrFreeLow = WordWidth'(12'h034 >> 2);
  localparam logic [WordWidth-1:0] AddrIntStatus = WordWidth'(12'h038 >> 2);
  localparam logic [WordWidth-1:0] AddrIntEnable = WordWidth'(12'h03C >> 2);
  localparam logic [WordWidth-1:0] AddrPauseStatus = WordWidth'(12'h040 >> 2);
  localparam logic [WordWidth-1:0] AddrCutCells = WordWidth'(12'h044 >> 2);
  localparam logic [WordWidth-1:0] AddrFlushedCells = WordWidth'(12'h048 >> 2);
  localparam logic [WordWidth-1:0] AddrExhaustEvents = WordWidth'(12'h04C >> 2);
  localparam logic [WordWidth-1:0] AddrDroppedCells = WordWidth'(12'h050 >> 2);

  // PG block word offsets
  localparam logic [OffsetWidth-1:0] PgCfg = OffsetWidth'(6'h00 >> 2);
  localparam logic [OffsetWidth-1:0] PgMin = OffsetWidth'(6'h04 >> 2);
  localparam logic [OffsetWidth-1:0] PgHeadroom = OffsetWidth'(6'h08 >> 2);
  localparam logic [OffsetWidth-1:0] PgHyst = OffsetWidth'(6'h0C >> 2);
  localparam logic [OffsetWidth-1:0] PgUse = OffsetWidth'(6'h10 >> 2);
  localparam logic [OffsetWidth-1:0] PgWatermark = OffsetWidth'(6'h14 >> 2);
  localparam logic [OffsetWidth-1:0] PgCells = OffsetWidth'(6'h18 >> 2);
  localparam logic [OffsetWidth-1:0] PgBytesLo = OffsetWidth'(6'h1C >> 2);
  localparam logic [OffsetWidth-1:0] PgBytesHi = OffsetWidth'(6'h20 >> 2);
  localparam logic [OffsetWidth-1:0] PgDropped = OffsetWidth'(6'h24 >> 2);
  localparam logic [OffsetWidth-1:0] PgCut = OffsetWidth'(6'h28 >> 2);
  localparam logic [OffsetWidth-1:0] PgXoff = OffsetWidth'(6'h2C >> 2);
  localparam logic [OffsetWidth-1:0] PgPaused = OffsetWidth'(6'h30 >> 2);

  // Queue block word offsets
  localparam logic [OffsetWidth-1:0] QueueCfg = OffsetWidth'(6'h00 >> 2);
  localparam logic [OffsetWidth-1:0] QueueMin = OffsetWidth'(6'h04 >> 2);
  localparam logic [OffsetWidth-1:0] QueueUse = OffsetWidth'(6'h08 >> 2);
  localparam logic [OffsetWidth-1:0] QueueWatermark = OffsetWidth'(6'h0C >> 2);
  localparam logic [OffsetWidth-1:0] QueueCells = OffsetWidth'(6'h10 >> 2);
  localparam logic [OffsetWidth-1:0] QueueBytesLo = OffsetWidth'(6'h14 >> 2);
  localparam logic [OffsetWidth-1:0] QueueBytesHi = OffsetWidth'(6'h18 >> 2);
  localparam logic [OffsetWidth-1:0] QueueDropped = OffsetWidth'(6'h1C >> 2);
  localparam logic [OffsetWidth-1:0] QueueCut = OffsetWidth'(6'h20 >> 2);
  localparam logic [OffsetWidth-1:0] QueueFlushed = OffsetWidth'(6'h24 >> 2);
  localparam logic [OffsetWidth-1:0] QueueSent = OffsetWidth'(6'h28 >> 2);
  localparam logic [OffsetWidth-1:0] QueueSentBytesLo = OffsetWidth'(6'h2C >> 2);
  localparam logic [OffsetWidth-1:0] QueueSentBytesHi = OffsetWidth'(6'h30 >> 2);
  localparam logic [OffsetWidth-1:0] LastBlockOffset = OffsetWidth'(6'h30 >> 2);

  // Identification and reset values
  localparam logic [DataWidth-1:0] IdValue = 32'h4B54_4D47;
  localparam logic [DataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam logic [NumPorts-1:0] CtrlReset = '1;
  localparam int unsigned HeadroomUnits = PAUSE_RESPONSE + PauseMargin +
      (DefaultMaxLength + UnitBytes - 1) / UnitBytes;
  localparam unit_count_t PgHeadroomReset = UnitCountWidth'(HeadroomUnits);
  localparam unit_count_t HeadroomPoolReset = UnitCountWidth'(2 * HeadroomUnits);
  localparam unit_count_t ReserveReset = UnitCountWidth'(144);
  localparam weight_t WeightReset = WeightWidth'(1);
  localparam pg_cfg_t PgCfgReset = '{
      lossless: 1'b0,
      alpha: alpha_t'(AlphaOne),
      min: UnitCountWidth'(8),
      headroom: PgHeadroomReset,
      hysteresis: UnitCountWidth'(8)
  };
  localparam queue_cfg_t QueueCfgReset = '{
      strict: 1'b0,
      alpha: alpha_t'(AlphaOne),
      weight: WeightReset,
      min: '0
  };

  if (PAUSE_RESPONSE < 1 || PAUSE_RESPONSE > 255) begin : g_pause_response_range
    $error("PAUSE_RESPONSE must lie between 1 and 255");
  end

  // Access decode
  logic          [   WordWidth-1:0]                       word;
  logic          [             1:0]                       region;
  logic          [  BlockWidth-1:0]                       block;
  logic          [ OffsetWidth-1:0]                       offset;
  logic                                                   access;
  logic                                                   mapped;
  logic                                                   write;
  logic                                                   read;
  logic                                                   global_write;
  logic          [      NumPgs-1:0]                       pg_write;
  logic          [   NumQueues-1:0]                       queue_write;

  // Registers
  logic          [    NumPorts-1:0]                       port_enable_q;
  cell_length_t                                           max_length_q;
  unit_count_t                                            headroom_pool_q;
  unit_count_t                                            reserve_q;
  pg_cfg_t                                                pg_q                   [   NumPgs];
  pg_cfg_t                                                pg_next                [   NumPgs];
  queue_cfg_t                                             queue_q                [NumQueues];
  queue_cfg_t                                             queue_next             [NumQueues];
  unit_count_t                                            free_low_q;
  unit_count_t                                            pg_watermark_q         [   NumPgs];
  unit_count_t                                            queue_watermark_q      [NumQueues];
  logic          [     NumIrqs-1:0]                       int_status_q;
  logic          [     NumIrqs-1:0]                       int_enable_q;
  logic          [     NumIrqs-1:0]                       int_events;
  logic          [     NumIrqs-1:0]                       int_clear;
  logic          [    NumPorts-1:0]                       flush_start_q;
  logic          [ ShadowWidth-1:0]                       shadow_q;

  // Entry registers
  logic          [    NumPorts-1:0]                       in_valid_q;
  queue_t        [    NumPorts-1:0]                       in_queue_q;
  cell_length_t  [    NumPorts-1:0]                       in_bytes_q;
  cell_outcome_e [    NumPorts-1:0]                       in_outcome_q;
  logic          [    NumPorts-1:0]                       in_exhaust_q;
  logic          [    NumPorts-1:0]                       out_valid_q;
  prio_t         [    NumPorts-1:0]                       out_prio_q;
  cell_length_t  [    NumPorts-1:0]                       out_bytes_q;
  cell_outcome_e [    NumPorts-1:0]                       out_outcome_q;
  logic                                                   moved_valid_q;
  queue_t                                                 moved_queue_q;
  unit_count_t                                            moved_cells_q;
  logic          [      NumPgs-1:0]                       xoff_q;
  logic          [      NumPgs-1:0]                       xoff_prev_q;
  logic          [    NumPorts-1:0]                       busy_q;
  logic          [    NumPorts-1:0]                       busy_prev_q;

  // Counter clears and counts
  logic                                                   cut_cells_clear;
  logic                                                   flushed_cells_clear;
  logic                                                   exhaust_events_clear;
  logic                                                   dropped_cells_clear;
  logic          [      NumPgs-1:0]                       pg_cells_clear;
  logic          [      NumPgs-1:0]                       pg_bytes_clear;
  logic          [      NumPgs-1:0]                       pg_dropped_clear;
  logic          [      NumPgs-1:0]                       pg_cut_clear;
  logic          [      NumPgs-1:0]                       pg_xoff_clear;
  logic          [      NumPgs-1:0]                       pg_paused_clear;
  logic          [   NumQueues-1:0]                       queue_cells_clear;
  logic          [   NumQueues-1:0]                       queue_bytes_clear;
  logic          [   NumQueues-1:0]                       queue_dropped_clear;
  logic          [   NumQueues-1:0]                       queue_cut_clear;
  logic          [   NumQueues-1:0]                       queue_flushed_clear;
  logic          [   NumQueues-1:0]                       queue_sent_clear;
  logic          [   NumQueues-1:0]                       queue_sent_bytes_clear;

  logic          [CounterWidth-1:0]                       cut_cells;
  logic          [CounterWidth-1:0]                       flushed_cells;
  logic          [CounterWidth-1:0]                       exhaust_events;
  logic          [CounterWidth-1:0]                       dropped_cells;
  logic          [      NumPgs-1:0][    CounterWidth-1:0] pg_cells;
  logic          [      NumPgs-1:0][WideCounterWidth-1:0] pg_bytes;
  logic          [      NumPgs-1:0][    CounterWidth-1:0] pg_dropped;
  logic          [      NumPgs-1:0][    CounterWidth-1:0] pg_cut;
  logic          [      NumPgs-1:0][    CounterWidth-1:0] pg_xoff;
  logic          [      NumPgs-1:0][    CounterWidth-1:0] pg_paused;
  logic          [   NumQueues-1:0][    CounterWidth-1:0] queue_cells;
  logic          [   NumQueues-1:0][WideCounterWidth-1:0] queue_bytes;
  logic          [   NumQueues-1:0][    CounterWidth-1:0] queue_dropped;
  logic          [   NumQueues-1:0][    CounterWidth-1:0] queue_cut;
  logic          [   NumQueues-1:0][    CounterWidth-1:0] queue_flushed;
  logic          [   NumQueues-1:0][    CounterWidth-1:0] queue_sent;
  logic          [   NumQueues-1:0][WideCounterWidth-1:0] queue_sent_bytes;

  // Read data
  logic          [   DataWidth-1:0]                       global_data;
  logic          [   DataWidth-1:0]                       pg_data;
  logic          [   DataWidth-1:0]                       queue_data;
  logic          [   DataWidth-1:0]                       read_data;
  logic                                                   load_shadow;
  logic          [ ShadowWidth-1:0]                       shadow_next;

  // Access decode
  assign word   = paddr[AddrWidth-1:2];
  assign region = paddr[AddrWidth-1-:2];
  assign block  = paddr[2+OffsetWidth+:BlockWidth];
  assign offset = paddr[2+:OffsetWidth];
  assign access = rst_n && psel && penable;
  assign write  = access && pwrite && mapped;
  assign read   = access && !pwrite && mapped;

  always_comb begin
    mapped = 1'b0;
    if (paddr[1:0] == 2'b00) begin
      unique case (region)
        RegionGlobal: mapped = word <= AddrDroppedCells;
        RegionPg, RegionQueue: mapped = offset <= LastBlockOffset;
        default: mapped = 1'b0;
      endcase
    end
  end

  always_comb begin
    global_write = write && region == RegionGlobal;
    for (int index = 0; index < NumPgs; index++) begin
      pg_write[index] = write && region == RegionPg && block == BlockWidth'(index);
    end
    for (int index = 0; index < NumQueues; index++) begin
      queue_write[index] = write && region == RegionQueue && block == BlockWidth'(index);
    end
  end

  // Global reads
  always_comb begin
    global_data = '0;
    unique case (word)
      AddrId:            global_data = IdValue;
      AddrVersion:       global_data = VersionValue;
      AddrBuild: begin
        global_data[15:0]  = 16'(BufferUnits);
        global_data[23:16] = 8'(PAUSE_RESPONSE);
      end
      AddrCtrl:          global_data[NumPorts-1:0] = port_enable_q;
      AddrStatus: begin
        global_data[NumPorts-1:0] = flush.busy | flush_start_q;
        global_data[NumPorts]     = flush.discard_busy;
      end
      AddrMaxLength:     global_data[CellLengthWidth-1:0] = max_length_q;
      AddrHeadroomPool:  global_data[UnitCountWidth-1:0] = headroom_pool_q;
      AddrReserve:       global_data[UnitCountWidth-1:0] = reserve_q;
      AddrSharedSize:    global_data[UnitCountWidth-1:0] = acct.shared_size;
      AddrSharedUsed:    global_data[UnitCountWidth-1:0] = acct.shared_used;
      AddrHeadroomUsed:  global_data[UnitCountWidth-1:0] = acct.headroom_used;
      AddrFreeUnits:     global_data[UnitCountWidth-1:0] = acct.free_units;
      AddrFreeLow:       global_data[UnitCountWidth-1:0] = free_low_q;
      AddrIntStatus:     global_data[NumIrqs-1:0] = int_status_q;
      AddrIntEnable:     global_data[NumIrqs-1:0] = int_enable_q;
      AddrPauseStatus:   global_data[NumPgs-1:0] = acct.xoff;
      AddrCutCells:      global_data = cut_cells;
      AddrFlushedCells:  global_data = flushed_cells;
      AddrExhaustEvents: global_data = exhaust_events;
      AddrDroppedCells:  global_data = dropped_cells;
      default:           global_data = '0;
    endcase
  end

  // PG block reads
  always_comb begin
    pg_data = '0;
    unique case (offset)
      PgCfg: begin
        pg_data[0]   = pg_q[block].lossless;
        pg_data[6:4] = pg_q[block].alpha;
      end
      PgMin: pg_data[UnitCountWidth-1:0] = pg_q[block].min;
      PgHeadroom: pg_data[UnitCountWidth-1:0] = pg_q[block].headroom;
      PgHyst: pg_data[UnitCountWidth-1:0] = pg_q[block].hysteresis;
      PgUse: begin
        pg_data[UnitCountWidth-1:0] = acct.pg_used[block];
        pg_data[16+:UnitCountWidth] = acct.pg_headroom[block];
      end
      PgWatermark: pg_data[UnitCountWidth-1:0] = pg_watermark_q[block];
      PgCells: pg_data = pg_cells[block];
      PgBytesLo: pg_data = pg_bytes[block][CounterWidth-1:0];
      PgBytesHi: pg_data[ShadowWidth-1:0] = shadow_q;
      PgDropped: pg_data = pg_dropped[block];
      PgCut: pg_data = pg_cut[block];
      PgXoff: pg_data = pg_xoff[block];
      PgPaused: pg_data = pg_paused[block];
      default: pg_data = '0;
    endcase
  end

  // Queue block reads
  always_comb begin
    queue_data = '0;
    unique case (offset)
      QueueCfg: begin
        queue_data[0]    = queue_q[block].strict;
        queue_data[6:4]  = queue_q[block].alpha;
        queue_data[15:8] = queue_q[block].weight;
      end
      QueueMin: queue_data[UnitCountWidth-1:0] = queue_q[block].min;
      QueueUse: begin
        queue_data[UnitCountWidth-1:0] = acct.queue_used[block];
        queue_data[16+:UnitCountWidth] = queue.cells[block];
      end
      QueueWatermark: queue_data[UnitCountWidth-1:0] = queue_watermark_q[block];
      QueueCells: queue_data = queue_cells[block];
      QueueBytesLo: queue_data = queue_bytes[block][CounterWidth-1:0];
      QueueBytesHi: queue_data[ShadowWidth-1:0] = shadow_q;
      QueueDropped: queue_data = queue_dropped[block];
      QueueCut: queue_data = queue_cut[block];
      QueueFlushed: queue_data = queue_flushed[block];
      QueueSent: queue_data = queue_sent[block];
      QueueSentBytesLo: queue_data = queue_sent_bytes[block][CounterWidth-1:0];
      QueueSentBytesHi: queue_data[ShadowWidth-1:0] = shadow_q;
      default: queue_data = '0;
    endcase
  end

  always_comb begin
    unique case (region)
      RegionGlobal: read_data = global_data;
      RegionPg: read_data = pg_data;
      RegionQueue: read_data = queue_data;
      default: read_data = '0;
    endcase
  end

  assign prdata  = read ? read_data : '0;
  assign pready  = rst_n;
  assign pslverr = access && !mapped;

  // Byte counter shadow
  always_comb begin
    load_shadow = 1'b0;
    shadow_next = '0;
    if (read && region == RegionPg && offset == PgBytesLo) begin
      load_shadow = 1'b1;
      shadow_next = pg_bytes[block][WideCounterWidth-1:CounterWidth];
    end
    if (read && region == RegionQueue && offset == QueueBytesLo) begin
      load_shadow = 1'b1;
      shadow_next = queue_bytes[block][WideCounterWidth-1:CounterWidth];
    end
    if (read && region == RegionQueue && offset == QueueSentBytesLo) begin
      load_shadow = 1'b1;
      shadow_next = queue_sent_bytes[block][WideCounterWidth-1:CounterWidth];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (load_shadow) begin
      shadow_q <= shadow_next;
    end
  end

  // Global configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_enable_q   <= CtrlReset;
      max_length_q    <= cell_length_t'(DefaultMaxLength);
      headroom_pool_q <= HeadroomPoolReset;
      reserve_q       <= ReserveReset;
      int_enable_q    <= '0;
    end else if (global_write) begin
      unique case (word)
        AddrCtrl: port_enable_q <= pwdata[NumPorts-1:0];
        AddrMaxLength: max_length_q <= pwdata[CellLengthWidth-1:0];
        AddrHeadroomPool: headroom_pool_q <= pwdata[UnitCountWidth-1:0];
        AddrReserve: reserve_q <= pwdata[UnitCountWidth-1:0];
        AddrIntEnable: int_enable_q <= pwdata[NumIrqs-1:0];
        default: ;
      endcase
    end
  end

  // PG and queue configuration
  always_comb begin
    for (int index = 0; index < NumPgs; index++) begin
      pg_next[index] = pg_q[index];
      if (pg_write[index]) begin
        unique case (offset)
          PgCfg: begin
            pg_next[index].lossless = pwdata[0];
            pg_next[index].alpha    = pwdata[6:4];
          end
          PgMin: pg_next[index].min = pwdata[UnitCountWidth-1:0];
          PgHeadroom: pg_next[index].headroom = pwdata[UnitCountWidth-1:0];
          PgHyst: pg_next[index].hysteresis = pwdata[UnitCountWidth-1:0];
          default: ;
        endcase
      end
    end
    for (int index = 0; index < NumQueues; index++) begin
      queue_next[index] = queue_q[index];
      if (queue_write[index]) begin
        unique case (offset)
          QueueCfg: begin
            queue_next[index].strict = pwdata[0];
            queue_next[index].alpha  = pwdata[6:4];
            queue_next[index].weight = pwdata[15:8];
          end
          QueueMin: queue_next[index].min = pwdata[UnitCountWidth-1:0];
          default:  ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < NumPgs; index++) begin
      if (!rst_n) begin
        pg_q[index] <= PgCfgReset;
      end else begin
        pg_q[index] <= pg_next[index];
      end
    end
    for (int index = 0; index < NumQueues; index++) begin
      if (!rst_n) begin
        queue_q[index] <= QueueCfgReset;
      end else begin
        queue_q[index] <= queue_next[index];
      end
    end
  end

  // Configuration out. A weight or maximum length of 0 leaves as 1, and the register keeps
  // the written value.
  always_comb begin
    cfg.port_enable   = port_enable_q;
    cfg.max_length    = max_length_q == '0 ? cell_length_t'(1) : max_length_q;
    cfg.headroom_pool = headroom_pool_q;
    cfg.reserve       = reserve_q;
    for (int index = 0; index < NumPgs; index++) begin
      cfg.pg[index] = pg_q[index];
    end
    for (int index = 0; index < NumQueues; index++) begin
      cfg.queue[index] = queue_q[index];
      if (queue_q[index].weight == '0) begin
        cfg.queue[index].weight = WeightReset;
      end
    end
  end

  // Watermarks restart from the value of the write cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_low_q <= unit_count_t'(BufferUnits);
    end else if (global_write && word == AddrFreeLow) begin
      free_low_q <= acct.free_units;
    end else if (acct.free_units < free_low_q) begin
      free_low_q <= acct.free_units;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < NumPgs; index++) begin
      if (!rst_n) begin
        pg_watermark_q[index] <= '0;
      end else if (pg_write[index] && offset == PgWatermark) begin
        pg_watermark_q[index] <= acct.pg_used[index];
      end else if (acct.pg_used[index] > pg_watermark_q[index]) begin
        pg_watermark_q[index] <= acct.pg_used[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < NumQueues; index++) begin
      if (!rst_n) begin
        queue_watermark_q[index] <= '0;
      end else if (queue_write[index] && offset == QueueWatermark) begin
        queue_watermark_q[index] <= acct.queue_used[index];
      end else if (acct.queue_used[index] > queue_watermark_q[index]) begin
        queue_watermark_q[index] <= acct.queue_used[index];
      end
    end
  end

  // Flush command. A port counts as flushing from its start pulse on, so that a second write
  // that comes before busy rises starts nothing.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_start_q <= '0;
    end else if (global_write && word == AddrFlush) begin
      flush_start_q <= pwdata[NumPorts-1:0] & ~flush.busy & ~flush_start_q;
    end else begin
      flush_start_q <= '0;
    end
  end

  assign flush.start = flush_start_q;

  // Entry registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q    <= '0;
      in_queue_q    <= '0;
      in_bytes_q    <= '0;
      in_outcome_q  <= {NumPorts{CellStored}};
      in_exhaust_q  <= '0;
      out_valid_q   <= '0;
      out_prio_q    <= '0;
      out_bytes_q   <= '0;
      out_outcome_q <= {NumPorts{CellStored}};
      moved_valid_q <= 1'b0;
      moved_queue_q <= '0;
      moved_cells_q <= '0;
      xoff_q        <= '0;
      xoff_prev_q   <= '0;
      busy_q        <= '0;
      busy_prev_q   <= '0;
    end else begin
      in_valid_q    <= {in1.valid, in0.valid};
      in_queue_q    <= {queue_of(in1.owner), queue_of(in0.owner)};
      in_bytes_q    <= {in1.bytes, in0.bytes};
      in_outcome_q  <= {in1.outcome, in0.outcome};
      in_exhaust_q  <= {in1.exhaust, in0.exhaust};
      out_valid_q   <= {out1.valid, out0.valid};
      out_prio_q    <= {out1.owner.prio, out0.owner.prio};
      out_bytes_q   <= {out1.bytes, out0.bytes};
      out_outcome_q <= {out1.outcome, out0.outcome};
      moved_valid_q <= flush.moved_valid;
      moved_queue_q <= flush.moved_queue;
      moved_cells_q <= flush.moved_cells;
      xoff_q        <= acct.xoff;
      xoff_prev_q   <= xoff_q;
      busy_q        <= flush.busy;
      busy_prev_q   <= busy_q;
    end
  end

  // Interrupts
  always_comb begin
    int_events = '0;
    for (int port = 0; port < NumPorts; port++) begin
      int_events[IrqCut] |= in_valid_q[port] && in_outcome_q[port] == CellCut;
      int_events[IrqDrop] |= in_valid_q[port] && in_outcome_q[port] == CellDropped;
      int_events[IrqExhaust] |= in_exhaust_q[port];
    end
    int_events[IrqFlushDone0] = busy_prev_q[0] && !busy_q[0];
    int_events[IrqFlushDone1] = busy_prev_q[1] && !busy_q[1];
  end

  assign int_clear = global_write && word == AddrIntStatus ? pwdata[NumIrqs-1:0] : '0;

  // An event in the cycle of its clear wins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q <= '0;
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | int_events;
    end
  end

  assign irq                  = rst_n && |(int_status_q & int_enable_q);

  // Counter clears
  assign cut_cells_clear      = global_write && word == AddrCutCells;
  assign flushed_cells_clear  = global_write && word == AddrFlushedCells;
  assign exhaust_events_clear = global_write && word == AddrExhaustEvents;
  assign dropped_cells_clear  = global_write && word == AddrDroppedCells;

  always_comb begin
    for (int index = 0; index < NumPgs; index++) begin
      pg_cells_clear[index]   = pg_write[index] && offset == PgCells;
      pg_bytes_clear[index]   = pg_write[index] && (offset == PgBytesLo || offset == PgBytesHi);
      pg_dropped_clear[index] = pg_write[index] && offset == PgDropped;
      pg_cut_clear[index]     = pg_write[index] && offset == PgCut;
      pg_xoff_clear[index]    = pg_write[index] && offset == PgXoff;
      pg_paused_clear[index]  = pg_write[index] && offset == PgPaused;
    end
    for (int index = 0; index < NumQueues; index++) begin
      queue_cells_clear[index] = queue_write[index] && offset == QueueCells;
      queue_bytes_clear[index] = queue_write[index] &&
          (offset == QueueBytesLo || offset == QueueBytesHi);
      queue_dropped_clear[index] = queue_write[index] && offset == QueueDropped;
      queue_cut_clear[index] = queue_write[index] && offset == QueueCut;
      queue_flushed_clear[index] = queue_write[index] && offset == QueueFlushed;
      queue_sent_clear[index] = queue_write[index] && offset == QueueSent;
      queue_sent_bytes_clear[index] = queue_write[index] &&
          (offset == QueueSentBytesLo || offset == QueueSentBytesHi);
    end
  end

  kor_tm_apb_counters u_counters (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .in_valid              (in_valid_q),
      .in_queue              (in_queue_q),
      .in_bytes              (in_bytes_q),
      .in_outcome            (in_outcome_q),
      .in_exhaust            (in_exhaust_q),
      .out_valid             (out_valid_q),
      .out_prio              (out_prio_q),
      .out_bytes             (out_bytes_q),
      .out_outcome           (out_outcome_q),
      .moved_valid           (moved_valid_q),
      .moved_queue           (moved_queue_q),
      .moved_cells           (moved_cells_q),
      .xoff                  (xoff_q),
      .xoff_rise             (xoff_q & ~xoff_prev_q),
      .cut_cells_clear       (cut_cells_clear),
      .flushed_cells_clear   (flushed_cells_clear),
      .exhaust_events_clear  (exhaust_events_clear),
      .dropped_cells_clear   (dropped_cells_clear),
      .pg_cells_clear        (pg_cells_clear),
      .pg_bytes_clear        (pg_bytes_clear),
      .pg_dropped_clear      (pg_dropped_clear),
      .pg_cut_clear          (pg_cut_clear),
      .pg_xoff_clear         (pg_xoff_clear),
      .pg_paused_clear       (pg_paused_clear),
      .queue_cells_clear     (queue_cells_clear),
      .queue_bytes_clear     (queue_bytes_clear),
      .queue_dropped_clear   (queue_dropped_clear),
      .queue_cut_clear       (queue_cut_clear),
      .queue_flushed_clear   (queue_flushed_clear),
      .queue_sent_clear      (queue_sent_clear),
      .queue_sent_bytes_clear(queue_sent_bytes_clear),
      .cut_cells             (cut_cells),
      .flushed_cells         (flushed_cells),
      .exhaust_events        (exhaust_events),
      .dropped_cells         (dropped_cells),
      .pg_cells              (pg_cells),
      .pg_bytes              (pg_bytes),
      .pg_dropped            (pg_dropped),
      .pg_cut                (pg_cut),
      .pg_xoff               (pg_xoff),
      .pg_paused             (pg_paused),
      .queue_cells           (queue_cells),
      .queue_bytes           (queue_bytes),
      .queue_dropped         (queue_dropped),
      .queue_cut             (queue_cut),
      .queue_flushed         (queue_flushed),
      .queue_sent            (queue_sent),
      .queue_sent_bytes      (queue_sent_bytes)
  );

endmodule
