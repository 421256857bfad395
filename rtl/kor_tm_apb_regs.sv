// APB3 register block of the traffic manager.
// Accesses complete without wait states. The address is decoded in the setup cycle into
// registered selects, so the access cycle only muxes the registers and sees their value before
// that cycle's update. Cell events and flush progress are registered on entry and land in the
// counters and interrupt status one cycle later. The 48-bit byte counters are read through one
// shadow register loaded by a low-word read.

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
  localparam int unsigned NumGlobalWords = 21;
  localparam int unsigned NumBlockWords = 13;
  localparam int unsigned NumBlocks = 2 ** BlockWidth;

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
  logic [WordWidth-1:0] word;
  logic [1:0] region;
  logic [BlockWidth-1:0] block;
  logic [OffsetWidth-1:0] offset;
  logic access;
  logic mapped;
  logic write;
  logic global_write;
  logic [NumPgs-1:0] pg_write;
  logic [NumQueues-1:0] queue_write;
  logic setup;
  logic read_access;

  // Read selects, decoded in the setup cycle
  logic [NumGlobalWords-1:0] global_select;
  logic [NumBlockWords-1:0] pg_select;
  logic [NumBlockWords-1:0] queue_select;
  logic [NumBlocks-1:0] block_select;
  logic [NumGlobalWords-1:0] global_select_q;
  logic [NumBlockWords-1:0] pg_select_q;
  logic [NumBlockWords-1:0] queue_select_q;
  logic [NumBlocks-1:0] block_select_q;
  logic mapped_q;

  // Registers
  logic [NumPorts-1:0] port_enable_q;
  cell_length_t max_length_q;
  unit_count_t headroom_pool_q;
  unit_count_t reserve_q;
  pg_cfg_t pg_q[NumPgs];
  pg_cfg_t pg_next[NumPgs];
  queue_cfg_t queue_q[NumQueues];
  queue_cfg_t queue_next[NumQueues];
  unit_count_t free_low_q;
  unit_count_t pg_watermark_q[NumPgs];
  unit_count_t queue_watermark_q[NumQueues];
  logic [NumIrqs-1:0] int_status_q;
  logic [NumIrqs-1:0] int_enable_q;
  logic [NumIrqs-1:0] int_events;
  logic [NumIrqs-1:0] int_clear;
  logic [NumPorts-1:0] flush_start_q;
  logic [ShadowWidth-1:0] shadow_q;

  // Entry registers
  logic [NumPorts-1:0] busy_q;
  logic [NumPorts-1:0] busy_prev_q;
  logic cut_event;
  logic dropped_event;
  logic exhaust_event;

  // Counter clears and counts
  logic cut_cells_clear;
  logic flushed_cells_clear;
  logic exhaust_events_clear;
  logic dropped_cells_clear;
  logic [NumPgs-1:0] pg_cells_clear;
  logic [NumPgs-1:0] pg_bytes_clear;
  logic [NumPgs-1:0] pg_dropped_clear;
  logic [NumPgs-1:0] pg_cut_clear;
  logic [NumPgs-1:0] pg_xoff_clear;
  logic [NumPgs-1:0] pg_paused_clear;
  logic [NumQueues-1:0] queue_cells_clear;
  logic [NumQueues-1:0] queue_bytes_clear;
  logic [NumQueues-1:0] queue_dropped_clear;
  logic [NumQueues-1:0] queue_cut_clear;
  logic [NumQueues-1:0] queue_flushed_clear;
  logic [NumQueues-1:0] queue_sent_clear;
  logic [NumQueues-1:0] queue_sent_bytes_clear;

  logic [CounterWidth-1:0] cut_cells;
  logic [CounterWidth-1:0] flushed_cells;
  logic [CounterWidth-1:0] exhaust_events;
  logic [CounterWidth-1:0] dropped_cells;
  logic [NumPgs-1:0][CounterWidth-1:0] pg_cells;
  logic [NumPgs-1:0][WideCounterWidth-1:0] pg_bytes;
  logic [NumPgs-1:0][CounterWidth-1:0] pg_dropped;
  logic [NumPgs-1:0][CounterWidth-1:0] pg_cut;
  logic [NumPgs-1:0][CounterWidth-1:0] pg_xoff;
  logic [NumPgs-1:0][CounterWidth-1:0] pg_paused;
  logic [NumQueues-1:0][CounterWidth-1:0] queue_cells;
  logic [NumQueues-1:0][WideCounterWidth-1:0] queue_bytes;
  logic [NumQueues-1:0][CounterWidth-1:0] queue_dropped;
  logic [NumQueues-1:0][CounterWidth-1:0] queue_cut;
  logic [NumQueues-1:0][CounterWidth-1:0] queue_flushed;
  logic [NumQueues-1:0][CounterWidth-1:0] queue_sent;
  logic [NumQueues-1:0][WideCounterWidth-1:0] queue_sent_bytes;

  // Read data
  logic [DataWidth-1:0] global_value[NumGlobalWords];
  logic [DataWidth-1:0] pg_value[NumBlocks][NumBlockWords];
  logic [DataWidth-1:0] queue_value[NumBlocks][NumBlockWords];
  logic [DataWidth-1:0] pg_word[NumBlockWords];
  logic [DataWidth-1:0] queue_word[NumBlockWords];
  logic [DataWidth-1:0] read_data;
  logic [ShadowWidth-1:0] pg_bytes_high;
  logic [ShadowWidth-1:0] queue_bytes_high;
  logic [ShadowWidth-1:0] queue_sent_bytes_high;
  logic load_shadow;
  logic [ShadowWidth-1:0] shadow_next;

  // Access decode
  assign word   = paddr[AddrWidth-1:2];
  assign region = paddr[AddrWidth-1-:2];
  assign block  = paddr[2+OffsetWidth+:BlockWidth];
  assign offset = paddr[2+:OffsetWidth];
  assign access = rst_n && psel && penable;
  assign write  = access && pwrite && mapped;
  assign setup  = psel && !penable;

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

  // Read selects
  always_comb begin
    global_select = '0;
    pg_select     = '0;
    queue_select  = '0;
    block_select  = '0;
    if (paddr[1:0] == 2'b00) begin
      for (int index = 0; index < NumGlobalWords; index++) begin
        global_select[index] = word == WordWidth'(index);
      end
      if (region == RegionPg && offset <= LastBlockOffset) begin
        pg_select[offset] = 1'b1;
      end
      if (region == RegionQueue && offset <= LastBlockOffset) begin
        queue_select[offset] = 1'b1;
      end
    end
    block_select[block] = 1'b1;
  end

  // The selects load in every setup cycle, reset or not, because a setup in the last cycle of
  // reset is followed by an access in the first cycle after it. They matter only in an access.
  always_ff @(posedge clk) begin
    if (setup) begin
      global_select_q <= global_select;
      pg_select_q     <= pg_select;
      queue_select_q  <= queue_select;
      block_select_q  <= block_select;
      mapped_q        <= mapped;
    end
  end

  // Global values
  always_comb begin
    for (int index = 0; index < NumGlobalWords; index++) begin
      global_value[index] = '0;
      unique case (WordWidth'(index))
        AddrId:            global_value[index] = IdValue;
        AddrVersion:       global_value[index] = VersionValue;
        AddrBuild: begin
          global_value[index][15:0]  = 16'(BufferUnits);
          global_value[index][23:16] = 8'(PAUSE_RESPONSE);
        end
        AddrCtrl:          global_value[index][NumPorts-1:0] = port_enable_q;
        AddrStatus: begin
          global_value[index][NumPorts-1:0] = flush.busy | flush_start_q;
          global_value[index][NumPorts]     = flush.discard_busy;
        end
        AddrMaxLength:     global_value[index][CellLengthWidth-1:0] = max_length_q;
        AddrHeadroomPool:  global_value[index][UnitCountWidth-1:0] = headroom_pool_q;
        AddrReserve:       global_value[index][UnitCountWidth-1:0] = reserve_q;
        AddrSharedSize:    global_value[index][UnitCountWidth-1:0] = acct.shared_size;
        AddrSharedUsed:    global_value[index][UnitCountWidth-1:0] = acct.shared_used;
        AddrHeadroomUsed:  global_value[index][UnitCountWidth-1:0] = acct.headroom_used;
        AddrFreeUnits:     global_value[index][UnitCountWidth-1:0] = acct.free_units;
        AddrFreeLow:       global_value[index][UnitCountWidth-1:0] = free_low_q;
        AddrIntStatus:     global_value[index][NumIrqs-1:0] = int_status_q;
        AddrIntEnable:     global_value[index][NumIrqs-1:0] = int_enable_q;
        AddrPauseStatus:   global_value[index][NumPgs-1:0] = acct.xoff;
        AddrCutCells:      global_value[index] = cut_cells;
        AddrFlushedCells:  global_value[index] = flushed_cells;
        AddrExhaustEvents: global_value[index] = exhaust_events;
        AddrDroppedCells:  global_value[index] = dropped_cells;
        default:           global_value[index] = '0;
      endcase
    end
  end

  // PG and queue block values. The high words read the shadow, which is muxed in below.
  always_comb begin
    for (int index = 0; index < NumBlocks; index++) begin
      for (int offset_index = 0; offset_index < NumBlockWords; offset_index++) begin
        pg_value[index][offset_index]    = '0;
        queue_value[index][offset_index] = '0;
      end

      pg_value[index][PgCfg][0] = pg_q[index].lossless;
      pg_value[index][PgCfg][6:4] = pg_q[index].alpha;
      pg_value[index][PgMin][UnitCountWidth-1:0] = pg_q[index].min;
      pg_value[index][PgHeadroom][UnitCountWidth-1:0] = pg_q[index].headroom;
      pg_value[index][PgHyst][UnitCountWidth-1:0] = pg_q[index].hysteresis;
      pg_value[index][PgUse][UnitCountWidth-1:0] = acct.pg_used[index];
      pg_value[index][PgUse][16+:UnitCountWidth] = acct.pg_headroom[index];
      pg_value[index][PgWatermark][UnitCountWidth-1:0] = pg_watermark_q[index];
      pg_value[index][PgCells] = pg_cells[index];
      pg_value[index][PgBytesLo] = pg_bytes[index][CounterWidth-1:0];
      pg_value[index][PgDropped] = pg_dropped[index];
      pg_value[index][PgCut] = pg_cut[index];
      pg_value[index][PgXoff] = pg_xoff[index];
      pg_value[index][PgPaused] = pg_paused[index];

      queue_value[index][QueueCfg][0] = queue_q[index].strict;
      queue_value[index][QueueCfg][6:4] = queue_q[index].alpha;
      queue_value[index][QueueCfg][15:8] = queue_q[index].weight;
      queue_value[index][QueueMin][UnitCountWidth-1:0] = queue_q[index].min;
      queue_value[index][QueueUse][UnitCountWidth-1:0] = acct.queue_used[index];
      queue_value[index][QueueUse][16+:UnitCountWidth] = queue.cells[index];
      queue_value[index][QueueWatermark][UnitCountWidth-1:0] = queue_watermark_q[index];
      queue_value[index][QueueCells] = queue_cells[index];
      queue_value[index][QueueBytesLo] = queue_bytes[index][CounterWidth-1:0];
      queue_value[index][QueueDropped] = queue_dropped[index];
      queue_value[index][QueueCut] = queue_cut[index];
      queue_value[index][QueueFlushed] = queue_flushed[index];
      queue_value[index][QueueSent] = queue_sent[index];
      queue_value[index][QueueSentBytesLo] = queue_sent_bytes[index][CounterWidth-1:0];
    end
  end

  // Block mux
  always_comb begin
    for (int offset_index = 0; offset_index < NumBlockWords; offset_index++) begin
      pg_word[offset_index]    = '0;
      queue_word[offset_index] = '0;
      for (int index = 0; index < NumBlocks; index++) begin
        pg_word[offset_index] |= block_select_q[index] ? pg_value[index][offset_index] : '0;
        queue_word[offset_index] |= block_select_q[index] ? queue_value[index][offset_index] : '0;
      end
    end
    pg_word[PgBytesHi][ShadowWidth-1:0] = shadow_q;
    queue_word[QueueBytesHi][ShadowWidth-1:0] = shadow_q;
    queue_word[QueueSentBytesHi][ShadowWidth-1:0] = shadow_q;
  end

  // Word mux
  always_comb begin
    read_data = '0;
    for (int index = 0; index < NumGlobalWords; index++) begin
      read_data |= global_select_q[index] ? global_value[index] : '0;
    end
    for (int index = 0; index < NumBlockWords; index++) begin
      read_data |= pg_select_q[index] ? pg_word[index] : '0;
      read_data |= queue_select_q[index] ? queue_word[index] : '0;
    end
  end

  assign read_access = access && !pwrite;
  assign prdata = read_access ? read_data : '0;
  assign pready = rst_n;
  assign pslverr = access && !mapped_q;

  // Byte counter shadow
  always_comb begin
    pg_bytes_high         = '0;
    queue_bytes_high      = '0;
    queue_sent_bytes_high = '0;
    for (int index = 0; index < NumBlocks; index++) begin
      if (block_select_q[index]) begin
        pg_bytes_high |= pg_bytes[index][WideCounterWidth-1:CounterWidth];
        queue_bytes_high |= queue_bytes[index][WideCounterWidth-1:CounterWidth];
        queue_sent_bytes_high |= queue_sent_bytes[index][WideCounterWidth-1:CounterWidth];
      end
    end
  end

  always_comb begin
    load_shadow = 1'b0;
    shadow_next = '0;
    if (read_access && pg_select_q[PgBytesLo]) begin
      load_shadow = 1'b1;
      shadow_next = pg_bytes_high;
    end
    if (read_access && queue_select_q[QueueBytesLo]) begin
      load_shadow = 1'b1;
      shadow_next = queue_bytes_high;
    end
    if (read_access && queue_select_q[QueueSentBytesLo]) begin
      load_shadow = 1'b1;
      shadow_next = queue_sent_bytes_high;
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

  // Flush progress on entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q      <= '0;
      busy_prev_q <= '0;
    end else begin
      busy_q      <= flush.busy;
      busy_prev_q <= busy_q;
    end
  end

  // Interrupts
  always_comb begin
    int_events                = '0;
    int_events[IrqCut]        = cut_event;
    int_events[IrqDrop]       = dropped_event;
    int_events[IrqExhaust]    = exhaust_event;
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
      .in_valid              ({in1.valid, in0.valid}),
      .in_queue              ({queue_of(in1.owner), queue_of(in0.owner)}),
      .in_bytes              ({in1.bytes, in0.bytes}),
      .in_outcome            ({in1.outcome, in0.outcome}),
      .in_exhaust            ({in1.exhaust, in0.exhaust}),
      .out_valid             ({out1.valid, out0.valid}),
      .out_prio              ({out1.owner.prio, out0.owner.prio}),
      .out_bytes             ({out1.bytes, out0.bytes}),
      .out_outcome           ({out1.outcome, out0.outcome}),
      .moved_valid           (flush.moved_valid),
      .moved_queue           (flush.moved_queue),
      .moved_cells           (flush.moved_cells),
      .xoff                  (acct.xoff),
      .cut_event             (cut_event),
      .dropped_event         (dropped_event),
      .exhaust_event         (exhaust_event),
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
