// Widths, records and codes shared by the traffic manager units

package kor_tm_pkg;

  // Ports, priorities, priority groups and queues
  localparam int unsigned NumPorts = 2;
  localparam int unsigned NumPrios = 8;
  localparam int unsigned PrioWidth = 3;
  localparam int unsigned NumPgs = NumPorts * NumPrios;
  localparam int unsigned NumQueues = NumPorts * NumPrios;
  localparam int unsigned QueueWidth = 4;

  // The 16 queues and the discard list share one list numbering
  localparam int unsigned NumLists = NumQueues + 1;
  localparam int unsigned ListWidth = 5;
  localparam int unsigned DiscardList = NumQueues;

  // Beats and units
  localparam int unsigned BeatBytes = 64;
  localparam int unsigned BeatWidth = BeatBytes * 8;
  localparam int unsigned UnitBytes = 128;
  localparam int unsigned UnitWidth = UnitBytes * 8;
  localparam int unsigned FillWidth = 7;

  // Buffer: unit index is {bank, row}
  localparam int unsigned BufferUnits = 1024;
  localparam int unsigned UnitIndexWidth = 10;
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankWidth = 2;
  localparam int unsigned BankUnits = 256;
  localparam int unsigned RowWidth = 8;
  localparam int unsigned UnitCountWidth = 11;
  localparam int unsigned BankCountWidth = 9;

  // Cells
  localparam int unsigned CellLengthWidth = 14;
  localparam int unsigned DefaultMaxLength = 9216;

  // Scaled thresholds reach 8 times the buffer
  localparam int unsigned ThresholdWidth = UnitCountWidth + 3;
  localparam int unsigned AlphaWidth = 3;
  localparam int unsigned AlphaOne = 4;

  // Headroom of a lossless PG beyond PAUSE_RESPONSE and one maximum cell, in units
  localparam int unsigned PauseMargin = 8;

  // DRR
  localparam int unsigned WeightWidth = 8;
  localparam int unsigned QuantumShift = 6;
  localparam int unsigned DeficitWidth = 24;

  // Register block
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned WideCounterWidth = 48;

  typedef logic [UnitIndexWidth-1:0] unit_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [UnitCountWidth-1:0] unit_count_t;
  typedef logic [BankCountWidth-1:0] bank_count_t;
  typedef logic [PrioWidth-1:0] prio_t;
  typedef logic [QueueWidth-1:0] queue_t;
  typedef logic [ListWidth-1:0] list_t;
  typedef logic [FillWidth-1:0] fill_t;
  typedef logic [CellLengthWidth-1:0] cell_length_t;
  typedef logic [ThresholdWidth-1:0] threshold_t;
  typedef logic [AlphaWidth-1:0] alpha_t;
  typedef logic [WeightWidth-1:0] weight_t;
  typedef logic signed [DeficitWidth-1:0] deficit_t;
  typedef logic [UnitWidth-1:0] unit_data_t;
  typedef logic [BeatWidth-1:0] beat_data_t;

  // Last flag and byte count less one of a unit. Every unit but the last of a cell is full.
  typedef struct packed {
    logic  last;
    fill_t fill;
  } unit_meta_t;

  // The PG and queue that a unit is charged to
  typedef struct packed {
    logic  source;
    logic  dest;
    prio_t prio;
  } owner_t;

  typedef struct packed {
    logic        lossless;
    alpha_t      alpha;
    unit_count_t min;
    unit_count_t headroom;
    unit_count_t hysteresis;
  } pg_cfg_t;

  typedef struct packed {
    logic        strict;
    alpha_t      alpha;
    weight_t     weight;
    unit_count_t min;
  } queue_cfg_t;

  typedef enum logic [1:0] {
    CellStored  = 2'd0,
    CellDropped = 2'd1,
    CellCut     = 2'd2,
    CellSent    = 2'd3
  } cell_outcome_e;

  // Interrupt status bits
  localparam int unsigned IrqCut = 0;
  localparam int unsigned IrqExhaust = 1;
  localparam int unsigned IrqDrop = 2;
  localparam int unsigned IrqFlushDone0 = 3;
  localparam int unsigned IrqFlushDone1 = 4;
  localparam int unsigned NumIrqs = 5;

  function automatic bank_t bank_of(input unit_t unit);
    return unit[UnitIndexWidth-1-:BankWidth];
  endfunction

  function automatic row_t row_of(input unit_t unit);
    return unit[RowWidth-1:0];
  endfunction

  function automatic logic [QueueWidth-1:0] pg_of(input owner_t owner);
    return {owner.source, owner.prio};
  endfunction

  function automatic queue_t queue_of(input owner_t owner);
    return {owner.dest, owner.prio};
  endfunction

  // Alpha code a stands for 2^(a - 4), from 1/16 to 8, so the threshold is a shift
  function automatic threshold_t scale_by_alpha(input unit_count_t free_units, input alpha_t alpha);
    threshold_t wide;
    wide = threshold_t'(free_units);
    if (alpha >= alpha_t'(AlphaOne)) begin
      return wide << (alpha - alpha_t'(AlphaOne));
    end
    return wide >> (alpha_t'(AlphaOne) - alpha);
  endfunction

endpackage
