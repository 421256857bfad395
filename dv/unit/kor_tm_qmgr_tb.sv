// Unit testbench of kor_tm_qmgr against a reference of cells per list

`timescale 1ns / 1ps

module kor_tm_qmgr_tb;

  import kor_tm_pkg::*;

  localparam int Units = BufferUnits;
  localparam int Discard = DiscardList;
  localparam int ReportLimit = 20;
  localparam int WatchdogCycles = 400000;
  localparam int RandomCycles = 60000;
  localparam int DrainCycles = 20000;
  localparam int WalkerLatency = 3;
  localparam int MaxReading = 2;
  localparam unit_meta_t FullMeta = '{last: 1'b0, fill: 7'd127};

  class cell_c;
    int         id;
    int         port;
    int         list;
    owner_t     owner;
    unit_t      chain        [$];
    unit_meta_t metas        [$];
    int         written;
    int         append_cycle;
    int         join_cycle;
    int         start_cycle;
    int         done;
  endclass

  logic clk;
  logic rst_n;

  kor_tm_link_if link0_if ();
  kor_tm_link_if link1_if ();
  kor_tm_queue_if queue_if ();
  kor_tm_lookup_if lookup_if ();
  kor_tm_free_if free_walk_if ();
  kor_tm_flush_if flush_if ();

  kor_tm_qmgr u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .link0    (link0_if),
      .link1    (link1_if),
      .queue    (queue_if),
      .lookup   (lookup_if),
      .free_walk(free_walk_if),
      .flush    (flush_if)
  );

  // Driven inputs
  logic                      unit_valid     [NumPorts];
  unit_t                     unit_index     [NumPorts];
  owner_t                    unit_owner     [NumPorts];
  unit_meta_t                unit_meta      [NumPorts];
  logic                      link_valid     [NumPorts];
  unit_t                     link_unit      [NumPorts];
  logic                      cell_valid     [NumPorts];
  list_t                     cell_list      [NumPorts];
  unit_t                     cell_first     [NumPorts];
  unit_meta_t                cell_first_meta[NumPorts];
  logic                      start;
  queue_t                    start_queue;
  unit_t                     lookup_unit;
  logic       [NumPorts-1:0] flush_start;

  assign link0_if.unit_valid      = unit_valid[0];
  assign link0_if.unit            = unit_index[0];
  assign link0_if.unit_owner      = unit_owner[0];
  assign link0_if.unit_meta       = unit_meta[0];
  assign link0_if.link_valid      = link_valid[0];
  assign link0_if.link_unit       = link_unit[0];
  assign link0_if.cell_valid      = cell_valid[0];
  assign link0_if.cell_list       = cell_list[0];
  assign link0_if.cell_first      = cell_first[0];
  assign link0_if.cell_first_meta = cell_first_meta[0];
  assign link1_if.unit_valid      = unit_valid[1];
  assign link1_if.unit            = unit_index[1];
  assign link1_if.unit_owner      = unit_owner[1];
  assign link1_if.unit_meta       = unit_meta[1];
  assign link1_if.link_valid      = link_valid[1];
  assign link1_if.link_unit       = link_unit[1];
  assign link1_if.cell_valid      = cell_valid[1];
  assign link1_if.cell_list       = cell_list[1];
  assign link1_if.cell_first      = cell_first[1];
  assign link1_if.cell_first_meta = cell_first_meta[1];
  assign queue_if.start           = start;
  assign queue_if.start_queue     = start_queue;
  assign lookup_if.unit           = lookup_unit;
  assign flush_if.start           = flush_start;

  // Reference state
  cell_c lists                         [NumLists] [$];
  cell_c discard                       [       $];
  cell_c reading                       [       $];
  cell_c port_cells                    [NumPorts] [$];
  cell_c appending                     [NumPorts];
  cell_c lookup_cell;
  unit_t pool                          [       $];
  bit    in_pool                       [   Units];

  // Reference flush sequencer
  bit    ref_busy                      [NumPorts];
  int    ref_next_prio                 [NumPorts];
  bit    relink_now;
  int    relink_queue_now;

  // Stimulus controls
  bit    auto_cells;
  bit    auto_start;
  bit    auto_flush;
  int    write_rate;
  int    read_rate;
  int    start_rate;
  int    flush_rate;
  int    cut_rate;
  int    long_rate;
  int    hot_queue                     [       2];
  int    start_schedule                [int];
  int    flush_schedule                [int];

  // Bookkeeping
  int    cycle;
  int    next_id;
  int    checks;
  int    errors;
  int    tests_passed;
  int    tests_failed;
  int    test_errors;
  string test_name;
  int    cells_started;
  int    previous_started_list;
  int    cells_walked;
  int    units_read;

  // Event coverage
  int    cover_only_start_one_append;
  int    cover_only_start_two_appends;
  int    cover_start_with_appends;
  int    cover_both_append_one_list;
  int    cover_relink_with_appends;
  int    cover_relink_after_start;
  int    cover_relink_with_other_start;
  int    cover_relink_with_cuts;
  int    cover_relink_with_both_cuts;
  int    cover_walk_only_cell_joined;
  int    cover_flush_overlap;
  int    cover_flush_ignored;
  int    cover_full_pool;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  initial begin
    #(WatchdogCycles * 2.5);
    $fatal(1, "kor_tm_qmgr_tb: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void fail(string message);
    errors++;
    test_errors++;
    if (errors <= ReportLimit) begin
      $error("cycle %0d, %s: %s", cycle, test_name, message);
    end
    if (errors == ReportLimit) begin
      $fatal(1, "kor_tm_qmgr_tb: stopped after %0d errors", errors);
    end
  endfunction

  function automatic void expect_int(string what, int seen, int expected);
    checks++;
    if (seen != expected) begin
      fail($sformatf("%s is %0d, expected %0d", what, seen, expected));
    end
  endfunction

  function automatic bit same(int seen, int expected);
    checks++;
    return seen == expected;
  endfunction

  function automatic void mismatch(string what, int index, int seen, int expected);
    fail($sformatf("%s %0d is %0d, expected %0d", what, index, seen, expected));
  endfunction

  // Free-unit pool
  function automatic void pool_reset();
    pool.delete();
    for (int u = 0; u < Units; u++) begin
      pool.push_back(unit_t'(u));
      in_pool[u] = 1'b1;
    end
    pool.shuffle();
  endfunction

  function automatic unit_t pool_take();
    int    index;
    unit_t unit;
    // Half the time take the unit freed last, so records are rewritten a cycle after a free
    index = ($urandom_range(0, 1) == 0) ? pool.size() - 1 : $urandom_range(0, pool.size() - 1);
    unit  = pool[index];
    pool.delete(index);
    in_pool[unit] = 1'b0;
    return unit;
  endfunction

  function automatic void pool_return(unit_t unit);
    checks++;
    if (in_pool[unit]) begin
      fail($sformatf("unit %0d freed twice", unit));
      return;
    end
    in_pool[unit] = 1'b1;
    pool.push_back(unit);
  endfunction

  // Cells
  function automatic cell_c make_cell(int port, int list, int length);
    cell_c item;
    item         = new();
    item.id      = next_id++;
    item.port    = port;
    item.list    = list;
    item.written = 0;
    item.done    = 0;
    if (list == Discard) begin
      item.owner = '{
          source: port[0],
          dest: 1'($urandom_range(0, 1)),
          prio: 3'($urandom_range(0, 7))
      };
    end else begin
      item.owner = '{source: port[0], dest: 1'(list >> PrioWidth), prio: 3'(list)};
    end
    for (int k = 0; k < length; k++) begin
      item.metas.push_back((k == length - 1) ? '{last: 1'b1, fill: 7'($urandom_range(0, 127))}
                           : FullMeta);
    end
    return item;
  endfunction

  function automatic void queue_cell(int port, int list, int length, int append_cycle);
    cell_c item;
    item              = make_cell(port, list, length);
    item.append_cycle = append_cycle;
    port_cells[port].push_back(item);
  endfunction

  function automatic int random_length();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < long_rate) begin
      return $urandom_range(9, 72);
    end
    if (pick < 60) begin
      return 1;
    end
    return $urandom_range(2, 8);
  endfunction

  function automatic int random_list();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < cut_rate) begin
      return Discard;
    end
    if (pick < 55) begin
      return hot_queue[$urandom_range(0, 1)];
    end
    return $urandom_range(0, NumQueues - 1);
  endfunction

  // Inputs of the next cycle, set on the falling edge
  task automatic drive_inputs();
    for (int p = 0; p < NumPorts; p++) begin
      unit_valid[p]      = 1'b0;
      unit_index[p]      = '0;
      unit_owner[p]      = '0;
      unit_meta[p]       = '0;
      link_valid[p]      = 1'b0;
      link_unit[p]       = '0;
      cell_valid[p]      = 1'b0;
      cell_list[p]       = '0;
      cell_first[p]      = '0;
      cell_first_meta[p] = '0;
    end
    start       = 1'b0;
    start_queue = '0;
    lookup_unit = '0;
    lookup_cell = null;
    flush_start = '0;

    // Ports: the append of the cell written last cycle, and the next unit write
    for (int p = 0; p < NumPorts; p++) begin
      if (appending[p] != null) begin
        cell_valid[p]      = 1'b1;
        cell_list[p]       = list_t'(appending[p].list);
        cell_first[p]      = appending[p].chain[0];
        cell_first_meta[p] = appending[p].metas[0];
        if (appending[p].append_cycle != 0 && appending[p].append_cycle != cycle) begin
          fail($sformatf(
               "directed cell %0d appended in cycle %0d instead of %0d",
               appending[p].id,
               cycle,
               appending[p].append_cycle
               ));
        end
      end
      if (auto_cells && port_cells[p].size() == 0 && $urandom_range(0, 99) < 60) begin
        port_cells[p].push_back(make_cell(p, random_list(), random_length()));
      end
      if (port_cells[p].size() != 0) begin
        cell_c item;
        bit    write_now;
        item = port_cells[p][0];
        if (item.chain.size() == 0 && pool.size() >= item.metas.size()) begin
          foreach (item.metas[k]) item.chain.push_back(pool_take());
        end
        write_now = item.chain.size() != 0;
        if (item.append_cycle == 0) begin
          write_now &= $urandom_range(0, 99) < write_rate;
        end else if (item.written == item.metas.size() - 1 && cycle < item.append_cycle - 1) begin
          write_now = 1'b0;
        end
        if (write_now) begin
          unit_valid[p] = 1'b1;
          unit_index[p] = item.chain[item.written];
          unit_owner[p] = item.owner;
          unit_meta[p]  = item.metas[item.written];
          if (item.written != 0) begin
            link_valid[p] = 1'b1;
            link_unit[p]  = item.chain[item.written-1];
          end
          item.written++;
        end
      end
    end

    // Reader start, scheduled or random, of a queue holding a cell
    if (start_schedule.exists(cycle)) begin
      start       = 1'b1;
      start_queue = queue_t'(start_schedule[cycle]);
      if (lists[start_schedule[cycle]].size() == 0) begin
        fail($sformatf("directed start of empty queue %0d", start_schedule[cycle]));
      end
      if (relink_now && start_schedule[cycle] == relink_queue_now) begin
        fail($sformatf("directed start of queue %0d in its relink cycle", relink_queue_now));
      end
    end else if (auto_start && reading.size() < MaxReading && $urandom_range(
            0, 99
        ) < start_rate) begin
      int ready_queues[$];
      for (int q = 0; q < NumQueues; q++) begin
        if (lists[q].size() != 0 && !(relink_now && q == relink_queue_now))
          ready_queues.push_back(q);
      end
      if (ready_queues.size() != 0) begin
        start       = 1'b1;
        start_queue = queue_t'(ready_queues[$urandom_range(0, ready_queues.size()-1)]);
      end
    end

    // One unit read, from a cell started in an earlier cycle
    if (reading.size() != 0 && $urandom_range(0, 99) < read_rate) begin
      int choice;
      choice = $urandom_range(0, reading.size() - 1);
      if (reading[choice].start_cycle < cycle) begin
        lookup_cell = reading[choice];
        lookup_unit = lookup_cell.chain[lookup_cell.done];
      end
    end

    // Flush commands
    for (int p = 0; p < NumPorts; p++) begin
      if (flush_schedule.exists(cycle) && flush_schedule[cycle][p]) begin
        flush_start[p] = 1'b1;
      end else if (auto_flush && $urandom_range(0, 9999) < flush_rate) begin
        flush_start[p] = 1'b1;
      end
    end
  endtask

  // Outputs of the cycle against the reference, read before the rising edge
  task automatic check_outputs();
    for (int q = 0; q < NumQueues; q++) begin
      int size;
      size = lists[q].size();
      if (!same(int'(queue_if.ready[q]), int'(size > 0))) begin
        mismatch("ready of queue", q, int'(queue_if.ready[q]), int'(size > 0));
      end
      if (!same(int'(queue_if.more[q]), int'(size > 1))) begin
        mismatch("more of queue", q, int'(queue_if.more[q]), int'(size > 1));
      end
      if (!same(int'(queue_if.cells[q]), size)) begin
        mismatch("cells of queue", q, int'(queue_if.cells[q]), size);
      end
      if (size > 0) begin
        if (!same(int'(queue_if.head[q]), int'(lists[q][0].chain[0]))) begin
          mismatch("head of queue", q, int'(queue_if.head[q]), int'(lists[q][0].chain[0]));
        end
        if (!same(int'(queue_if.head_meta[q]), int'(lists[q][0].metas[0]))) begin
          mismatch("head meta of queue", q, int'(queue_if.head_meta[q]),
                   int'(lists[q][0].metas[0]));
        end
      end
    end

    // Flush progress
    for (int p = 0; p < NumPorts; p++) begin
      if (!same(int'(flush_if.busy[p]), int'(ref_busy[p]))) begin
        mismatch("flush busy of port", p, int'(flush_if.busy[p]), int'(ref_busy[p]));
      end
    end
    expect_int("moved valid", int'(flush_if.moved_valid), int'(relink_now));
    if (relink_now) begin
      int moved;
      moved = lists[relink_queue_now].size();
      expect_int("moved queue", int'(flush_if.moved_queue), relink_queue_now);
      expect_int("moved cells", int'(flush_if.moved_cells), moved);
    end
    expect_int("discard busy", int'(flush_if.discard_busy), int'(discard.size() != 0));

    // Record lookup
    if (lookup_cell != null) begin
      int index;
      index = lookup_cell.done;
      if (!same(int'(lookup_if.owner), int'(lookup_cell.owner))) begin
        mismatch("owner of unit", int'(lookup_unit), int'(lookup_if.owner),
                 int'(lookup_cell.owner));
      end
      if (index < lookup_cell.chain.size() - 1) begin
        if (!same(int'(lookup_if.next), int'(lookup_cell.chain[index+1]))) begin
          mismatch("next of unit", int'(lookup_unit), int'(lookup_if.next),
                   int'(lookup_cell.chain[index+1]));
        end
        if (!same(int'(lookup_if.next_meta), int'(lookup_cell.metas[index+1]))) begin
          mismatch("next meta of unit", int'(lookup_unit), int'(lookup_if.next_meta),
                   int'(lookup_cell.metas[index+1]));
        end
      end
    end

    // Walker frees, in discard list order, from the walker latency on
    if (free_walk_if.valid) begin
      if (discard.size() == 0) begin
        fail($sformatf("walker freed unit %0d with the discard list empty", free_walk_if.unit));
      end else begin
        expect_int("walker unit", int'(free_walk_if.unit), int'(discard[0].chain[discard[0].done]));
        expect_int("walker owner", int'(free_walk_if.owner), int'(discard[0].owner));
      end
    end else if (discard.size() != 0 && discard[0].join_cycle + WalkerLatency <= cycle) begin
      fail($sformatf(
           "walker idle with cell %0d waiting since cycle %0d", discard[0].id, discard[0].join_cycle
           ));
    end
  endtask

  // Events of the cycle applied to the reference, in the order the lists take them
  task automatic update_reference();
    int joins;
    int started_list;
    bit walk_only;
    bit executed;
    int executed_queue;

    started_list = start ? int'(start_queue) : -1;

    // Frees by the reader and the walker
    if (lookup_cell != null) begin
      pool_return(lookup_cell.chain[lookup_cell.done]);
      lookup_cell.done++;
      units_read++;
      if (lookup_cell.done == lookup_cell.chain.size()) begin
        foreach (reading[k]) begin
          if (reading[k] == lookup_cell) begin
            reading.delete(k);
            break;
          end
        end
      end
    end
    if (free_walk_if.valid && discard.size() != 0) begin
      pool_return(discard[0].chain[discard[0].done]);
      discard[0].done++;
      if (discard[0].done == discard[0].chain.size()) begin
        void'(discard.pop_front());
        cells_walked++;
      end
    end

    // Event coverage, from the list sizes before the cycle
    joins = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (cell_valid[p] && int'(cell_list[p]) == started_list) joins++;
    end
    if (joins != 0 && lists[started_list].size() == 1) begin
      if (joins == 1) cover_only_start_one_append++;
      else cover_only_start_two_appends++;
    end
    if (joins != 0 && started_list >= 0 && lists[started_list].size() > 1)
      cover_start_with_appends++;
    if (cell_valid[0] && cell_valid[1] && cell_list[0] == cell_list[1])
      cover_both_append_one_list++;
    if (relink_now) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (cell_valid[p] && int'(cell_list[p]) == relink_queue_now) cover_relink_with_appends++;
      end
      if (previous_started_list == relink_queue_now) cover_relink_after_start++;
      if (started_list >= 0 && started_list != relink_queue_now) cover_relink_with_other_start++;
      if ((cell_valid[0] && int'(cell_list[0]) == Discard) || (cell_valid[1] && int'(cell_list[1]) == Discard)) begin
        cover_relink_with_cuts++;
      end
      if (cell_valid[0] && int'(cell_list[0]) == Discard && cell_valid[1] && int'(cell_list[1]) == Discard) begin
        cover_relink_with_both_cuts++;
      end
    end
    walk_only = u_dut.walk_start && u_dut.list_count[Discard] == 1;
    if (walk_only && (relink_now && lists[relink_queue_now].size() != 0 ||
                      cell_valid[0] && int'(cell_list[0]) == Discard ||
                      cell_valid[1] && int'(cell_list[1]) == Discard)) begin
      cover_walk_only_cell_joined++;
    end
    if (ref_busy[0] && ref_busy[1]) cover_flush_overlap++;
    for (int p = 0; p < NumPorts; p++) begin
      if (flush_start[p] && ref_busy[p]) cover_flush_ignored++;
    end
    if (pool.size() == 0) cover_full_pool++;

    // Reader start
    if (start) begin
      cell_c item;
      if (lists[int'(start_queue)].size() != 0) begin
        item             = lists[int'(start_queue)].pop_front();
        item.start_cycle = cycle;
        reading.push_back(item);
        cells_started++;
      end
    end

    previous_started_list = started_list;

    // Relink of a whole queue, then the appends in port order
    if (relink_now) begin
      while (lists[relink_queue_now].size() != 0) begin
        cell_c item;
        item            = lists[relink_queue_now].pop_front();
        item.join_cycle = cycle;
        discard.push_back(item);
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (cell_valid[p]) begin
        appending[p].join_cycle = cycle;
        if (appending[p].list == Discard) discard.push_back(appending[p]);
        else lists[appending[p].list].push_back(appending[p]);
        appending[p] = null;
      end
    end

    // Cells whose last unit was written in this cycle append in the next
    for (int p = 0; p < NumPorts; p++) begin
      if (port_cells[p].size() != 0 && port_cells[p][0].written == port_cells[p][0].metas.size()) begin
        appending[p] = port_cells[p].pop_front();
      end
    end

    // Flush sequencer: busy from the cycle after the command, one relink a cycle from the cycle
    // after that with port 0 served first, and busy low after the last relink
    executed       = relink_now;
    executed_queue = relink_queue_now;
    relink_now     = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (ref_busy[p] && ref_next_prio[p] < NumPrios && !relink_now) begin
        relink_now       = 1'b1;
        relink_queue_now = p * NumPrios + ref_next_prio[p];
        ref_next_prio[p]++;
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (executed && executed_queue == p * NumPrios + NumPrios - 1) begin
        ref_busy[p] = 1'b0;
      end else if (flush_start[p] && !ref_busy[p]) begin
        ref_busy[p]      = 1'b1;
        ref_next_prio[p] = 0;
      end
    end
  endtask

  // Every cycle: drive on the falling edge, then check and update on the rising edge. The
  // script below waits on cycle_done and sets up the next cycle from there.
  event cycle_done;

  always begin
    @(negedge clk);
    drive_inputs();
    @(posedge clk);
    if (rst_n) begin
      check_outputs();
      update_reference();
    end
    cycle++;
    ->cycle_done;
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(cycle_done);
  endtask

  function automatic void reference_reset();
    for (int l = 0; l < NumLists; l++) lists[l].delete();
    discard.delete();
    reading.delete();
    for (int p = 0; p < NumPorts; p++) begin
      port_cells[p].delete();
      appending[p]     = null;
      ref_busy[p]      = 1'b0;
      ref_next_prio[p] = 0;
    end
    relink_now = 1'b0;
    previous_started_list = -1;
    start_schedule.delete();
    flush_schedule.delete();
    pool_reset();
  endfunction

  // Reset changes on the falling edge, clear of the rising edge that the design samples
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) step();
    reference_reset();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic void quiet();
    auto_cells = 1'b0;
    auto_start = 1'b0;
    auto_flush = 1'b0;
    write_rate = 100;
    read_rate  = 100;
  endfunction

  function automatic bit idle();
    for (int l = 0; l < NumLists; l++) begin
      if (lists[l].size() != 0) return 1'b0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (port_cells[p].size() != 0 || appending[p] != null || ref_busy[p]) return 1'b0;
    end
    return discard.size() == 0 && reading.size() == 0 && !relink_now;
  endfunction

  // Read and walk everything out, then every unit must be back in the pool
  task automatic drain();
    int waited;
    quiet();
    auto_start = 1'b1;
    start_rate = 100;
    waited     = 0;
    while (!idle() && waited < DrainCycles) begin
      step();
      waited++;
    end
    if (!idle()) fail("lists did not drain");
    run(4);
    expect_int("units back in the pool", pool.size(), Units);
    expect_int("queues ready", int'(queue_if.ready), 0);
    expect_int("discard busy after drain", int'(flush_if.discard_busy), 0);
    expect_int("flush busy after drain", int'(flush_if.busy), 0);
  endtask

  task automatic begin_test(string name);
    test_name   = name;
    test_errors = 0;
    quiet();
  endtask

  task automatic end_test();
    drain();
    if (test_errors == 0) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", test_name, test_errors);
    end
  endtask

  // Fill a queue with cells of the given lengths from port 0 and wait until they are listed
  task automatic fill_queue(int list, int lengths[$]);
    foreach (lengths[k]) queue_cell(k % 2, list, lengths[k], 0);
    while (port_cells[0].size() != 0 || port_cells[1].size() != 0 || appending[0] != null ||
           appending[1] != null) begin
      step();
    end
  endtask

  // Directed cases of the events that meet on one list

  // Design review row TM2: both ports append in the cycle the queue's only cell is started
  task automatic test_only_cell_started(int queue, int length, bit port0, bit port1);
    int at;
    begin_test($sformatf(
               "only cell of queue %0d (%0d units) started with appends %0d%0d",
               queue,
               length,
               port0,
               port1
               ));
    fill_queue(queue, '{length});
    at = cycle + 4;
    if (port0) queue_cell(0, queue, 1, at);
    if (port1) queue_cell(1, queue, 2, at);
    start_schedule[at] = queue;
    run(8);
    expect_int("cells after the start", lists[queue].size(), int'(port0) + int'(port1));
    if (port0) start_schedule[cycle+1] = queue;
    if (port1) start_schedule[cycle+2] = queue;
    run(4);
    end_test();
  endtask

  task automatic test_head_started_with_appends();
    int at;
    begin_test("head of a queue of three started with both appends");
    fill_queue(5, '{2, 1, 3});
    at = cycle + 5;
    queue_cell(0, 5, 3, at);
    queue_cell(1, 5, 1, at);
    start_schedule[at]   = 5;
    start_schedule[at+1] = 5;
    run(10);
    expect_int("cells after two starts", lists[5].size(), 3);
    end_test();
  endtask

  task automatic test_both_append_empty_queue();
    int at;
    begin_test("both ports append to an empty queue");
    at = cycle + 3;
    queue_cell(0, 9, 1, at);
    queue_cell(1, 9, 1, at);
    queue_cell(0, 9, 2, at + 3);
    queue_cell(1, 9, 2, at + 3);
    run(9);
    expect_int("cells after two double appends", lists[9].size(), 4);
    end_test();
  endtask

  // Relink of queue {port, prio} lands on the third cycle after the command of an idle flush
  task automatic test_relink_with_appends(int port, int prio, int cells_before);
    int queue;
    int lengths[$];
    int relink_cycle;
    queue = port * NumPrios + prio;
    begin_test($sformatf(
               "relink of queue %0d holding %0d cells with both appends", queue, cells_before));
    for (int k = 0; k < cells_before; k++) lengths.push_back(k + 1);
    fill_queue(queue, lengths);
    relink_cycle = cycle + 4 + prio;
    flush_schedule[relink_cycle-2-prio] = 1 << port;
    queue_cell(0, queue, 2, relink_cycle);
    queue_cell(1, queue, 1, relink_cycle);
    run(prio + 6);
    expect_int("cells kept by the relinked queue", lists[queue].size(), 2);
    end_test();
  endtask

  // The read side never starts a queue in its own relink cycle. We start its head in the cycle
  // before and another port's queue in the relink cycle.
  task automatic test_relink_with_start(int port, int prio, int cells_before, bit appends);
    int queue;
    int other_queue;
    int lengths[$];
    int relink_cycle;
    queue = port * NumPrios + prio;
    other_queue = (1 - port) * NumPrios + prio;
    begin_test($sformatf(
               "relink of queue %0d holding %0d cells after a start%s",
               queue,
               cells_before,
               appends ? " and with appends" : ""
               ));
    for (int k = 0; k < cells_before; k++) lengths.push_back(3 - k % 3);
    fill_queue(queue, lengths);
    fill_queue(other_queue, '{2});
    relink_cycle = cycle + 4 + prio;
    flush_schedule[relink_cycle-2-prio] = 1 << port;
    start_schedule[relink_cycle-1] = queue;
    start_schedule[relink_cycle] = other_queue;
    if (appends) begin
      queue_cell(0, queue, 1, relink_cycle);
      queue_cell(1, queue, 2, relink_cycle);
    end
    run(prio + 6);
    expect_int("cells kept by the relinked queue", lists[queue].size(), appends ? 2 : 0);
    expect_int("cells left in the other port's queue", lists[other_queue].size(), 0);
    end_test();
  endtask

  // Relinked cells first, then port 0's cut cell, then port 1's, with the walker busy or idle
  task automatic test_relink_with_cuts(bit walker_busy);
    int relink_cycle;
    begin_test(
        $sformatf(
        "cut cells and a relink join the discard list, walker %s", walker_busy ? "busy" : "idle"));
    fill_queue(3, '{1, 4, 2});
    relink_cycle = cycle + 20;
    if (walker_busy) begin
      queue_cell(0, Discard, 12, relink_cycle - 4);
      queue_cell(1, Discard, 2, relink_cycle - 1);
    end
    flush_schedule[relink_cycle-5] = 1;
    queue_cell(0, Discard, 2, relink_cycle);
    queue_cell(1, Discard, 1, relink_cycle);
    run(25);
    end_test();
  endtask

  // The walker starts the only discard cell while a relink and both cut cells join
  task automatic test_walker_only_cell(bit relink, bit port0, bit port1);
    int join_cycle;
    begin_test($sformatf(
               "walker starts the only discard cell as cells join (%0d%0d%0d)", relink, port0, port1
               ));
    if (relink) fill_queue(8, '{2, 1});
    join_cycle = cycle + 6;
    queue_cell(0, Discard, 1, join_cycle - 1);
    if (relink) flush_schedule[join_cycle-2] = 2;
    if (port0) queue_cell(0, Discard, 1, join_cycle);
    if (port1) queue_cell(1, Discard, 3, join_cycle);
    run(12);
    end_test();
  endtask

  task automatic test_two_flushes();
    begin_test("flushes of both ports overlap");
    for (int q = 0; q < NumQueues; q++) begin
      fill_queue(q, '{1, 2});
    end
    flush_schedule[cycle+2] = 1;
    flush_schedule[cycle+4] = 2;
    flush_schedule[cycle+6] = 3;
    auto_cells = 1'b1;
    cut_rate = 10;
    long_rate = 0;
    run(30);
    end_test();
  endtask

  task automatic test_random(string name, int cycles, int unit_write_rate, int unit_read_rate);
    begin_test(name);
    auto_cells = 1'b1;
    auto_start = 1'b1;
    auto_flush = 1'b1;
    cut_rate   = 10;
    long_rate  = 3;
    write_rate = unit_write_rate;
    read_rate  = unit_read_rate;
    for (int k = 0; k < cycles; k++) begin
      if (k % 2000 == 0) begin
        hot_queue[0] = $urandom_range(0, NumQueues - 1);
        hot_queue[1] = $urandom_range(0, NumQueues - 1);
        start_rate   = $urandom_range(30, 100);
      end
      step();
    end
    end_test();
  endtask

  task automatic test_reset_in_traffic();
    begin_test("reset in mid-traffic");
    auto_cells = 1'b1;
    auto_start = 1'b1;
    auto_flush = 1'b1;
    write_rate = 90;
    read_rate  = 80;
    start_rate = 60;
    flush_rate = 50;
    run(3000);
    apply_reset(3);
    run(3000);
    end_test();
  endtask

  function automatic void expect_covered(string what, int count);
    checks++;
    $display("  %s: %0d", what, count);
    if (count == 0) begin
      fail($sformatf("event not covered: %s", what));
    end
  endfunction

  initial begin
    cycle        = 0;
    next_id      = 0;
    checks       = 0;
    errors       = 0;
    tests_passed = 0;
    tests_failed = 0;
    cut_rate     = 10;
    long_rate    = 3;
    flush_rate   = 8;
    start_rate   = 60;
    hot_queue    = '{0, 1};
    test_name    = "reset";
    quiet();
    reference_reset();
    rst_n = 1'b0;
    apply_reset(4);

    test_only_cell_started(3, 1, 1'b1, 1'b1);
    test_only_cell_started(3, 3, 1'b1, 1'b1);
    test_only_cell_started(12, 1, 1'b0, 1'b1);
    test_only_cell_started(12, 2, 1'b1, 1'b0);
    test_head_started_with_appends();
    test_both_append_empty_queue();
    test_relink_with_appends(0, 2, 3);
    test_relink_with_appends(1, 0, 0);
    test_relink_with_start(1, 5, 3, 1'b0);
    test_relink_with_start(0, 7, 1, 1'b1);
    test_relink_with_start(0, 0, 4, 1'b1);
    test_relink_with_cuts(1'b0);
    test_relink_with_cuts(1'b1);
    test_walker_only_cell(1'b1, 1'b1, 1'b1);
    test_walker_only_cell(1'b0, 1'b1, 1'b0);
    test_walker_only_cell(1'b1, 1'b0, 1'b0);
    test_two_flushes();
    test_random("random traffic at full rate", RandomCycles / 2, 100, 100);
    test_random("random traffic with gaps and a full buffer", RandomCycles / 2, 90, 45);
    test_reset_in_traffic();

    begin_test("event coverage");
    $display("Event coverage:");
    expect_covered("only cell started with one append", cover_only_start_one_append);
    expect_covered("only cell started with two appends", cover_only_start_two_appends);
    expect_covered("head of several started with appends", cover_start_with_appends);
    expect_covered("both ports append to one list", cover_both_append_one_list);
    expect_covered("relink with appends to the queue", cover_relink_with_appends);
    expect_covered("relink in the cycle after a start of its head", cover_relink_after_start);
    expect_covered("relink in the cycle of a start of another queue",
                   cover_relink_with_other_start);
    expect_covered("relink with a cut cell", cover_relink_with_cuts);
    expect_covered("relink with both cut cells", cover_relink_with_both_cuts);
    expect_covered("walker starts the only discard cell as cells join",
                   cover_walk_only_cell_joined);
    expect_covered("flushes of both ports overlap", cover_flush_overlap);
    expect_covered("flush command during a flush", cover_flush_ignored);
    expect_covered("cycles with every unit in use", cover_full_pool);
    end_test();
    $display("%0d cells started, %0d cells walked, %0d units read, %0d checks", cells_started,
             cells_walked, units_read, checks);

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (errors != 0) begin
      $fatal(1, "kor_tm_qmgr_tb failed with %0d errors", errors);
    end
    $finish;
  end

endmodule
