// Unit testbench of the read side, with a behavioural queue manager and buffer

module kor_tm_read_tb;

  import kor_tm_pkg::*;

  localparam int WatchdogCycles = 300000;
  localparam int LatencyLimit = 8;
  localparam int PauseLimit = 16;

  typedef struct {
    int         id;
    int         length;
    queue_t     queue;
    owner_t     owner;
    unit_t      first;
    unit_meta_t first_meta;
    int         appended;
  } cell_t;

  logic clk = 1'b0;
  logic rst_n;
  int cycle = 0;
  int errors = 0;

  logic [NumPrios-1:0] pause_in[NumPorts];
  int ready_percent[NumPorts];

  kor_tm_cfg_if cfg_if ();
  kor_tm_queue_if queue_if ();
  kor_tm_flush_if flush_if ();
  kor_tm_sched_if sched0_if ();
  kor_tm_sched_if sched1_if ();
  kor_tm_lookup_if lookup_if ();
  kor_tm_read_if read_if ();
  kor_tm_free_if free_if ();
  kor_tm_unit_if unit0_if ();
  kor_tm_unit_if unit1_if ();
  kor_tm_axis_if out_if[NumPorts] ();
  kor_tm_event_if event_if[NumPorts] ();

  always #1 clk = !clk;

  // Units under test
  kor_tm_sched #(
      .Port(1'b0)
  ) u_sched0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_if),
      .queue   (queue_if),
      .flush   (flush_if),
      .pause_in(pause_in[0]),
      .sched   (sched0_if)
  );

  kor_tm_sched #(
      .Port(1'b1)
  ) u_sched1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_if),
      .queue   (queue_if),
      .flush   (flush_if),
      .pause_in(pause_in[1]),
      .sched   (sched1_if)
  );

  kor_tm_read_arb u_read_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .sched0   (sched0_if),
      .sched1   (sched1_if),
      .queue    (queue_if),
      .lookup   (lookup_if),
      .read     (read_if),
      .free_read(free_if),
      .unit0    (unit0_if),
      .unit1    (unit1_if)
  );

  kor_tm_egress #(
      .Port(1'b0)
  ) u_egress0 (
      .clk  (clk),
      .rst_n(rst_n),
      .unit (unit0_if),
      .m_out(out_if[0]),
      .cells(event_if[0])
  );

  kor_tm_egress #(
      .Port(1'b1)
  ) u_egress1 (
      .clk  (clk),
      .rst_n(rst_n),
      .unit (unit1_if),
      .m_out(out_if[1]),
      .cells(event_if[1])
  );

  // Cell contents
  function automatic logic [7:0] byte_of(int id, int index);
    return 8'((id * 37) ^ (index * 11) ^ ((index >> 8) * 101) ^ (id >> 5));
  endfunction

  // Behavioural queue manager and unit records
  cell_t queues[NumQueues][$];
  cell_t incoming[$];
  cell_t expected[NumPorts][$];
  unit_t record_next[BufferUnits];
  unit_meta_t record_next_meta[BufferUnits];
  owner_t record_owner[BufferUnits];
  unit_data_t unit_data[BufferUnits];
  bit unit_busy[BufferUnits];
  unit_t free_pool[$];
  unit_t released[$];
  int next_id = 0;
  int started_cells = 0;
  int pending[NumQueues];

  assign lookup_if.next = record_next[lookup_if.unit];
  assign lookup_if.next_meta = record_next_meta[lookup_if.unit];
  assign lookup_if.owner = record_owner[lookup_if.unit];

  assign flush_if.start = '0;
  assign flush_if.moved_valid = 1'b0;
  assign flush_if.moved_queue = '0;
  assign flush_if.moved_cells = '0;
  assign flush_if.discard_busy = 1'b0;

  always @(posedge clk) begin
    cell_t item;
    if (!rst_n) begin
      for (int q = 0; q < NumQueues; q++) begin
        queue_if.ready[q] <= 1'b0;
        queue_if.more[q] <= 1'b0;
        queue_if.head[q] <= '0;
        queue_if.head_meta[q] <= '0;
        queue_if.cells[q] <= '0;
      end
    end else begin
      if (queue_if.start) begin
        if (queues[queue_if.start_queue].size() == 0) begin
          $error("start of empty queue %0d", queue_if.start_queue);
          errors++;
        end else begin
          item = queues[queue_if.start_queue].pop_front();
          expected[queue_if.start_queue[QueueWidth-1]].push_back(item);
          pending[queue_if.start_queue]--;
          started_cells++;
        end
      end
      while (incoming.size() != 0) begin
        item = incoming.pop_front();
        item.appended = cycle;
        queues[item.queue].push_back(item);
      end
      for (int q = 0; q < NumQueues; q++) begin
        queue_if.ready[q] <= queues[q].size() > 0;
        queue_if.more[q]  <= queues[q].size() > 1;
        queue_if.cells[q] <= unit_count_t'(queues[q].size());
        if (queues[q].size() > 0) begin
          queue_if.head[q] <= queues[q][0].first;
          queue_if.head_meta[q] <= queues[q][0].first_meta;
        end
      end
    end
  end

  // Behavioural buffer and free check. A unit read in one cycle is freed in the next, and
  // units freed in a cycle are reused from the next one.
  int freed_units = 0;
  bit read_before = 1'b0;
  unit_t read_unit_before;

  always @(posedge clk) begin
    unit_t unit;
    while (released.size() != 0) begin
      free_pool.push_back(released.pop_front());
    end
    if (rst_n && (free_if.valid != read_before ||
                  (free_if.valid && free_if.unit != read_unit_before))) begin
      $error("free %b of unit %0d, expected %b of unit %0d", free_if.valid, free_if.unit,
             read_before, read_unit_before);
      errors++;
    end
    read_before = rst_n && read_if.valid;
    read_unit_before = read_if.unit;
    read_if.data <= 'x;
    if (rst_n && read_if.valid) begin
      if (!unit_busy[read_if.unit]) begin
        $error("read of unit %0d, which holds no cell", read_if.unit);
        errors++;
      end
      read_if.data <= unit_data[read_if.unit];
    end
    if (rst_n && free_if.valid) begin
      unit = free_if.unit;
      if (!unit_busy[unit]) begin
        $error("unit %0d freed twice or never used", unit);
        errors++;
      end else if (free_if.owner != record_owner[unit]) begin
        $error("unit %0d freed with owner %b, expected %b", unit, free_if.owner,
               record_owner[unit]);
        errors++;
      end
      unit_busy[unit] = 1'b0;
      released.push_back(unit);
      freed_units++;
    end
  end

  task automatic add_cell(input int queue, input int length);
    cell_t item;
    int unit_total;
    unit_t chain[$];
    unit_meta_t meta;
    unit_total = (length + UnitBytes - 1) / UnitBytes;
    while (free_pool.size() < unit_total) begin
      @(negedge clk);
    end
    item.id = next_id++;
    item.length = length;
    item.queue = queue_t'(queue);
    item.owner = '{source: 1'($urandom), dest: 1'(queue >> 3), prio: prio_t'(queue)};
    for (int k = 0; k < unit_total; k++) begin
      chain.push_back(free_pool.pop_front());
    end
    for (int k = unit_total - 1; k >= 0; k--) begin
      for (int b = 0; b < UnitBytes; b++) begin
        int index = k * UnitBytes + b;
        unit_data[chain[k]][8*b+:8] = (index < length) ? byte_of(item.id, index) : 8'($urandom);
      end
      meta.last = k == unit_total - 1;
      meta.fill = fill_t'((k == unit_total - 1) ? length - 1 - k * UnitBytes : UnitBytes - 1);
      if (k == 0) begin
        item.first = chain[0];
        item.first_meta = meta;
      end else begin
        record_next[chain[k-1]] = chain[k];
        record_next_meta[chain[k-1]] = meta;
      end
      record_owner[chain[k]] = item.owner;
      unit_busy[chain[k]] = 1'b1;
    end
    // The last unit's link is never followed, so we leave junk in it
    record_next[chain[unit_total-1]] = unit_t'($urandom);
    record_next_meta[chain[unit_total-1]] = unit_meta_t'($urandom);
    pending[queue]++;
    incoming.push_back(item);
  endtask

  // Egress scoreboard
  int beat_in_cell[NumPorts];
  int sent_cells = 0;
  int sent_beats = 0;
  int beats_seen[NumPorts];
  int first_beat[NumPorts];
  int last_beat[NumPorts];
  longint bytes_sent[NumPorts][NumPrios];
  int cells_sent[NumPorts][NumPrios];
  prio_t sent_order[NumPorts][$];
  int worst_latency = 0;
  int pause_since[NumPorts][NumPrios];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    always @(posedge clk) begin
      out_if[p].tready <= ($urandom_range(99) < ready_percent[p]);
    end

    always @(posedge clk) begin
      cell_t item;
      int count;
      int offset;
      logic last;
      logic [BeatBytes-1:0] keep;
      if (rst_n) begin
        for (int j = 0; j < NumPrios; j++) begin
          pause_since[p][j] <= pause_in[p][j] ? pause_since[p][j] + 1 : 0;
        end
      end
      if (rst_n && out_if[p].tvalid && out_if[p].tready) begin
        if (expected[p].size() == 0) begin
          $error("port %0d sent a beat with no cell started", p);
          errors++;
        end else begin
          item   = expected[p][0];
          offset = beat_in_cell[p] * BeatBytes;
          count  = (item.length - offset < BeatBytes) ? item.length - offset : BeatBytes;
          last   = offset + BeatBytes >= item.length;
          keep   = (count == BeatBytes) ? '1 : BeatBytes'((65'(1) << count) - 1);
          if (beat_in_cell[p] == 0) begin
            if (cycle - item.appended > worst_latency) begin
              worst_latency = cycle - item.appended;
            end
            if (ready_percent[p] == 100 && pause_since[p][item.queue[PrioWidth-1:0]] > PauseLimit)
            begin
              $error("port %0d began a cell of queue %0d paused %0d cycles ago", p, item.queue,
                     pause_since[p][item.queue[PrioWidth-1:0]]);
              errors++;
            end
          end
          if (out_if[p].tkeep !== keep || out_if[p].tlast !== last ||
              out_if[p].tuser !== item.queue[PrioWidth-1:0]) begin
            $error("port %0d cell %0d beat %0d: tkeep %h tlast %b tuser %0d, expected %h %b %0d",
                   p, item.id, beat_in_cell[p], out_if[p].tkeep, out_if[p].tlast, out_if[p].tuser,
                   keep, last, item.queue[PrioWidth-1:0]);
            errors++;
          end
          for (int b = 0; b < count; b++) begin
            if (out_if[p].tdata[8*b+:8] !== byte_of(item.id, offset + b)) begin
              $error("port %0d cell %0d byte %0d: %h, expected %h", p, item.id, offset + b,
                     out_if[p].tdata[8*b+:8], byte_of(item.id, offset + b));
              errors++;
              break;
            end
          end
          if (event_if[p].valid !== last) begin
            $error("port %0d cell %0d beat %0d: sent event %b", p, item.id, beat_in_cell[p],
                   event_if[p].valid);
            errors++;
          end else if (last && (event_if[p].bytes != cell_length_t'(item.length) ||
                                event_if[p].owner.dest != 1'(p) ||
                                event_if[p].owner.prio != item.queue[PrioWidth-1:0] ||
                                event_if[p].outcome != CellSent)) begin
            $error("port %0d cell %0d: sent event of %0d bytes, expected %0d", p, item.id,
                   event_if[p].bytes, item.length);
            errors++;
          end
          bytes_sent[p][item.queue[PrioWidth-1:0]] += count;
          if (first_beat[p] < 0) begin
            first_beat[p] = cycle;
          end
          last_beat[p] = cycle;
          beats_seen[p]++;
          sent_beats++;
          beat_in_cell[p]++;
          if (last) begin
            void'(expected[p].pop_front());
            beat_in_cell[p] = 0;
            cells_sent[p][item.queue[PrioWidth-1:0]]++;
            sent_order[p].push_back(item.queue[PrioWidth-1:0]);
            sent_cells++;
          end
        end
      end else if (rst_n && event_if[p].valid) begin
        $error("port %0d sent event without a last beat", p);
        errors++;
      end
    end
  end

  // Starts of paused, disabled or flushing queues, two cycles after the bit at most
  always @(posedge clk) begin
    int port;
    int prio;
    if (rst_n && queue_if.start) begin
      port = int'(queue_if.start_queue[QueueWidth-1]);
      prio = int'(queue_if.start_queue[PrioWidth-1:0]);
      if (pause_since[port][prio] >= 2 || !cfg_if.port_enable[port] || flush_if.busy[port]) begin
        $error("start of queue %0d while paused for %0d cycles, enable %b, flush %b",
               queue_if.start_queue, pause_since[port][prio], cfg_if.port_enable[port],
               flush_if.busy[port]);
        errors++;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      for (int q = 0; q < NumQueues; q++) begin
        $display("queue %0d: %0d cells, %0d pending", q, queues[q].size(), pending[q]);
      end
      $display("expected %0d and %0d cells, %0d incoming, %0d free units, choices %b %b",
               expected[0].size(), expected[1].size(), incoming.size(), free_pool.size(),
               sched0_if.choice_valid, sched1_if.choice_valid);
      $error("watchdog: no end after %0d cycles", WatchdogCycles);
      $finish;
    end
  end

  // Helpers
  task automatic set_queue(input int queue, input bit strict, input int weight);
    cfg_if.queue[queue].strict = strict;
    cfg_if.queue[queue].weight = weight_t'(weight);
  endtask

  task automatic clear_stats();
    for (int p = 0; p < NumPorts; p++) begin
      beats_seen[p] = 0;
      first_beat[p] = -1;
      last_beat[p]  = -1;
      sent_order[p].delete();
      for (int j = 0; j < NumPrios; j++) begin
        bytes_sent[p][j] = 0;
        cells_sent[p][j] = 0;
      end
    end
  endtask

  function automatic bit all_sent();
    for (int q = 0; q < NumQueues; q++) begin
      if (pending[q] != 0 || queues[q].size() != 0) begin
        return 1'b0;
      end
    end
    return incoming.size() == 0 && expected[0].size() == 0 && expected[1].size() == 0;
  endfunction

  task automatic drain();
    while (!all_sent()) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // One port alone sends one beat per cycle for cells queued while it was disabled
  task automatic rate_test(input int port, input int length, input int count);
    cfg_if.port_enable[port] = 1'b0;
    repeat (2) @(negedge clk);
    for (int k = 0; k < count; k++) begin
      add_cell(8 * port + $urandom_range(NumPrios - 1), length);
    end
    repeat (4) @(negedge clk);
    clear_stats();
    cfg_if.port_enable[port] = 1'b1;
    drain();
    $display("rate: port %0d, %0d cells of %0d bytes, %0d beats in %0d cycles", port, count,
             length, beats_seen[port], last_beat[port] - first_beat[port] + 1);
    check(beats_seen[port] == last_beat[port] - first_beat[port] + 1, $sformatf(
          "port %0d missed one beat per cycle for %0d-byte cells", port, length));
  endtask

  // Strict queues leave highest first, and before any round robin queue
  task automatic strict_test(input int port, input logic [NumPrios-1:0] strict);
    int lowest_strict_seen;
    bit round_seen;
    for (int j = 0; j < NumPrios; j++) begin
      set_queue(8 * port + j, strict[j], 1);
    end
    cfg_if.port_enable[port] = 1'b0;
    repeat (2) @(negedge clk);
    for (int k = 0; k < 48; k++) begin
      add_cell(8 * port + $urandom_range(NumPrios - 1), $urandom_range(1, 400));
    end
    repeat (4) @(negedge clk);
    clear_stats();
    cfg_if.port_enable[port] = 1'b1;
    drain();
    lowest_strict_seen = NumPrios;
    round_seen = 1'b0;
    for (int k = 0; k < sent_order[port].size(); k++) begin
      if (strict[sent_order[port][k]]) begin
        check(!round_seen && sent_order[port][k] <= lowest_strict_seen, $sformatf(
              "port %0d sent strict queue %0d out of order", port, sent_order[port][k]));
        lowest_strict_seen = sent_order[port][k];
      end else begin
        round_seen = 1'b1;
      end
    end
    $display("strict: port %0d, %0d cells in order", port, sent_order[port].size());
    for (int j = 0; j < NumPrios; j++) begin
      set_queue(8 * port + j, 1'b0, 1);
    end
  endtask

  // All round robin queues of both ports backlogged, shares by weight
  task automatic fairness_test(input int cycles, input int min_length, input int max_length);
    int weights[NumPorts][NumPrios];
    longint total;
    int weight_sum;
    real share;
    real target;
    real slack;
    int start_cycle;
    int window;
    longint port_bytes;
    for (int j = 0; j < NumPrios; j++) begin
      weights[0][j] = j + 1;
      weights[1][j] = 2 << (j / 2);
      set_queue(j, 1'b0, weights[0][j]);
      set_queue(8 + j, 1'b0, weights[1][j]);
    end

    // A drained queue keeps its debt, so we close both ports to start from zero deficits
    cfg_if.port_enable = 2'b00;
    repeat (2) @(negedge clk);
    cfg_if.port_enable = 2'b11;
    repeat (4) @(negedge clk);
    clear_stats();
    start_cycle = cycle;
    while (cycle - start_cycle < cycles) begin
      for (int q = 0; q < NumQueues; q++) begin
        if (pending[q] < 3) begin
          add_cell(q, $urandom_range(min_length, max_length));
        end
      end
      @(negedge clk);
    end
    port_bytes = 0;
    window = ((last_beat[0] > last_beat[1]) ? last_beat[0] : last_beat[1]) -
        ((first_beat[0] < first_beat[1]) ? first_beat[0] : first_beat[1]) + 1;
    for (int p = 0; p < NumPorts; p++) begin
      total = 0;
      weight_sum = 0;
      for (int j = 0; j < NumPrios; j++) begin
        total += bytes_sent[p][j];
        weight_sum += weights[p][j];
      end
      port_bytes += total;
      for (int j = 0; j < NumPrios; j++) begin
        share  = real'(bytes_sent[p][j]) / real'(total);
        target = real'(weights[p][j]) / real'(weight_sum);
        slack  = real'(2 * max_length + UnitBytes) / real'(total);
        $display("fairness: port %0d queue %0d weight %0d share %.4f target %.4f", p, j,
                 weights[p][j], share, target);
        check(share > target * 0.97 - slack && share < target * 1.03 + slack, $sformatf(
              "port %0d queue %0d share %.4f, target %.4f", p, j, share, target));
      end
    end
    $display("fairness: both ports %.2f bytes per cycle", real'(port_bytes) / real'(window));
    check(real'(port_bytes) / real'(window) >= 64.0, "both ports below 64 bytes per cycle");
    for (int q = 0; q < NumQueues; q++) begin
      set_queue(q, 1'b0, 1);
    end
    drain();
  endtask

  // The queue holding the turn keeps it while its deficit lasts, so 64-byte cells of a queue
  // of weight 4 leave in runs of at least four beside another of weight 4 and one of weight 1
  task automatic turn_test();
    int runs;
    int run_cells;
    int short_runs;
    bit last_short;
    set_queue(1, 1'b0, 4);
    set_queue(3, 1'b0, 4);
    set_queue(6, 1'b0, 1);
    cfg_if.port_enable[0] = 1'b0;
    repeat (2) @(negedge clk);
    for (int k = 0; k < 60; k++) begin
      add_cell(1, 64);
      add_cell(3, 64);
      add_cell(6, 64);
    end
    repeat (4) @(negedge clk);
    clear_stats();
    cfg_if.port_enable[0] = 1'b1;
    drain();
    runs = 0;
    run_cells = 0;
    short_runs = 0;
    last_short = 1'b0;
    for (int k = 0; k < sent_order[0].size(); k++) begin
      if (sent_order[0][k] == 1) begin
        run_cells++;
      end
      if (run_cells != 0 && (sent_order[0][k] != 1 || k == sent_order[0].size() - 1)) begin
        runs++;
        short_runs += (run_cells < 4) ? 1 : 0;
        last_short = run_cells < 4;
        run_cells  = 0;
      end
    end
    // The last run ends the backlog and may be short
    short_runs -= last_short ? 1 : 0;
    $display("turn: %0d runs of the weight 4 queue, %0d short", runs, short_runs);
    check(runs > 0 && short_runs == 0, "the turn was not kept while the deficit lasted");
    set_queue(1, 1'b0, 1);
    set_queue(3, 1'b0, 1);
    set_queue(6, 1'b0, 1);
  endtask

  // Pause, enable and flush stop new cells, and released queues go on
  task automatic stop_test();
    int start_cycle;
    for (int q = 0; q < NumQueues; q++) begin
      add_cell(q, $urandom_range(64, 300));
      add_cell(q, $urandom_range(64, 300));
    end
    start_cycle = cycle;
    while (cycle - start_cycle < 3000) begin
      for (int q = 0; q < NumQueues; q++) begin
        if (pending[q] < 2) begin
          add_cell(q, $urandom_range(1, 600));
        end
      end
      case ((cycle - start_cycle) / 300)
        1: pause_in[0] = 8'b0000_0100;
        2: pause_in[0] = 8'b1111_0000;
        3: pause_in[1] = 8'b1111_1110;
        4: cfg_if.port_enable = 2'b10;
        5: flush_if.busy = 2'b10;
        6: pause_in[0] = 8'hFF;
        default: begin
          pause_in[0] = '0;
          pause_in[1] = '0;
          cfg_if.port_enable = 2'b11;
          flush_if.busy = '0;
        end
      endcase
      @(negedge clk);
    end
    pause_in[0] = '0;
    pause_in[1] = '0;
    cfg_if.port_enable = 2'b11;
    flush_if.busy = '0;
    drain();
    $display("stop: pause, enable and flush done");
  endtask

  // Random traffic with random tready, pause and strict flags
  task automatic random_test(input int cycles);
    int start_cycle;
    int length;
    for (int q = 0; q < NumQueues; q++) begin
      set_queue(q, $urandom_range(3) == 0, $urandom_range(255));
    end
    ready_percent[0] = 70;
    ready_percent[1] = 40;
    start_cycle = cycle;
    while (cycle - start_cycle < cycles) begin
      // Never wait for unit_total here, because the queues holding them may be paused
      length = ($urandom_range(3) == 0) ? $urandom_range(1, 9216) : $urandom_range(1, 300);
      if ($urandom_range(3) == 0 && free_pool.size() * UnitBytes >= length) begin
        add_cell($urandom_range(NumQueues - 1), length);
      end
      if ($urandom_range(49) == 0) begin
        pause_in[$urandom_range(1)][$urandom_range(NumPrios-1)] ^= 1'b1;
      end
      @(negedge clk);
    end
    pause_in[0] = '0;
    pause_in[1] = '0;
    ready_percent[0] = 100;
    ready_percent[1] = 100;
    drain();
    for (int q = 0; q < NumQueues; q++) begin
      set_queue(q, 1'b0, 1);
    end
    $display("random: done");
  endtask

  // Latency from the append to the first beat, one item at a time
  task automatic latency_test();
    clear_stats();
    worst_latency = 0;
    for (int k = 0; k < 20; k++) begin
      add_cell($urandom_range(NumQueues - 1), 64);
      drain();
    end
    $display("latency: %0d cycles at most from the append to the first beat", worst_latency);
    check(worst_latency <= LatencyLimit, "read side latency over its share");
  endtask

  initial begin
    rst_n = 1'b0;
    pause_in[0] = '0;
    pause_in[1] = '0;
    ready_percent[0] = 100;
    ready_percent[1] = 100;
    cfg_if.port_enable = 2'b11;
    cfg_if.max_length = cell_length_t'(DefaultMaxLength);
    cfg_if.headroom_pool = '0;
    cfg_if.reserve = '0;
    for (int g = 0; g < NumPgs; g++) begin
      cfg_if.pg[g] = '0;
    end
    for (int q = 0; q < NumQueues; q++) begin
      cfg_if.queue[q] = '{strict: 1'b0, alpha: alpha_t'(AlphaOne), weight: 1, min: '0};
      pending[q] = 0;
    end
    flush_if.busy = '0;
    for (int u = 0; u < BufferUnits; u++) begin
      free_pool.push_back(unit_t'(u));
      unit_busy[u] = 1'b0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      beat_in_cell[p] = 0;
    end
    clear_stats();
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    latency_test();
    rate_test(0, 64, 200);
    rate_test(1, 65, 100);
    rate_test(0, 128, 100);
    rate_test(1, 129, 100);
    rate_test(0, 9216, 12);
    rate_test(1, 9216, 12);
    strict_test(1, 8'hFF);
    strict_test(0, 8'b1010_0000);
    fairness_test(20000, 64, 1500);
    fairness_test(10000, 64, 64);
    turn_test();
    stop_test();
    random_test(20000);

    check(free_pool.size() + released.size() == BufferUnits, $sformatf(
          "%0d units not freed", BufferUnits - free_pool.size() - released.size()));
    $display(
        "kor_tm_read_tb: %0d cells started, %0d cells and %0d beats checked, %0d units freed, %0d errors: %s",
        started_cells, sent_cells, sent_beats, freed_units, errors,
        (errors == 0) ? "PASS" : "FAIL");
    $finish;
  end

endmodule
