// Unit testbench of the traffic manager register block, with a cycle model of its registers

module kor_tm_regs_tb #(
    parameter int unsigned PAUSE_RESPONSE = 32,
    parameter int unsigned SEED = 1
);

  import kor_tm_pkg::*;

  localparam realtime HalfPeriod = 1.25ns;
  localparam realtime SampleDelay = 1.0ns;
  localparam int unsigned FlushCycles = 12;
  localparam int unsigned RandomCycles = 4000;

  localparam logic [11:0] PgBase = 12'h400;
  localparam logic [11:0] QueueBase = 12'h800;
  localparam logic [11:0] BlockStride = 12'h040;

  // Global addresses from the specification
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegBuild = 12'h008;
  localparam logic [11:0] RegCtrl = 12'h00C;
  localparam logic [11:0] RegFlush = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegMaxLength = 12'h018;
  localparam logic [11:0] RegHeadroomPool = 12'h01C;
  localparam logic [11:0] RegReserve = 12'h020;
  localparam logic [11:0] RegSharedSize = 12'h024;
  localparam logic [11:0] RegSharedUsed = 12'h028;
  localparam logic [11:0] RegHeadroomUsed = 12'h02C;
  localparam logic [11:0] RegFreeUnits = 12'h030;
  localparam logic [11:0] RegFreeLow = 12'h034;
  localparam logic [11:0] RegIntStatus = 12'h038;
  localparam logic [11:0] RegIntEnable = 12'h03C;
  localparam logic [11:0] RegPauseStatus = 12'h040;
  localparam logic [11:0] RegCutCells = 12'h044;
  localparam logic [11:0] RegFlushedCells = 12'h048;
  localparam logic [11:0] RegExhaustEvents = 12'h04C;
  localparam logic [11:0] RegDroppedCells = 12'h050;

  // PG block offsets
  localparam logic [11:0] PgCfg = 12'h00;
  localparam logic [11:0] PgMin = 12'h04;
  localparam logic [11:0] PgHeadroom = 12'h08;
  localparam logic [11:0] PgHyst = 12'h0C;
  localparam logic [11:0] PgUse = 12'h10;
  localparam logic [11:0] PgWatermark = 12'h14;
  localparam logic [11:0] PgCells = 12'h18;
  localparam logic [11:0] PgBytesLo = 12'h1C;
  localparam logic [11:0] PgBytesHi = 12'h20;
  localparam logic [11:0] PgDropped = 12'h24;
  localparam logic [11:0] PgCut = 12'h28;
  localparam logic [11:0] PgXoff = 12'h2C;
  localparam logic [11:0] PgPaused = 12'h30;

  // Queue block offsets
  localparam logic [11:0] QCfg = 12'h00;
  localparam logic [11:0] QMin = 12'h04;
  localparam logic [11:0] QUse = 12'h08;
  localparam logic [11:0] QWatermark = 12'h0C;
  localparam logic [11:0] QCells = 12'h10;
  localparam logic [11:0] QBytesLo = 12'h14;
  localparam logic [11:0] QBytesHi = 12'h18;
  localparam logic [11:0] QDropped = 12'h1C;
  localparam logic [11:0] QCut = 12'h20;
  localparam logic [11:0] QFlushed = 12'h24;
  localparam logic [11:0] QSent = 12'h28;
  localparam logic [11:0] QSentBytesLo = 12'h2C;
  localparam logic [11:0] QSentBytesHi = 12'h30;

  // Headroom H, from the specification's formula
  localparam int unsigned Headroom = PAUSE_RESPONSE + 8 + (9216 + 127) / 128;

  typedef struct {
    logic          valid;
    logic          source;
    logic          dest;
    prio_t         prio;
    cell_outcome_e outcome;
    cell_length_t  bytes;
    logic          exhaust;
  } cell_event_t;

  logic clk;
  logic rst_n;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  kor_tm_cfg_if cfg_if ();
  kor_tm_acct_if acct_if ();
  kor_tm_flush_if flush_if ();
  kor_tm_queue_if queue_if ();
  kor_tm_event_if in0_if ();
  kor_tm_event_if in1_if ();
  kor_tm_event_if out0_if ();
  kor_tm_event_if out1_if ();

  kor_tm_apb_regs #(
      .PAUSE_RESPONSE(PAUSE_RESPONSE)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg_if),
      .acct   (acct_if),
      .flush  (flush_if),
      .queue  (queue_if),
      .in0    (in0_if),
      .in1    (in1_if),
      .out0   (out0_if),
      .out1   (out1_if)
  );

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Address classes
  function automatic logic [11:0] pg_reg(input int pg, input logic [11:0] offset);
    return PgBase + BlockStride * 12'(pg) + offset;
  endfunction

  function automatic logic [11:0] q_reg(input int queue, input logic [11:0] offset);
    return QueueBase + BlockStride * 12'(queue) + offset;
  endfunction

  function automatic logic is_mapped(input logic [11:0] address);
    if (address[1:0] != 2'b00) return 1'b0;
    if (address <= RegDroppedCells) return 1'b1;
    if (address[11:10] == 2'd1 || address[11:10] == 2'd2) return address[5:0] <= 6'h30;
    return 1'b0;
  endfunction

  function automatic logic [11:0] offset_of(input logic [11:0] address);
    return {6'b0, address[5:0]};
  endfunction

  function automatic int block_of(input logic [11:0] address);
    return int'(address[9:6]);
  endfunction

  // Writable bits of the RW registers; 0 for every other address
  function automatic logic [31:0] rw_mask(input logic [11:0] address);
    if (!is_mapped(address)) return '0;
    if (address[11:10] == 2'd0) begin
      case (address)
        RegCtrl: return 32'h3;
        RegMaxLength: return 32'h3FFF;
        RegHeadroomPool, RegReserve: return 32'h7FF;
        RegIntEnable: return 32'h1F;
        default: return '0;
      endcase
    end
    if (address[11:10] == 2'd1) begin
      case (offset_of(
          address
      ))
        PgCfg: return 32'h71;
        PgMin, PgHeadroom, PgHyst: return 32'h7FF;
        default: return '0;
      endcase
    end
    case (offset_of(
        address
    ))
      QCfg: return 32'hFF71;
      QMin: return 32'h7FF;
      default: return '0;
    endcase
  endfunction

  // Reset values of the RW registers, from the specification's tables
  function automatic logic [31:0] rw_reset(input logic [11:0] address);
    if (address[11:10] == 2'd0) begin
      case (address)
        RegCtrl: return 32'h3;
        RegMaxLength: return 32'h2400;
        RegHeadroomPool: return 32'(2 * Headroom);
        RegReserve: return 32'h90;
        default: return '0;
      endcase
    end
    if (address[11:10] == 2'd1) begin
      case (offset_of(
          address
      ))
        PgCfg: return 32'h40;
        PgMin, PgHyst: return 32'd8;
        PgHeadroom: return 32'(Headroom);
        default: return '0;
      endcase
    end
    case (offset_of(
        address
    ))
      QCfg: return 32'h140;
      default: return '0;
    endcase
  endfunction

  // Counters: the address of the only or low word, and whether it is 48 bits wide
  function automatic logic counter_word(input logic [11:0] address, output logic wide);
    wide = 1'b0;
    if (!is_mapped(address)) return 1'b0;
    if (address[11:10] == 2'd0) return address >= RegCutCells;
    if (address[11:10] == 2'd1) begin
      wide = offset_of(address) == PgBytesLo;
      return offset_of(address) inside {PgCells, PgBytesLo, PgDropped, PgCut, PgXoff, PgPaused};
    end
    wide = offset_of(address) inside {QBytesLo, QSentBytesLo};
    return offset_of(
        address
    ) inside {QCells, QBytesLo, QDropped, QCut, QFlushed, QSent, QSentBytesLo};
  endfunction

  function automatic logic is_watermark(input logic [11:0] address);
    if (address[11:10] == 2'd1) return offset_of(address) == PgWatermark;
    if (address[11:10] == 2'd2) return offset_of(address) == QWatermark;
    return address == RegFreeLow;
  endfunction

  function automatic logic high_word(input logic [11:0] address);
    if (!is_mapped(address)) return 1'b0;
    if (address[11:10] == 2'd1) return offset_of(address) == PgBytesHi;
    if (address[11:10] == 2'd2) return offset_of(address) inside {QBytesHi, QSentBytesHi};
    return 1'b0;
  endfunction

  logic [11:0] every_address[$];
  logic [11:0] counter_addresses[$];

  initial begin
    for (int word = 0; word < 1024; word++) begin
      automatic logic [11:0] address = 12'(word * 4);
      automatic logic wide;
      if (is_mapped(address)) every_address.push_back(address);
      if (counter_word(address, wide)) counter_addresses.push_back(address);
    end
  end

  // Register model
  longint unsigned model_count[logic [11:0]];
  longint unsigned model_pending[logic [11:0]];
  logic [31:0] model_rw[logic [11:0]];
  logic [15:0] model_shadow;
  logic [NumIrqs-1:0] model_int;
  logic [NumIrqs-1:0] model_int_pending;
  unit_count_t model_free_low;
  unit_count_t model_pg_watermark[NumPgs];
  unit_count_t model_queue_watermark[NumQueues];
  logic [NumPgs-1:0] model_xoff_prev;
  logic [NumPorts-1:0] model_busy_prev;

  function automatic longint unsigned counter_max(input logic [11:0] address);
    logic wide;
    void'(counter_word(address, wide));
    return wide ? 64'hFFFF_FFFF_FFFF : 64'hFFFF_FFFF;
  endfunction

  function automatic void model_reset();
    foreach (counter_addresses[index]) begin
      model_count[counter_addresses[index]] = 0;
    end
    model_pending.delete();
    foreach (every_address[index]) begin
      if (rw_mask(every_address[index]) != 0) begin
        model_rw[every_address[index]] = rw_reset(every_address[index]);
      end
    end
    model_shadow = '0;
    model_int = '0;
    model_int_pending = '0;
    model_free_low = 11'd1024;
    for (int index = 0; index < NumPgs; index++) model_pg_watermark[index] = '0;
    for (int index = 0; index < NumQueues; index++) model_queue_watermark[index] = '0;
    model_xoff_prev = '0;
    model_busy_prev = '0;
  endfunction

  function automatic void add_pending(input logic [11:0] address, input longint unsigned amount);
    if (model_pending.exists(address)) model_pending[address] += amount;
    else model_pending[address] = amount;
  endfunction

  function automatic void sample_ingress(input int port, input cell_event_t entry);
    int pg = port * NumPrios + int'(entry.prio);
    int queue = int'(entry.dest) * NumPrios + int'(entry.prio);
    if (entry.exhaust) begin
      add_pending(RegExhaustEvents, 1);
      model_int_pending[IrqExhaust] = 1'b1;
    end
    if (!entry.valid) return;
    case (entry.outcome)
      CellStored: begin
        add_pending(pg_reg(pg, PgCells), 1);
        add_pending(pg_reg(pg, PgBytesLo), 64'(entry.bytes));
        add_pending(q_reg(queue, QCells), 1);
        add_pending(q_reg(queue, QBytesLo), 64'(entry.bytes));
      end
      CellDropped: begin
        add_pending(pg_reg(pg, PgDropped), 1);
        add_pending(q_reg(queue, QDropped), 1);
        add_pending(RegDroppedCells, 1);
        model_int_pending[IrqDrop] = 1'b1;
      end
      CellCut: begin
        add_pending(pg_reg(pg, PgCut), 1);
        add_pending(q_reg(queue, QCut), 1);
        add_pending(RegCutCells, 1);
        model_int_pending[IrqCut] = 1'b1;
      end
      default: ;
    endcase
  endfunction

  function automatic void sample_egress(input int port, input cell_event_t entry);
    int queue = port * NumPrios + int'(entry.prio);
    if (!entry.valid || entry.outcome != CellSent) return;
    add_pending(q_reg(queue, QSent), 1);
    add_pending(q_reg(queue, QSentBytesLo), 64'(entry.bytes));
  endfunction

  function automatic cell_event_t event_of(input logic valid, input owner_t owner,
                                           input cell_length_t bytes, input cell_outcome_e outcome,
                                           input logic exhaust);
    cell_event_t entry;
    entry.valid = valid;
    entry.source = owner.source;
    entry.dest = owner.dest;
    entry.prio = owner.prio;
    entry.outcome = outcome;
    entry.bytes = bytes;
    entry.exhaust = exhaust;
    return entry;
  endfunction

  // Model step at each clock edge: land the events seen one edge ago, apply this cycle's
  // access, then take the new events
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      automatic logic access_write = psel && penable && pwrite && is_mapped(paddr);
      automatic logic access_read = psel && penable && !pwrite && is_mapped(paddr);
      automatic logic wide;
      automatic logic [11:0] written_counter = 12'hFFF;

      if (access_write && counter_word(paddr, wide)) written_counter = paddr;
      if (access_write && high_word(paddr)) written_counter = paddr - 12'h4;

      if (access_read && counter_word(paddr, wide) && wide) begin
        model_shadow = 16'(model_count[paddr] >> 32);
      end

      foreach (counter_addresses[index]) begin
        automatic logic [11:0] address = counter_addresses[index];
        automatic
        longint unsigned
        amount = model_pending.exists(
            address
        ) ? model_pending[address] : 0;
        automatic
        longint unsigned
        next = address == written_counter ? amount : model_count[address] + amount;
        model_count[address] = next > counter_max(address) ? counter_max(address) : next;
      end

      if (access_write && rw_mask(paddr) != 0) model_rw[paddr] = pwdata & rw_mask(paddr);

      if (access_write && paddr == RegIntStatus) begin
        model_int = (model_int & ~pwdata[NumIrqs-1:0]) | model_int_pending;
      end else begin
        model_int = model_int | model_int_pending;
      end

      if (access_write && paddr == RegFreeLow) model_free_low = acct_if.free_units;
      else if (acct_if.free_units < model_free_low) model_free_low = acct_if.free_units;
      for (int index = 0; index < NumPgs; index++) begin
        if (access_write && paddr == pg_reg(index, PgWatermark)) begin
          model_pg_watermark[index] = acct_if.pg_used[index];
        end else if (acct_if.pg_used[index] > model_pg_watermark[index]) begin
          model_pg_watermark[index] = acct_if.pg_used[index];
        end
      end
      for (int index = 0; index < NumQueues; index++) begin
        if (access_write && paddr == q_reg(index, QWatermark)) begin
          model_queue_watermark[index] = acct_if.queue_used[index];
        end else if (acct_if.queue_used[index] > model_queue_watermark[index]) begin
          model_queue_watermark[index] = acct_if.queue_used[index];
        end
      end

      // New events
      model_pending.delete();
      model_int_pending = '0;
      sample_ingress(0, event_of(
                     in0_if.valid, in0_if.owner, in0_if.bytes, in0_if.outcome, in0_if.exhaust));
      sample_ingress(1, event_of(
                     in1_if.valid, in1_if.owner, in1_if.bytes, in1_if.outcome, in1_if.exhaust));
      sample_egress(0, event_of(out0_if.valid, out0_if.owner, out0_if.bytes, out0_if.outcome, 1'b0
                    ));
      sample_egress(1, event_of(out1_if.valid, out1_if.owner, out1_if.bytes, out1_if.outcome, 1'b0
                    ));
      if (flush_if.moved_valid) begin
        add_pending(RegFlushedCells, 64'(flush_if.moved_cells));
        add_pending(q_reg(int'(flush_if.moved_queue), QFlushed), 64'(flush_if.moved_cells));
      end
      for (int index = 0; index < NumPgs; index++) begin
        if (acct_if.xoff[index]) add_pending(pg_reg(index, PgPaused), 1);
        if (acct_if.xoff[index] && !model_xoff_prev[index]) add_pending(pg_reg(index, PgXoff), 1);
      end
      model_xoff_prev = acct_if.xoff;
      for (int port = 0; port < NumPorts; port++) begin
        if (model_busy_prev[port] && !flush_if.busy[port]) begin
          model_int_pending[IrqFlushDone0+port] = 1'b1;
        end
      end
      model_busy_prev = flush_if.busy;
    end
  end

  // Predicted read data of a mapped address in the current cycle
  function automatic logic [31:0] predicted(input logic [11:0] address);
    logic wide;
    int   index = block_of(address);
    if (!is_mapped(address)) return '0;
    if (high_word(address)) return {16'b0, model_shadow};
    if (counter_word(address, wide)) return 32'(model_count[address]);
    if (rw_mask(address) != 0) return model_rw[address];
    if (address[11:10] == 2'd1) begin
      case (offset_of(
          address
      ))
        PgUse: return {5'b0, acct_if.pg_headroom[index], 5'b0, acct_if.pg_used[index]};
        PgWatermark: return 32'(model_pg_watermark[index]);
        default: return 'x;
      endcase
    end
    if (address[11:10] == 2'd2) begin
      case (offset_of(
          address
      ))
        QUse: return {5'b0, queue_if.cells[index], 5'b0, acct_if.queue_used[index]};
        QWatermark: return 32'(model_queue_watermark[index]);
        default: return 'x;
      endcase
    end
    case (address)
      RegId: return 32'h4B54_4D47;
      RegVersion: return 32'h0001_0000;
      RegBuild: return {8'b0, 8'(PAUSE_RESPONSE), 16'd1024};
      RegFlush: return '0;
      RegStatus: return {29'b0, flush_if.discard_busy, flush_if.busy | flush_if.start};
      RegSharedSize: return 32'(acct_if.shared_size);
      RegSharedUsed: return 32'(acct_if.shared_used);
      RegHeadroomUsed: return 32'(acct_if.headroom_used);
      RegFreeUnits: return 32'(acct_if.free_units);
      RegFreeLow: return 32'(model_free_low);
      RegIntStatus: return 32'(model_int);
      RegPauseStatus: return 32'(acct_if.xoff);
      default: return 'x;
    endcase
  endfunction

  // APB master. Every task starts and ends at a falling edge.
  longint last_access_cycle;

  task automatic apb(input logic write, input logic [11:0] address, input logic [31:0] data,
                     output logic [31:0] read_data);
    logic [31:0] expected;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    #(SampleDelay);
    expected = predicted(address);
    read_data = prdata;
    last_access_cycle = cycle;
    check(pready === 1'b1, $sformatf("pready low in the access to 0x%03h", address));
    check(pslverr === !is_mapped(address), $sformatf("pslverr %b at 0x%03h", pslverr, address));
    if (write) begin
      check(prdata === '0, $sformatf("prdata 0x%08h in a write to 0x%03h", prdata, address));
    end else begin
      check(prdata === expected, $sformatf(
            "read 0x%03h: 0x%08h, model 0x%08h", address, prdata, expected));
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    apb(1'b1, address, data, unused);
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] data);
    apb(1'b0, address, '0, data);
  endtask

  task automatic expect_reg(input logic [11:0] address, input logic [31:0] value);
    logic [31:0] data;
    read_reg(address, data);
    check(data === value, $sformatf("0x%03h reads 0x%08h, expected 0x%08h", address, data, value));
  endtask

  task automatic expect_wide(input logic [11:0] address, input longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(address, low);
    read_reg(address + 12'h4, high);
    check({high[15:0], low} === value[47:0], $sformatf(
          "0x%03h reads 0x%012h, expected 0x%012h", address, {high[15:0], low}, value));
  endtask

  // Reads every counter, the model checking each read
  task automatic read_all_counters();
    logic [31:0] data;
    foreach (counter_addresses[index]) begin
      logic wide;
      void'(counter_word(counter_addresses[index], wide));
      read_reg(counter_addresses[index], data);
      if (wide) read_reg(counter_addresses[index] + 12'h4, data);
    end
  endtask

  // Stimulus
  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic cell_event_t no_event();
    cell_event_t entry;
    entry.valid = 1'b0;
    entry.source = 1'b0;
    entry.dest = 1'b0;
    entry.prio = '0;
    entry.outcome = CellStored;
    entry.bytes = '0;
    entry.exhaust = 1'b0;
    return entry;
  endfunction

  function automatic cell_event_t cell_of(input cell_outcome_e outcome, input logic dest,
                                          input int prio, input int bytes);
    cell_event_t entry = no_event();
    entry.valid = 1'b1;
    entry.dest = dest;
    entry.prio = prio_t'(prio);
    entry.outcome = outcome;
    entry.bytes = cell_length_t'(bytes);
    return entry;
  endfunction

  task automatic drive_in(input int port, input cell_event_t entry);
    if (port == 0) begin
      in0_if.valid   = entry.valid;
      in0_if.owner   = '{source: entry.source, dest: entry.dest, prio: entry.prio};
      in0_if.bytes   = entry.bytes;
      in0_if.outcome = entry.outcome;
      in0_if.exhaust = entry.exhaust;
    end else begin
      in1_if.valid   = entry.valid;
      in1_if.owner   = '{source: entry.source, dest: entry.dest, prio: entry.prio};
      in1_if.bytes   = entry.bytes;
      in1_if.outcome = entry.outcome;
      in1_if.exhaust = entry.exhaust;
    end
  endtask

  task automatic drive_out(input int port, input cell_event_t entry);
    if (port == 0) begin
      out0_if.valid   = entry.valid;
      out0_if.owner   = '{source: entry.source, dest: entry.dest, prio: entry.prio};
      out0_if.bytes   = entry.bytes;
      out0_if.outcome = entry.outcome;
      out0_if.exhaust = 1'b0;
    end else begin
      out1_if.valid   = entry.valid;
      out1_if.owner   = '{source: entry.source, dest: entry.dest, prio: entry.prio};
      out1_if.bytes   = entry.bytes;
      out1_if.outcome = entry.outcome;
      out1_if.exhaust = 1'b0;
    end
  endtask

  // One cycle of events on the four ports
  task automatic fire(input cell_event_t in0, input cell_event_t in1, input cell_event_t out0,
                      input cell_event_t out1);
    drive_in(0, in0);
    drive_in(1, in1);
    drive_out(0, out0);
    drive_out(1, out1);
    @(negedge clk);
    drive_in(0, no_event());
    drive_in(1, no_event());
    drive_out(0, no_event());
    drive_out(1, no_event());
  endtask

  task automatic move_cells(input int queue, input int cells);
    flush_if.moved_valid = 1'b1;
    flush_if.moved_queue = queue_t'(queue);
    flush_if.moved_cells = unit_count_t'(cells);
    @(negedge clk);
    flush_if.moved_valid = 1'b0;
  endtask

  task automatic quiet_inputs();
    drive_in(0, no_event());
    drive_in(1, no_event());
    drive_out(0, no_event());
    drive_out(1, no_event());
    flush_if.moved_valid  = 1'b0;
    flush_if.moved_queue  = '0;
    flush_if.moved_cells  = '0;
    flush_if.discard_busy = 1'b0;
    for (int index = 0; index < NumPgs; index++) begin
      acct_if.pg_used[index] = '0;
      acct_if.pg_headroom[index] = '0;
    end
    for (int index = 0; index < NumQueues; index++) begin
      acct_if.queue_used[index] = '0;
      queue_if.cells[index] = '0;
    end
    acct_if.shared_size = 11'd528;
    acct_if.shared_used = '0;
    acct_if.headroom_used = '0;
    acct_if.free_units = 11'd1024;
    acct_if.xoff = '0;
  endtask

  task automatic reset_block(input int cycles);
    rst_n = 1'b0;
    idle(cycles);
    rst_n = 1'b1;
  endtask

  // Queue manager stand-in: busy rises in the cycle after a start pulse and holds for
  // FlushCycles cycles
  int flush_left[NumPorts];
  int start_count[NumPorts];
  longint start_cycle[NumPorts];
  logic flush_hold = 1'b0;

  always @(posedge clk) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (!rst_n) begin
        flush_left[port] <= 0;
      end else if (flush_if.start[port]) begin
        check(flush_left[port] == 0, "flush started while one is in progress");
        flush_left[port]  <= FlushCycles;
        start_count[port] <= start_count[port] + 1;
        start_cycle[port] <= cycle;
      end else if (flush_left[port] > 1 || (flush_left[port] == 1 && !flush_hold)) begin
        flush_left[port] <= flush_left[port] - 1;
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) flush_if.busy[port] = flush_left[port] != 0;
  end

  // Sections
  task automatic test_reset_values();
    logic [31:0] data;
    foreach (every_address[index]) begin
      automatic logic [11:0] address = every_address[index];
      logic [31:0] table_value;
      read_reg(address, data);
      table_value = rw_mask(address) != 0 ? rw_reset(address) : '0;
      case (address)
        RegId: table_value = 32'h4B54_4D47;
        RegVersion: table_value = 32'h0001_0000;
        RegBuild: table_value = {8'b0, 8'(PAUSE_RESPONSE), 16'd1024};
        RegSharedSize: table_value = 32'd528;
        RegFreeUnits, RegFreeLow: table_value = 32'd1024;
        default: ;
      endcase
      check(data === table_value, $sformatf(
            "reset value of 0x%03h: 0x%08h, table 0x%08h", address, data, table_value));
    end
    if (PAUSE_RESPONSE == 32) begin
      expect_reg(pg_reg(15, PgHeadroom), 112);
      expect_reg(RegHeadroomPool, 224);
    end
    check(cfg_if.port_enable == 2'b11 && cfg_if.max_length == 14'd9216, "configuration out");
    check(cfg_if.headroom_pool == 11'(2 * Headroom) && cfg_if.reserve == 11'd144,
          "pool configuration out");
    for (int index = 0; index < NumPgs; index++) begin
      check(cfg_if.pg[index] == pg_cfg_t'{1'b0, 3'd4, 11'd8, 11'(Headroom), 11'd8},
            "PG configuration out");
    end
    for (int index = 0; index < NumQueues; index++) begin
      check(cfg_if.queue[index] == queue_cfg_t'{1'b0, 3'd4, 8'd1, 11'd0},
            "queue configuration out");
    end
  endtask

  task automatic test_read_write();
    logic [31:0] data;
    foreach (every_address[index]) begin
      automatic logic [11:0] address = every_address[index];
      logic [31:0] previous;
      logic wide;
      if (counter_word(address, wide) || high_word(address) || is_watermark(address)) continue;
      if (address inside {RegFlush, RegIntStatus}) continue;
      read_reg(address, previous);
      write_reg(address, '1);
      read_reg(address, data);
      check(data === (rw_mask(address) != 0 ? rw_mask(address) : previous), $sformatf(
            "all ones written to 0x%03h read back as 0x%08h", address, data));
      write_reg(address, $urandom);
      read_reg(address, data);
      write_reg(address, 32'h0);
      read_reg(address, data);
      check(rw_mask(address) != 0 ? data === '0 : data === previous, $sformatf(
            "zero written to 0x%03h read back as 0x%08h", address, data));
    end

    // Zero weight and length are taken as 1 at the outputs only
    write_reg(q_reg(5, QCfg), 32'h0000_0031);
    write_reg(RegMaxLength, 32'h0);
    check(cfg_if.queue[5].weight == 8'd1 && cfg_if.queue[5].strict && cfg_if.queue[5].alpha == 3,
          "weight 0 leaves as 1");
    check(cfg_if.max_length == 14'd1, "MAX_LENGTH 0 leaves as 1");
    expect_reg(q_reg(5, QCfg), 32'h0000_0031);
    expect_reg(RegMaxLength, 32'h0);
    write_reg(q_reg(5, QCfg), 32'h0000_C870);
    write_reg(pg_reg(9, PgCfg), 32'h0000_0051);
    write_reg(pg_reg(9, PgMin), 32'd21);
    write_reg(pg_reg(9, PgHeadroom), 32'd333);
    write_reg(pg_reg(9, PgHyst), 32'd4);
    write_reg(q_reg(14, QMin), 32'd77);
    write_reg(RegCtrl, 32'h2);
    write_reg(RegMaxLength, 32'd1500);
    write_reg(RegHeadroomPool, 32'd500);
    write_reg(RegReserve, 32'd99);
    check(cfg_if.queue[5] == queue_cfg_t'{1'b0, 3'd7, 8'd200, 11'd0}, "queue 5 configuration out");
    check(cfg_if.pg[9] == pg_cfg_t'{1'b1, 3'd5, 11'd21, 11'd333, 11'd4}, "PG 9 configuration out");
    check(cfg_if.queue[14].min == 11'd77 && cfg_if.port_enable == 2'b10, "Q_MIN and CTRL out");
    check(
        cfg_if.max_length == 14'd1500 && cfg_if.headroom_pool == 11'd500 &&
          cfg_if.reserve == 11'd99,
        "global configuration out");

    // Read-only registers ignore writes without an error
    write_reg(RegFlush, 32'h0);
    expect_reg(RegFlush, 32'h0);
  endtask

  task automatic test_unmapped();
    logic [11:0] unmapped[] = '{
        12'h054,
        12'h058,
        12'h100,
        12'h3FC,
        12'h434,
        12'h438,
        12'h43C,
        12'h7F4,
        12'h834,
        12'h83C,
        12'hBFC,
        12'hC00,
        12'hE10,
        12'hFFC,
        12'h001,
        12'h002,
        12'h003,
        12'h00D,
        12'h019,
        12'h405,
        12'h80A,
        12'h83F
    };
    logic [31:0] data;
    logic [31:0] snapshot[logic [11:0]];
    foreach (every_address[index]) begin
      read_reg(every_address[index], data);
      snapshot[every_address[index]] = data;
    end
    foreach (unmapped[index]) begin
      read_reg(unmapped[index], data);
      check(data === '0, $sformatf("unmapped 0x%03h reads 0x%08h", unmapped[index], data));
      write_reg(unmapped[index], '1);
    end
    foreach (every_address[index]) begin
      if (high_word(every_address[index])) continue;
      read_reg(every_address[index], data);
      check(data === snapshot[every_address[index]], $sformatf(
            "0x%03h changed by unmapped writes", every_address[index]));
    end
  endtask

  task automatic test_events();
    cell_event_t entry;

    // Stored cells: PG from the ingress port, queue from the entry's egress port and priority
    fire(cell_of(CellStored, 1'b1, 3, 100), no_event(), no_event(), no_event());
    idle(1);
    expect_reg(pg_reg(3, PgCells), 1);
    expect_wide(pg_reg(3, PgBytesLo), 100);
    expect_reg(q_reg(11, QCells), 1);
    expect_wide(q_reg(11, QBytesLo), 100);

    // Port 1 with a source field that disagrees still counts to PG 8 + priority
    entry = cell_of(CellStored, 1'b0, 6, 64);
    entry.source = 1'b0;
    fire(no_event(), entry, no_event(), no_event());
    idle(1);
    expect_reg(pg_reg(14, PgCells), 1);
    expect_wide(pg_reg(14, PgBytesLo), 64);
    expect_reg(pg_reg(6, PgCells), 0);
    expect_reg(q_reg(6, QCells), 1);

    // Both ports store to one queue in one cycle
    fire(cell_of(CellStored, 1'b1, 2, 9216), cell_of(CellStored, 1'b1, 2, 9000), no_event(),
         no_event());
    idle(1);
    expect_reg(q_reg(10, QCells), 2);
    expect_wide(q_reg(10, QBytesLo), 18216);
    expect_reg(pg_reg(2, PgCells), 1);
    expect_reg(pg_reg(10, PgCells), 1);

    // Drops and cuts, both ports at once
    fire(cell_of(CellDropped, 1'b0, 1, 300), cell_of(CellDropped, 1'b0, 1, 300), no_event(),
         no_event());
    fire(cell_of(CellCut, 1'b1, 7, 9300), no_event(), no_event(), no_event());
    idle(1);
    expect_reg(pg_reg(1, PgDropped), 1);
    expect_reg(pg_reg(9, PgDropped), 1);
    expect_reg(q_reg(1, QDropped), 2);
    expect_reg(RegDroppedCells, 2);
    expect_reg(pg_reg(7, PgCut), 1);
    expect_reg(q_reg(15, QCut), 1);
    expect_reg(RegCutCells, 1);
    expect_reg(pg_reg(7, PgCells), 0);
    expect_reg(RegIntStatus, 32'h5);

    // Exhaust on both ports, with no entry event
    entry = no_event();
    entry.exhaust = 1'b1;
    fire(entry, entry, no_event(), no_event());
    idle(1);
    expect_reg(RegExhaustEvents, 2);
    expect_reg(RegIntStatus, 32'h7);

    // Sent cells: the queue is the egress port and the priority, whatever the dest field
    fire(no_event(), no_event(), cell_of(CellSent, 1'b1, 4, 129), cell_of(CellSent, 1'b0, 4, 65));
    idle(1);
    expect_reg(q_reg(4, QSent), 1);
    expect_wide(q_reg(4, QSentBytesLo), 129);
    expect_reg(q_reg(12, QSent), 1);
    expect_wide(q_reg(12, QSentBytesLo), 65);

    // Cells moved by a flush
    move_cells(13, 40);
    move_cells(0, 1023);
    idle(1);
    expect_reg(q_reg(13, QFlushed), 40);
    expect_reg(q_reg(0, QFlushed), 1023);
    expect_reg(RegFlushedCells, 1063);

    // XOFF edges and paused cycles
    acct_if.xoff[5] = 1'b1;
    idle(5);
    acct_if.xoff[5] = 1'b0;
    idle(2);
    acct_if.xoff[5] = 1'b1;
    idle(3);
    acct_if.xoff[5] = 1'b0;
    idle(2);
    expect_reg(pg_reg(5, PgXoff), 2);
    expect_reg(pg_reg(5, PgPaused), 8);

    // A write of any data clears a counter, and either word clears a byte counter
    write_reg(pg_reg(3, PgCells), 32'h1234_5678);
    write_reg(pg_reg(3, PgBytesHi), 32'h0);
    write_reg(q_reg(11, QBytesLo), 32'hFFFF_FFFF);
    expect_reg(pg_reg(3, PgCells), 0);
    expect_wide(pg_reg(3, PgBytesLo), 0);
    expect_wide(q_reg(11, QBytesLo), 0);
    read_all_counters();
  endtask

  // A counter read in the cycle its increment lands returns the old value, the next cycle
  // the new one, and a write in that cycle leaves the increment
  task automatic test_event_timing();
    logic [31:0] data;
    fork
      fire(cell_of(CellStored, 1'b0, 0, 77), no_event(), no_event(), no_event());
      read_reg(pg_reg(0, PgCells), data);
    join
    check(data == 0, "read in the cycle of the increment returns the old value");
    expect_reg(pg_reg(0, PgCells), 1);

    fire(cell_of(CellStored, 1'b0, 0, 77), no_event(), no_event(), no_event());
    expect_reg(pg_reg(0, PgCells), 2);

    fork
      fire(cell_of(CellStored, 1'b0, 0, 77), no_event(), no_event(), no_event());
      write_reg(pg_reg(0, PgCells), 32'h0);
    join
    expect_reg(pg_reg(0, PgCells), 1);

    fork
      fire(cell_of(CellStored, 1'b0, 0, 50), no_event(), no_event(), no_event());
      write_reg(pg_reg(0, PgBytesHi), 32'h0);
    join
    expect_wide(pg_reg(0, PgBytesLo), 50);
  endtask

  // 48-bit reads through the shadow, and saturation. A counter is preset by a force held
  // over one rising edge, and it keeps the value after the release until the next edge.
  task automatic test_wide_and_saturation();
    logic [31:0] low;
    logic [31:0] high;

    force dut.u_counters.g_queue[11].u_bytes.count = 48'h0000_1234_FFFF_FF00;
    model_count[q_reg(11, QBytesLo)] = 64'h0000_1234_FFFF_FF00;
    @(negedge clk);
    release dut.u_counters.g_queue[11].u_bytes.count;
    expect_wide(q_reg(11, QBytesLo), 64'h0000_1234_FFFF_FF00);

    // The low word read fixes the high word that follows, even across a carry
    read_reg(q_reg(11, QBytesLo), low);
    fire(cell_of(CellStored, 1'b1, 3, 512), no_event(), no_event(), no_event());
    idle(2);
    read_reg(q_reg(11, QBytesHi), high);
    check({high[15:0], low} == 48'h1234_FFFF_FF00, "shadow keeps the high word of the low read");
    expect_wide(q_reg(11, QBytesLo), 64'h0000_1235_0000_0100);

    // A 32-bit counter at its top
    force dut.u_counters.g_pg[3].u_cells.count = 32'hFFFF_FFFE;
    model_count[pg_reg(3, PgCells)] = 64'hFFFF_FFFE;
    @(negedge clk);
    release dut.u_counters.g_pg[3].u_cells.count;
    repeat (3) fire(cell_of(CellStored, 1'b0, 3, 64), no_event(), no_event(), no_event());
    idle(1);
    expect_reg(pg_reg(3, PgCells), 32'hFFFF_FFFF);

    // Two increments at once into the last step of a global counter
    force dut.u_counters.u_cut_cells.count = 32'hFFFF_FFFE;
    model_count[RegCutCells] = 64'hFFFF_FFFE;
    @(negedge clk);
    release dut.u_counters.u_cut_cells.count;
    fire(cell_of(CellCut, 1'b0, 0, 64), cell_of(CellCut, 1'b0, 0, 64), no_event(), no_event());
    idle(1);
    expect_reg(RegCutCells, 32'hFFFF_FFFF);

    // A byte counter at its top
    force dut.u_counters.g_pg[3].u_bytes.count = 48'hFFFF_FFFF_F000;
    model_count[pg_reg(3, PgBytesLo)] = 64'hFFFF_FFFF_F000;
    @(negedge clk);
    release dut.u_counters.g_pg[3].u_bytes.count;
    fire(cell_of(CellStored, 1'b0, 3, 9216), no_event(), no_event(), no_event());
    idle(1);
    expect_wide(pg_reg(3, PgBytesLo), 64'hFFFF_FFFF_FFFF);
    fire(cell_of(CellStored, 1'b0, 3, 1), no_event(), no_event(), no_event());
    idle(1);
    expect_wide(pg_reg(3, PgBytesLo), 64'hFFFF_FFFF_FFFF);
    write_reg(pg_reg(3, PgBytesLo), 32'h0);
    write_reg(pg_reg(3, PgCells), 32'h0);
    write_reg(RegCutCells, 32'h0);
    expect_wide(pg_reg(3, PgBytesLo), 0);
  endtask

  task automatic test_interrupts();
    cell_event_t entry;
    write_reg(RegIntStatus, 32'h1F);
    write_reg(RegIntEnable, 32'h0);
    expect_reg(RegIntStatus, 32'h0);
    check(!irq, "irq low with no status");

    fire(cell_of(CellCut, 1'b0, 2, 64), no_event(), no_event(), no_event());
    idle(1);
    expect_reg(RegIntStatus, 32'h1);
    check(!irq, "irq low while the cut bit is masked");
    write_reg(RegIntEnable, 32'h1E);
    check(!irq, "irq low while only other bits are enabled");
    write_reg(RegIntEnable, 32'h01);
    check(irq, "irq high with the cut bit set and enabled");
    write_reg(RegIntStatus, 32'h1E);
    check(irq, "writing 1 to other bits keeps the cut bit");
    write_reg(RegIntStatus, 32'h1);
    check(!irq, "irq low after the cut bit is cleared");
    expect_reg(RegIntStatus, 32'h0);

    // A clear in the cycle the bit is set leaves it set
    write_reg(RegIntEnable, 32'h1F);
    fork
      begin
        entry = no_event();
        entry.exhaust = 1'b1;
        fire(entry, no_event(), no_event(), no_event());
      end
      write_reg(RegIntStatus, 32'h2);
    join
    expect_reg(RegIntStatus, 32'h2);
    check(irq, "irq high after a set that met its clear");
    write_reg(RegIntStatus, 32'h2);
    expect_reg(RegIntStatus, 32'h0);
    check(!irq, "irq low at the end");
    read_all_counters();
  endtask

  task automatic expect_start(input int port, input int count, input string what);
    check(start_count[port] == count, $sformatf(
          "%s: %0d start pulses on port %0d, expected %0d", what, start_count[port], port, count));
  endtask

  task automatic test_flush();
    int first[NumPorts];
    write_reg(RegIntStatus, 32'h1F);
    first = start_count;

    write_reg(RegFlush, 32'h1);
    idle(1);
    expect_start(0, first[0] + 1, "flush of port 0");
    expect_start(1, first[1], "flush of port 0");
    check(start_cycle[0] == last_access_cycle + 1, "start pulse in the cycle after the access");
    expect_reg(RegStatus, 32'h1);
    expect_reg(RegIntStatus, 32'h0);

    // Ignored while in progress
    write_reg(RegFlush, 32'h1);
    idle(1);
    expect_start(0, first[0] + 1, "write during a flush");
    idle(FlushCycles);
    expect_reg(RegStatus, 32'h0);
    expect_reg(RegIntStatus, 32'h8);
    write_reg(RegIntStatus, 32'h8);

    // Both ports, each on its own
    write_reg(RegFlush, 32'h3);
    idle(1);
    expect_start(0, first[0] + 2, "flush of both ports");
    expect_start(1, first[1] + 1, "flush of both ports");
    check(start_cycle[0] == last_access_cycle + 1 && start_cycle[1] == last_access_cycle + 1,
          "both start pulses in the cycle after the access");
    expect_reg(RegStatus, 32'h3);
    idle(FlushCycles);
    expect_reg(RegIntStatus, 32'h18);
    write_reg(RegIntStatus, 32'h18);

    // With port 0 still flushing, a write for both ports starts only port 1
    flush_hold = 1'b1;
    write_reg(RegFlush, 32'h1);
    idle(FlushCycles);
    write_reg(RegFlush, 32'h3);
    idle(1);
    expect_start(0, first[0] + 3, "both ports written while port 0 flushes");
    expect_start(1, first[1] + 2, "both ports written while port 0 flushes");
    write_reg(RegFlush, 32'h0);
    idle(1);
    expect_start(0, first[0] + 3, "zero written to FLUSH");
    expect_start(1, first[1] + 2, "zero written to FLUSH");
    expect_reg(RegStatus, 32'h3);
    flush_hold = 1'b0;
    idle(FlushCycles);
    expect_reg(RegStatus, 32'h0);
    expect_reg(RegIntStatus, 32'h18);

    flush_if.discard_busy = 1'b1;
    expect_reg(RegStatus, 32'h4);
    flush_if.discard_busy = 1'b0;
    expect_reg(RegStatus, 32'h0);
    write_reg(RegIntStatus, 32'h18);
    read_all_counters();
  endtask

  task automatic test_watermarks();
    acct_if.pg_used[4] = 11'd5;
    acct_if.queue_used[9] = 11'd30;
    acct_if.free_units = 11'd1000;
    idle(1);
    acct_if.pg_used[4] = 11'd20;
    acct_if.queue_used[9] = 11'd12;
    acct_if.free_units = 11'd900;
    idle(1);
    acct_if.pg_used[4] = 11'd7;
    acct_if.free_units = 11'd950;
    idle(1);
    expect_reg(pg_reg(4, PgWatermark), 20);
    expect_reg(q_reg(9, QWatermark), 30);
    expect_reg(RegFreeLow, 900);

    // A write restarts from the value of its cycle
    write_reg(pg_reg(4, PgWatermark), 32'h0);
    write_reg(q_reg(9, QWatermark), 32'hFFFF_FFFF);
    write_reg(RegFreeLow, 32'h0);
    expect_reg(pg_reg(4, PgWatermark), 7);
    expect_reg(q_reg(9, QWatermark), 12);
    expect_reg(RegFreeLow, 950);

    // Live values
    acct_if.pg_headroom[4] = 11'd3;
    queue_if.cells[9] = 11'd6;
    acct_if.shared_used = 11'd77;
    acct_if.headroom_used = 11'd3;
    acct_if.shared_size = 11'd400;
    acct_if.xoff = 16'h8001;
    expect_reg(pg_reg(4, PgUse), {5'b0, 11'd3, 5'b0, 11'd7});
    expect_reg(q_reg(9, QUse), {5'b0, 11'd6, 5'b0, 11'd12});
    expect_reg(RegSharedUsed, 77);
    expect_reg(RegHeadroomUsed, 3);
    expect_reg(RegSharedSize, 400);
    expect_reg(RegPauseStatus, 32'h8001);
    acct_if.xoff = '0;
    read_all_counters();
    quiet_inputs();
    idle(1);
  endtask

  // Random events under random register traffic, every read checked by the model
  task automatic random_events(input int cycles);
    for (int step = 0; step < cycles; step++) begin
      cell_event_t cells[4];
      for (int port = 0; port < 4; port++) begin
        cells[port] = no_event();
        if ($urandom_range(3) == 0) begin
          cells[port] = cell_of(
              cell_outcome_e'(port < 2 ? $urandom_range(
                  2
              ) : 3),
              1'($urandom),
              $urandom_range(
                  7
              ),
              $urandom_range(
                  16383, 1)
          );
          cells[port].source = 1'($urandom);
        end
        cells[port].exhaust = port < 2 && $urandom_range(15) == 0;
      end
      drive_in(0, cells[0]);
      drive_in(1, cells[1]);
      drive_out(0, cells[2]);
      drive_out(1, cells[3]);
      flush_if.moved_valid = $urandom_range(7) == 0;
      flush_if.moved_queue = queue_t'($urandom);
      flush_if.moved_cells = unit_count_t'($urandom_range(1024));
      if ($urandom_range(7) == 0) acct_if.xoff[$urandom_range(15)] ^= 1'b1;
      acct_if.pg_used[$urandom_range(15)] = unit_count_t'($urandom_range(1024));
      acct_if.queue_used[$urandom_range(15)] = unit_count_t'($urandom_range(1024));
      acct_if.free_units = unit_count_t'($urandom_range(1024));
      @(negedge clk);
    end
    quiet_inputs();
  endtask

  task automatic random_accesses(input int count);
    logic [31:0] data;
    for (int step = 0; step < count; step++) begin
      automatic logic [11:0] address;
      if ($urandom_range(3) == 0) begin
        address = counter_addresses[$urandom_range(counter_addresses.size()-1)];
      end else begin
        address = every_address[$urandom_range(every_address.size()-1)];
      end
      if (address == RegFlush) continue;
      if ($urandom_range(5) == 0) write_reg(address, $urandom);
      else read_reg(address, data);
    end
  endtask

  task automatic test_random();
    fork
      random_events(RandomCycles);
      random_accesses(RandomCycles / 2 - 8);
    join
    idle(2);
    read_all_counters();
  endtask

  // Reset in mid-traffic with pending status, and an access in the first cycle after it
  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    write_reg(RegIntEnable, 32'h1F);
    write_reg(RegCtrl, 32'h1);
    fire(cell_of(CellDropped, 1'b0, 0, 64), no_event(), no_event(), no_event());
    idle(1);
    check(irq, "irq high previous the reset");

    fork
      random_events(6);
      begin
        idle(2);
        rst_n = 1'b0;
        #(SampleDelay);
        check(!irq && pready === 1'b0 && prdata === '0 && pslverr === 1'b0,
              "outputs in the first cycle of reset");
        idle(3);
        psel   = 1'b1;
        pwrite = 1'b0;
        paddr  = 12'h055;
        #(SampleDelay);
        check(pready === 1'b0 && pslverr === 1'b0 && prdata === '0, "quiet setup in reset");
      end
    join
    idle(1);
    penable = 1'b1;
    #(SampleDelay);
    check(pready === 1'b0 && pslverr === 1'b0, "access in reset completes nothing");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // The setup is in the last cycle of reset and the access in the first cycle after it
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegCtrl;
    pwdata = 32'h2;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #(SampleDelay);
    check(pready === 1'b1 && pslverr === 1'b0, "access in the first cycle after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    expect_reg(RegCtrl, 32'h2);
    expect_reg(RegIntStatus, 32'h0);
    expect_reg(RegIntEnable, 32'h0);
    expect_reg(RegDroppedCells, 0);
    expect_reg(RegFreeLow, 1024);
    read_all_counters();
    foreach (every_address[index]) read_reg(every_address[index], data);
    write_reg(RegCtrl, 32'h3);
  endtask

  initial begin
    void'($urandom(SEED));
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    for (int port = 0; port < NumPorts; port++) start_count[port] = 0;
    quiet_inputs();
    idle(4);
    rst_n = 1'b1;

    test_reset_values();
    test_read_write();
    test_unmapped();
    reset_block(2);
    test_events();
    test_event_timing();
    test_wide_and_saturation();
    test_interrupts();
    test_flush();
    test_watermarks();
    test_random();
    test_reset_mid_traffic();

    $display("kor_tm_regs_tb: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "kor_tm_regs_tb failed");
    $finish;
  end

endmodule
