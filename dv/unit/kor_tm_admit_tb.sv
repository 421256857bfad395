// Unit testbench of kor_tm_admit against a reference of the accounting rules

module kor_tm_admit_tb;

  import kor_tm_pkg::*;

  localparam int NumFrees = 2;
  localparam int FreeRead = 0;
  localparam int FreeWalk = 1;
  localparam int Units = BufferUnits;
  localparam int CellSlots = 8;
  localparam int ReportLimit = 20;
  localparam int WatchdogCycles = 200000;

  logic clk;
  logic rst_n;

  kor_tm_cfg_if cfg_if ();
  kor_tm_admit_if admit0_if ();
  kor_tm_admit_if admit1_if ();
  kor_tm_free_if free_read_if ();
  kor_tm_free_if free_walk_if ();
  kor_tm_acct_if acct_if ();

  kor_tm_admit u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg_if),
      .admit0   (admit0_if),
      .admit1   (admit1_if),
      .free_read(free_read_if),
      .free_walk(free_walk_if),
      .acct     (acct_if)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Configuration as driven
  bit cfg_lossless[NumPgs];
  int cfg_pg_alpha[NumPgs];
  int cfg_pg_min[NumPgs];
  int cfg_pg_headroom[NumPgs];
  int cfg_pg_hyst[NumPgs];
  int cfg_q_alpha[NumQueues];
  int cfg_q_min[NumQueues];
  int cfg_pool;
  int cfg_reserve;

  // Events of the current cycle
  bit drv_request[NumPorts];
  bit drv_dest[NumPorts];
  int drv_prio[NumPorts];
  bit drv_charge[NumPorts];
  owner_t drv_charge_owner[NumPorts];
  bit drv_free[NumFrees];
  owner_t drv_free_owner[NumFrees];

  // Reference state, as the unit's registers should hold it in the current cycle
  int ref_min[NumPgs];
  int ref_shared[NumPgs];
  int ref_headroom[NumPgs];
  int ref_queue[NumQueues];
  bit ref_xoff[NumPgs];
  int ref_size;
  bit ref_valid[NumPorts];
  bit ref_admit[NumPorts];

  // Units held, with their owners
  owner_t held[Units];
  int held_count;

  // Results
  int errors;
  int cycles;
  int verdicts;
  int refusals;
  int charges;
  int frees;
  int headroom_charges;
  int xoff_rises;
  int xon_falls;
  int held_back;
  int pool_overshoots;
  int queue_meetings;
  int min_refills;
  int min_spills;

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "kor_tm_admit_tb: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic owner_t make_owner(int source, int dest, int prio);
    owner_t owner;
    owner.source = 1'(source);
    owner.dest   = 1'(dest);
    owner.prio   = prio_t'(prio);
    return owner;
  endfunction

  function automatic int pg_index(owner_t owner);
    return 8 * int'(owner.source) + int'(owner.prio);
  endfunction

  function automatic int queue_index(owner_t owner);
    return 8 * int'(owner.dest) + int'(owner.prio);
  endfunction

  function automatic int at_least_zero(int value);
    return (value < 0) ? 0 : value;
  endfunction

  // Reference rules
  function automatic int shared_total();
    int total = 0;
    for (int g = 0; g < NumPgs; g++) total += ref_shared[g];
    return total;
  endfunction

  function automatic int headroom_total();
    int total = 0;
    for (int g = 0; g < NumPgs; g++) total += ref_headroom[g];
    return total;
  endfunction

  function automatic int size_from_cfg();
    int size = Units - cfg_pool - cfg_reserve;
    for (int g = 0; g < NumPgs; g++) size -= cfg_pg_min[g];
    return at_least_zero(size);
  endfunction

  function automatic int free_shared();
    return at_least_zero(ref_size - shared_total());
  endfunction

  function automatic int threshold(int alpha);
    if (alpha >= 4) return free_shared() * (1 << (alpha - 4));
    return free_shared() / (1 << (4 - alpha));
  endfunction

  function automatic bit ref_allowed(int g);
    if (!cfg_lossless[g] || !ref_xoff[g] || ref_min[g] < cfg_pg_min[g]) return 1'b1;
    return ref_headroom[g] < cfg_pg_headroom[g] && headroom_total() < cfg_pool;
  endfunction

  function automatic bit ref_verdict(int port, int dest, int prio);
    int g = 8 * port + prio;
    int q = 8 * dest + prio;
    if (cfg_lossless[g]) return 1'b1;
    if (shared_total() >= ref_size) return 1'b0;
    if (ref_min[g] < cfg_pg_min[g]) return 1'b1;
    return ref_shared[g] < threshold(
        cfg_pg_alpha[g]
    ) && at_least_zero(
        ref_queue[q] - cfg_q_min[q]
    ) < threshold(
        cfg_q_alpha[q]
    );
  endfunction

  function automatic bit ref_xoff_next(int g);
    if (!cfg_lossless[g]) return 1'b0;
    if (ref_xoff[g]) begin
      return
          !(ref_headroom[g] == 0 && ref_shared[g] + cfg_pg_hyst[g] <= threshold(cfg_pg_alpha[g]));
    end
    return ref_shared[g] >= threshold(cfg_pg_alpha[g]) && ref_shared[g] > 0;
  endfunction

  task automatic ref_free(owner_t owner, output bit from_min);
    int g = pg_index(owner);
    from_min = 1'b0;
    if (ref_min[g] + ref_shared[g] + ref_headroom[g] == 0) begin
      mismatch($sformatf("testbench freed a unit of PG %0d, which holds none", g));
    end else if (ref_headroom[g] > 0) begin
      ref_headroom[g]--;
    end else if (ref_shared[g] > 0) begin
      ref_shared[g]--;
    end else begin
      ref_min[g]--;
      from_min = 1'b1;
    end
    ref_queue[queue_index(owner)]--;
  endtask

  task automatic ref_charge(owner_t owner, bit paused);
    int g = pg_index(owner);
    if (ref_min[g] < cfg_pg_min[g]) begin
      ref_min[g]++;
    end else if (cfg_lossless[g] && paused) begin
      ref_headroom[g]++;
      headroom_charges++;
    end else begin
      ref_shared[g]++;
    end
    ref_queue[queue_index(owner)]++;
  endtask

  // One clock edge of the reference: verdicts and XOFF from the counts of this cycle, then
  // the frees and charges in their order
  task automatic ref_step();
    bit paused[NumPgs];
    bit xoff_next[NumPgs];
    int min_frees[NumPgs];
    for (int p = 0; p < NumPorts; p++) begin
      ref_admit[p] = drv_request[p] && ref_verdict(p, int'(drv_dest[p]), drv_prio[p]);
      ref_valid[p] = drv_request[p];
    end
    for (int g = 0; g < NumPgs; g++) begin
      paused[g] = ref_xoff[g];
      xoff_next[g] = ref_xoff_next(g);
      min_frees[g] = 0;
    end
    for (int f = 0; f < NumFrees; f++) begin
      if (drv_free[f]) begin
        bit from_min;
        ref_free(drv_free_owner[f], from_min);
        min_frees[pg_index(drv_free_owner[f])] += int'(from_min);
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (drv_charge[p]) begin
        int g = pg_index(drv_charge_owner[p]);
        int min_before = ref_min[g];
        ref_charge(drv_charge_owner[p], paused[g]);
        if (min_frees[g] == 2 && ref_min[g] > min_before) min_refills++;
        if (min_frees[g] == 2 && ref_min[g] == min_before) min_spills++;
      end
    end
    for (int g = 0; g < NumPgs; g++) begin
      if (xoff_next[g] && !ref_xoff[g]) xoff_rises++;
      if (!xoff_next[g] && ref_xoff[g] && cfg_lossless[g]) xon_falls++;
      ref_xoff[g] = xoff_next[g];
    end
    ref_size = size_from_cfg();
  endtask

  task automatic ref_reset();
    for (int g = 0; g < NumPgs; g++) begin
      ref_min[g] = 0;
      ref_shared[g] = 0;
      ref_headroom[g] = 0;
      ref_xoff[g] = 1'b0;
    end
    for (int q = 0; q < NumQueues; q++) ref_queue[q] = 0;
    for (int p = 0; p < NumPorts; p++) begin
      ref_valid[p] = 1'b0;
      ref_admit[p] = 1'b0;
    end
    ref_size   = size_from_cfg();
    held_count = 0;
  endtask

  function automatic void mismatch(string message);
    errors++;
    if (errors <= ReportLimit) $error("cycle %0d: %s", cycles, message);
  endfunction

  function automatic void expect_equal(string name, int seen, int expected);
    if (seen != expected) mismatch($sformatf("%s is %0d, expected %0d", name, seen, expected));
  endfunction

  // Every output against the reference
  task automatic check_outputs();
    logic [NumPrios-1:0] allowed[NumPorts];
    bit decision_valid[NumPorts];
    bit decision_admit[NumPorts];
    allowed[0] = admit0_if.unit_allowed;
    allowed[1] = admit1_if.unit_allowed;
    decision_valid[0] = admit0_if.decision_valid;
    decision_valid[1] = admit1_if.decision_valid;
    decision_admit[0] = admit0_if.decision_admit;
    decision_admit[1] = admit1_if.decision_admit;
    for (int g = 0; g < NumPgs; g++) begin
      expect_equal($sformatf("pg_used[%0d]", g), int'(acct_if.pg_used[g]),
                   ref_min[g] + ref_shared[g] + ref_headroom[g]);
      expect_equal($sformatf("pg_headroom[%0d]", g), int'(acct_if.pg_headroom[g]), ref_headroom[g]);
      expect_equal($sformatf("minimum part of PG %0d", g), int'(u_dut.pg_min_used[g]), ref_min[g]);
      expect_equal($sformatf("shared part of PG %0d", g), int'(u_dut.pg_shared[g]), ref_shared[g]);
      expect_equal($sformatf("xoff[%0d]", g), int'(acct_if.xoff[g]),
                   int'(ref_xoff[g] && cfg_lossless[g]));
      expect_equal($sformatf("unit_allowed[%0d]", g), int'(allowed[g/8][g%8]), int'(ref_allowed(g
                   )));
    end
    for (int q = 0; q < NumQueues; q++) begin
      expect_equal($sformatf("queue_used[%0d]", q), int'(acct_if.queue_used[q]), ref_queue[q]);
    end
    expect_equal("shared_used", int'(acct_if.shared_used), shared_total());
    expect_equal("headroom_used", int'(acct_if.headroom_used), headroom_total());
    expect_equal("shared_size", int'(acct_if.shared_size), ref_size);
    for (int p = 0; p < NumPorts; p++) begin
      expect_equal($sformatf("decision_valid %0d", p), int'(decision_valid[p]), int'(ref_valid[p]));
      if (ref_valid[p]) begin
        verdicts++;
        if (!ref_admit[p]) refusals++;
        expect_equal($sformatf("decision_admit %0d", p), int'(decision_admit[p]),
                     int'(ref_admit[p]));
      end
    end
    if (headroom_total() > cfg_pool) pool_overshoots++;
  endtask

  task automatic drive_inputs();
    for (int g = 0; g < NumPgs; g++) begin
      cfg_if.pg[g].lossless = cfg_lossless[g];
      cfg_if.pg[g].alpha = alpha_t'(cfg_pg_alpha[g]);
      cfg_if.pg[g].min = unit_count_t'(cfg_pg_min[g]);
      cfg_if.pg[g].headroom = unit_count_t'(cfg_pg_headroom[g]);
      cfg_if.pg[g].hysteresis = unit_count_t'(cfg_pg_hyst[g]);
    end
    for (int q = 0; q < NumQueues; q++) begin
      cfg_if.queue[q].strict = 1'b0;
      cfg_if.queue[q].alpha = alpha_t'(cfg_q_alpha[q]);
      cfg_if.queue[q].weight = 8'd1;
      cfg_if.queue[q].min = unit_count_t'(cfg_q_min[q]);
    end
    cfg_if.port_enable = '1;
    cfg_if.max_length = cell_length_t'(DefaultMaxLength);
    cfg_if.headroom_pool = unit_count_t'(cfg_pool);
    cfg_if.reserve = unit_count_t'(cfg_reserve);

    admit0_if.request = drv_request[0];
    admit0_if.request_dest = drv_dest[0];
    admit0_if.request_prio = prio_t'(drv_prio[0]);
    admit0_if.charge = drv_charge[0];
    admit0_if.charge_owner = drv_charge_owner[0];
    admit1_if.request = drv_request[1];
    admit1_if.request_dest = drv_dest[1];
    admit1_if.request_prio = prio_t'(drv_prio[1]);
    admit1_if.charge = drv_charge[1];
    admit1_if.charge_owner = drv_charge_owner[1];
    free_read_if.valid = drv_free[FreeRead];
    free_read_if.unit = '0;
    free_read_if.owner = drv_free_owner[FreeRead];
    free_walk_if.valid = drv_free[FreeWalk];
    free_walk_if.unit = '0;
    free_walk_if.owner = drv_free_owner[FreeWalk];
  endtask

  task automatic clear_events();
    for (int p = 0; p < NumPorts; p++) begin
      drv_request[p] = 1'b0;
      drv_dest[p] = 1'b0;
      drv_prio[p] = 0;
      drv_charge[p] = 1'b0;
      drv_charge_owner[p] = '0;
    end
    for (int f = 0; f < NumFrees; f++) begin
      drv_free[f] = 1'b0;
      drv_free_owner[f] = '0;
    end
  endtask

  // One cycle: inputs are applied after the falling edge and outputs checked before the rising
  // edge, while the reference takes the same step
  task automatic cycle();
    drive_inputs();
    #1;
    if (rst_n) begin
      check_outputs();
      for (int p = 0; p < NumPorts; p++) begin
        if (drv_charge[p]) begin
          if (!ref_allowed(pg_index(drv_charge_owner[p]))) begin
            mismatch($sformatf("testbench charged port %0d while not allowed", p));
          end
          held[held_count] = drv_charge_owner[p];
          held_count++;
          charges++;
        end
      end
      for (int f = 0; f < NumFrees; f++) frees += int'(drv_free[f]);
      if (drv_free[0] && drv_free[1] && drv_charge[0] && drv_charge[1] && queue_index(
              drv_free_owner[0]
          ) == queue_index(
              drv_free_owner[1]
          ) && queue_index(
              drv_charge_owner[0]
          ) == queue_index(
              drv_free_owner[0]
          ) && queue_index(
              drv_charge_owner[1]
          ) == queue_index(
              drv_free_owner[0]
          )) begin
        queue_meetings++;
      end
      ref_step();
    end else begin
      ref_reset();
    end
    @(negedge clk);
    cycles++;
    clear_events();
  endtask

  task automatic idle(int count);
    repeat (count) cycle();
  endtask

  task automatic reset_dut(int length);
    rst_n = 1'b0;
    idle(length);
    rst_n = 1'b1;
  endtask

  // Held units
  function automatic int find_held(owner_t owner);
    for (int k = 0; k < held_count; k++) begin
      if (held[k] == owner) return k;
    end
    return -1;
  endfunction

  function automatic owner_t take_held(int index);
    owner_t owner = held[index];
    held_count--;
    held[index] = held[held_count];
    return owner;
  endfunction

  function automatic void set_free(int f, owner_t owner);
    int index = find_held(owner);
    if (index < 0) begin
      mismatch(
          $sformatf(
          "testbench has no unit of PG %0d queue %0d to free", pg_index(owner), queue_index(owner)
          ));
      return;
    end
    drv_free[f] = 1'b1;
    drv_free_owner[f] = take_held(index);
  endfunction

  function automatic void set_charge(owner_t owner);
    drv_charge[owner.source] = 1'b1;
    drv_charge_owner[owner.source] = owner;
  endfunction

  task automatic charge_units(owner_t owner, int count);
    repeat (count) begin
      set_charge(owner);
      cycle();
    end
  endtask

  task automatic free_units(owner_t owner, int count);
    repeat (count) begin
      set_free(FreeRead, owner);
      cycle();
    end
  endtask

  // A request in one cycle, and its verdict as the port sees it in the next
  task automatic ask(int port, int dest, int prio, output bit admitted);
    drv_request[port] = 1'b1;
    drv_dest[port] = 1'(dest);
    drv_prio[port] = prio;
    cycle();
    admitted = (port == 0) ? admit0_if.decision_admit : admit1_if.decision_admit;
  endtask

  function automatic void expect_true(bit condition, string message);
    if (!condition) mismatch(message);
  endfunction

  // Reset values of the registers
  function automatic void cfg_defaults();
    for (int g = 0; g < NumPgs; g++) begin
      cfg_lossless[g] = 1'b0;
      cfg_pg_alpha[g] = 4;
      cfg_pg_min[g] = 8;
      cfg_pg_headroom[g] = 112;
      cfg_pg_hyst[g] = 8;
    end
    for (int q = 0; q < NumQueues; q++) begin
      cfg_q_alpha[q] = 4;
      cfg_q_min[q]   = 0;
    end
    cfg_pool = 224;
    cfg_reserve = 144;
  endfunction

  // Reserve that leaves a shared pool of the given size
  function automatic void set_shared_size(int size);
    int mins = 0;
    for (int g = 0; g < NumPgs; g++) mins += cfg_pg_min[g];
    cfg_reserve = Units - mins - cfg_pool - size;
  endfunction

  // Directed cases
  task automatic test_first_cycle();
    bit admitted;
    cfg_defaults();
    reset_dut(2);
    ask(0, 1, 3, admitted);
    expect_true(admitted, "lossy cell in the first cycle after reset refused");
    expect_equal("shared_size after reset", int'(acct_if.shared_size), 528);
    idle(2);
  endtask

  task automatic test_no_shared();
    bit admitted;
    cfg_defaults();
    cfg_reserve = 900;
    cfg_lossless[4] = 1'b1;
    reset_dut(3);
    expect_equal("set-aside past the buffer: shared_size", int'(acct_if.shared_size), 0);
    ask(0, 0, 3, admitted);
    expect_true(!admitted, "lossy cell admitted with no shared pool");
    ask(0, 1, 4, admitted);
    expect_true(admitted, "lossless cell refused with no shared pool");
    charge_units(make_owner(0, 1, 4), 10);
    idle(3);
    expect_true(acct_if.xoff[4], "lossless PG past its minimum not paused with no shared pool");
    idle(2);
  endtask

  task automatic test_tm3();
    owner_t big = make_owner(0, 0, 0);
    bit admitted;
    int refused;
    cfg_defaults();
    for (int g = 0; g < NumPgs; g++) cfg_pg_min[g] = 4;
    cfg_pool = 0;
    set_shared_size(16);
    reset_dut(3);

    // Shared pool nearly used, minimums still open
    charge_units(big, 4 + 10);
    idle(2);
    expect_equal("TM3 shared_used", int'(acct_if.shared_used), 10);
    ask(0, 1, 1, admitted);
    expect_true(admitted, "TM3: cell under its minimum refused while the pool has room");
    ask(0, 0, 0, admitted);
    expect_true(!admitted, "TM3: cell past its PG threshold admitted");

    // A pool used exactly to its size is closed to the minimum rule
    charge_units(big, 6);
    idle(1);
    expect_equal("TM3 full shared_used", int'(acct_if.shared_used), 16);
    ask(0, 1, 3, admitted);
    expect_true(!admitted, "TM3: minimum rule admitted a cell into a full pool");

    // A cell stored whole overdraws the pool
    charge_units(big, 2);
    idle(2);
    expect_equal("TM3 overdrawn shared_used", int'(acct_if.shared_used), 18);

    // Twelve maximum cells under their minimums, all refused
    refused = 0;
    for (int k = 0; k < 12; k++) begin
      drv_request[1] = 1'b1;
      drv_dest[1] = 1'b1;
      drv_prio[1] = k % 8;
      ask(0, k % 2, 1 + k % 7, admitted);
      if (!admitted && !admit1_if.decision_admit) refused++;
    end
    expect_equal("TM3 cells refused of 12 pairs", refused, 12);

    // Lossless cells still enter
    cfg_lossless[9] = 1'b1;
    ask(1, 0, 1, admitted);
    expect_true(admitted, "TM3: lossless cell refused");
    cfg_lossless[9] = 1'b0;

    // Back under the pool size, the minimum admits again and the overdraw closes it
    free_units(big, 3);
    idle(1);
    ask(0, 0, 2, admitted);
    expect_true(admitted, "TM3: cell under its minimum refused with the pool open");
    charge_units(make_owner(0, 0, 2), 6);
    idle(2);
    ask(0, 0, 3, admitted);
    expect_true(!admitted, "TM3: minimum rule admitted a cell into an overdrawn pool");
    idle(2);
  endtask

  task automatic test_tm7();
    owner_t paused = make_owner(0, 1, 2);
    owner_t other = make_owner(1, 0, 1);
    int count;
    int min_part;
    int prev_shared;
    int prev_limit;
    cfg_defaults();
    for (int g = 0; g < NumPgs; g++) begin
      cfg_pg_min[g]   = 0;
      cfg_pg_alpha[g] = 7;
    end
    cfg_lossless[2] = 1'b1;
    cfg_pg_alpha[2] = 4;
    cfg_pg_min[2] = 4;
    cfg_pg_headroom[2] = 20;
    cfg_pg_hyst[2] = 4;
    cfg_pool = 100;
    set_shared_size(64);
    reset_dut(3);
    min_part = 4;

    // Another PG takes half of the pool, then the lossless PG fills to its threshold
    charge_units(other, 32);
    charge_units(paused, 4);
    count = 0;
    while (!acct_if.xoff[2] && count < 40) begin
      charge_units(paused, 1);
      count++;
    end
    expect_true(acct_if.xoff[2], "TM7: lossless PG never paused");
    expect_true(int'(acct_if.pg_used[2]) - min_part <= 18,
                "TM7: XOFF later than two cycles after the charge that reached the threshold");
    charge_units(paused, 6);
    idle(2);
    expect_equal("TM7 headroom in use", int'(acct_if.pg_headroom[2]), 6);

    // The threshold rises well above, but the headroom holds the pause
    for (int k = 0; k < 16; k++) begin
      set_free(FreeRead, other);
      set_free(FreeWalk, other);
      cycle();
      expect_true(acct_if.xoff[2], "TM7: released while the threshold rose with headroom in use");
    end
    idle(4);
    expect_true(acct_if.xoff[2], "TM7: released with headroom in use");

    // Frees return headroom first, and the pause ends when it is empty
    for (int k = 0; k < 6; k++) begin
      int shared_before = int'(acct_if.pg_used[2]) - int'(acct_if.pg_headroom[2]);
      expect_true(acct_if.xoff[2], "TM7: released before the headroom was returned");
      free_units(paused, 1);
      expect_equal("TM7 headroom after a free", int'(acct_if.pg_headroom[2]), 5 - k);
      expect_equal("TM7 other parts after a free",
                   int'(acct_if.pg_used[2]) - int'(acct_if.pg_headroom[2]), shared_before);
    end
    idle(2);
    expect_true(!acct_if.xoff[2], "TM7: still paused with no headroom and shared use far below");

    // Hysteresis: pause again with the other PG back, return the headroom, and XON waits
    // until shared use is PG_HYST below the threshold
    charge_units(other, 32);
    count = 0;
    while (!acct_if.xoff[2] && count < 40) begin
      charge_units(paused, 1);
      count++;
    end
    charge_units(paused, 3);
    idle(2);
    free_units(paused, int'(acct_if.pg_headroom[2]));
    idle(2);
    expect_equal("TM7 headroom returned", int'(acct_if.pg_headroom[2]), 0);
    // XOFF follows the counts of the cycle before
    prev_shared = int'(acct_if.pg_used[2]) - min_part;
    prev_limit = int'(acct_if.shared_size) - int'(acct_if.shared_used);
    count = 0;
    while (acct_if.xoff[2] && count < 40) begin
      expect_true(prev_shared + 4 > prev_limit, "TM7: still paused although below the hysteresis");
      prev_shared = int'(acct_if.pg_used[2]) - min_part;
      prev_limit  = int'(acct_if.shared_size) - int'(acct_if.shared_used);
      free_units(paused, 1);
      count++;
    end
    expect_true(!acct_if.xoff[2] && prev_shared + 4 <= prev_limit,
                "TM7: released away from the hysteresis point");
    idle(2);
  endtask

  task automatic test_meeting();
    owner_t own0 = make_owner(0, 1, 5);
    owner_t own1 = make_owner(1, 1, 5);
    int used_before;
    int queue_before;
    int shared_before;
    int headroom_before;
    cfg_defaults();
    for (int g = 0; g < NumPgs; g++) cfg_pg_min[g] = 2;
    cfg_lossless[5] = 1'b1;
    cfg_pg_headroom[5] = 10;
    cfg_pg_hyst[5] = 2;
    cfg_pool = 40;
    set_shared_size(16);
    reset_dut(3);

    // PG 5 paused with one headroom unit, PG 13 lossy with its minimum full
    charge_units(own1, 4);
    while (!acct_if.xoff[5]) charge_units(own0, 1);
    charge_units(own0, 1);
    idle(2);
    while (acct_if.pg_headroom[5] > 1) free_units(own0, 1);
    idle(1);
    expect_equal("meeting: headroom before", int'(acct_if.pg_headroom[5]), 1);
    expect_true(acct_if.xoff[5], "meeting: PG 5 not paused");
    used_before = int'(acct_if.pg_used[5]);
    queue_before = int'(acct_if.queue_used[13]);
    shared_before = int'(acct_if.shared_used);
    headroom_before = int'(acct_if.headroom_used);

    // Both frees and both charges on queue 13 in one cycle. The reader's free takes the
    // headroom unit, the walker's a shared one, port 0's charge goes to headroom again and
    // port 1's to the shared pool.
    set_free(FreeRead, own0);
    set_free(FreeWalk, own0);
    set_charge(own0);
    set_charge(own1);
    cycle();
    expect_equal("meeting: queue 13", int'(acct_if.queue_used[13]), queue_before);
    expect_equal("meeting: PG 5 used", int'(acct_if.pg_used[5]), used_before - 1);
    expect_equal("meeting: PG 5 headroom", int'(acct_if.pg_headroom[5]), 1);
    expect_equal("meeting: shared_used", int'(acct_if.shared_used), shared_before);
    expect_equal("meeting: headroom_used", int'(acct_if.headroom_used), headroom_before);

    // Two frees of one PG take its last headroom unit and then a shared one
    set_free(FreeRead, own0);
    set_free(FreeWalk, own0);
    cycle();
    expect_equal("two frees: PG 5 headroom", int'(acct_if.pg_headroom[5]), 0);
    expect_equal("two frees: shared_used", int'(acct_if.shared_used), shared_before - 1);

    // Frees of two PGs on one queue with both charges on the other queues
    set_free(FreeRead, own0);
    set_free(FreeWalk, own1);
    set_charge(make_owner(0, 0, 5));
    set_charge(make_owner(1, 0, 5));
    cycle();
    expect_equal("crossed: queue 13", int'(acct_if.queue_used[13]), queue_before - 4);
    idle(3);
  endtask

  task automatic test_exhaustion();
    owner_t own0 = make_owner(0, 0, 3);
    owner_t own1 = make_owner(1, 1, 3);
    int count;
    cfg_defaults();
    for (int g = 0; g < NumPgs; g++) cfg_pg_min[g] = 0;
    cfg_lossless[3] = 1'b1;
    cfg_pg_headroom[3] = 5;
    cfg_pg_alpha[3] = 3;
    cfg_lossless[11] = 1'b1;
    cfg_pg_headroom[11] = 50;
    cfg_pg_alpha[11] = 3;
    cfg_pool = 8;
    set_shared_size(64);
    reset_dut(3);

    // PG 3 runs into its own limit
    count = 0;
    while (admit0_if.unit_allowed[3] && count < 80) begin
      charge_units(own0, 1);
      count++;
    end
    idle(1);
    expect_true(acct_if.xoff[3], "exhaustion: PG 3 not paused");
    expect_equal("exhaustion: PG 3 headroom at its limit", int'(acct_if.pg_headroom[3]), 5);

    // PG 11 runs into the pool
    count = 0;
    while (admit1_if.unit_allowed[3] && count < 80) begin
      charge_units(own1, 1);
      count++;
    end
    idle(1);
    expect_equal("exhaustion: pool full", int'(acct_if.headroom_used), 8);
    expect_equal("exhaustion: PG 11 headroom", int'(acct_if.pg_headroom[11]), 3);
    expect_true(!admit1_if.unit_allowed[3], "exhaustion: PG 11 allowed with the pool full");

    // One free opens both PGs, and both ports charge the pool on one count
    free_units(own0, 1);
    idle(1);
    expect_true(admit0_if.unit_allowed[3] && admit1_if.unit_allowed[3],
                "exhaustion: a free did not reopen the pool");
    set_charge(own0);
    set_charge(own1);
    cycle();
    expect_equal("exhaustion: pool passed by one", int'(acct_if.headroom_used), 9);
    expect_true(!admit0_if.unit_allowed[3] && !admit1_if.unit_allowed[3],
                "exhaustion: allowed past the pool");

    // A PG made lossy is released at once, a charge in the cycle of the write goes to the
    // shared pool, and the headroom stays until freed
    cfg_lossless[11] = 1'b0;
    set_charge(own1);
    cycle();
    expect_true(!acct_if.xoff[11], "made lossy: XOFF shown");
    expect_true(admit1_if.unit_allowed[3], "made lossy: still held back");
    expect_equal("made lossy: headroom after a charge", int'(acct_if.pg_headroom[11]), 4);
    charge_units(own1, 1);
    expect_equal("made lossy: headroom kept", int'(acct_if.pg_headroom[11]), 4);
    free_units(own1, 1);
    expect_equal("made lossy: headroom freed first", int'(acct_if.pg_headroom[11]), 3);
    cfg_lossless[11] = 1'b1;
    idle(3);

    // A larger minimum lets a PG at its headroom limit charge its minimum again
    expect_true(!admit0_if.unit_allowed[3], "exhaustion: PG 3 allowed at its limit");
    cfg_pg_min[3] = 2;
    cycle();
    expect_true(admit0_if.unit_allowed[3], "larger minimum: PG 3 still held back");
    charge_units(own0, 2);
    expect_equal("larger minimum: PG 3 headroom", int'(acct_if.pg_headroom[3]), 5);
    expect_true(!admit0_if.unit_allowed[3], "larger minimum: PG 3 allowed past its minimum");
    idle(2);
  endtask

  // A minimum part left above a lowered PG_MIN, met by two frees and a charge in one cycle.
  // After the frees the part ends one below, at, one above or far above PG_MIN, and the charge
  // goes back to the minimum only in the first case.
  task automatic test_lowered_min();
    int min_part = 10;
    for (int port = 0; port < NumPorts; port++) begin
      for (int lowered_by = 1; lowered_by <= 4; lowered_by++) begin
        int g = 8 * port + 6 - port;
        int lowered = (lowered_by == 4) ? 0 : min_part - lowered_by;
        bit same_cycle = lowered_by == 2 && port == 1;
        owner_t near = make_owner(port, 0, g % 8);
        owner_t far = make_owner(port, 1, g % 8);
        int used_before;
        int shared_before;
        int shared_step;
        cfg_defaults();
        cfg_pg_min[g] = min_part;
        reset_dut(3);

        // Fill the minimum, then lower it under the units already there
        for (int k = 0; k < min_part; k++) charge_units(k % 2 ? far : near, 1);
        idle(1);
        expect_equal("lowered minimum: shared_used after the fill", int'(acct_if.shared_used), 0);
        expect_equal("lowered minimum: PG used after the fill", int'(acct_if.pg_used[g]), min_part);
        cfg_pg_min[g] = lowered;
        if (!same_cycle) idle(2);

        // Both frees from the minimum and a charge of the same PG, with the other port
        // charging too
        used_before   = int'(acct_if.pg_used[g]);
        shared_before = int'(acct_if.shared_used);
        shared_step   = (min_part - 2 < lowered) ? 0 : 1;
        set_free(FreeRead, near);
        set_free(FreeWalk, far);
        set_charge(lowered_by % 2 ? near : far);
        set_charge(make_owner(1 - port, port, 2));
        cycle();
        expect_equal($sformatf("lowered minimum %0d of %0d: PG used", lowered, min_part),
                     int'(acct_if.pg_used[g]), used_before - 1);
        expect_equal($sformatf("lowered minimum %0d of %0d: shared_used", lowered, min_part),
                     int'(acct_if.shared_used), shared_before + shared_step);

        // Keep freeing two and charging one while the part runs down past PG_MIN
        while (ref_min[g] + ref_shared[g] >= 2) begin
          set_free(FreeRead, find_held(near) >= 0 ? near : far);
          set_free(FreeWalk, find_held(far) >= 0 ? far : near);
          if (ref_min[g] + ref_shared[g] > 3) set_charge(near);
          cycle();
        end
        idle(2);
      end
    end
  endtask

  // Random traffic
  owner_t cell_owner[NumPorts][CellSlots];
  int cell_units[NumPorts][CellSlots];
  int cell_first[NumPorts];
  int cell_count[NumPorts];
  owner_t asked_owner[NumPorts];
  int asked_units[NumPorts];

  function automatic void random_cfg();
    for (int g = 0; g < NumPgs; g++) begin
      cfg_lossless[g] = $urandom_range(99) < 35;
      cfg_pg_alpha[g] = $urandom_range(7);
      cfg_pg_min[g] = $urandom_range(12);
      cfg_pg_headroom[g] = $urandom_range(120, 8);
      cfg_pg_hyst[g] = $urandom_range(12);
    end
    for (int q = 0; q < NumQueues; q++) begin
      cfg_q_alpha[q] = $urandom_range(7);
      cfg_q_min[q]   = $urandom_range(12);
    end
    cfg_pool = $urandom_range(300, 16);
    cfg_reserve = $urandom_range(250);
  endfunction

  function automatic void random_cfg_change();
    int g = $urandom_range(NumPgs - 1);
    case ($urandom_range(
        8
    ))
      0: cfg_lossless[g] = !cfg_lossless[g];
      1: cfg_pg_alpha[g] = $urandom_range(7);
      2: cfg_pg_min[g] = $urandom_range(12);
      3: cfg_pg_headroom[g] = $urandom_range(120, 2);
      4: cfg_pg_hyst[g] = $urandom_range(12);
      5: cfg_q_alpha[g] = $urandom_range(7);
      6: cfg_q_min[g] = $urandom_range(12);
      7: cfg_pool = $urandom_range(300, 8);
      default: cfg_reserve = $urandom_range(250);
    endcase
  endfunction

  function automatic int random_cell_units();
    case ($urandom_range(
        9
    ))
      0: return $urandom_range(72, 20);
      1, 2: return $urandom_range(19, 5);
      default: return $urandom_range(4, 1);
    endcase
  endfunction

  task automatic random_traffic(int count, int free_percent, int walk_percent, int cfg_period,
                                int prio_span);
    for (int c = 0; c < count; c++) begin
      int room = Units - held_count;

      // Cells admitted in the previous cycle join their port
      for (int p = 0; p < NumPorts; p++) begin
        if (ref_valid[p] && ref_admit[p] && cell_count[p] < CellSlots) begin
          int slot = (cell_first[p] + cell_count[p]) % CellSlots;
          cell_owner[p][slot] = asked_owner[p];
          cell_units[p][slot] = asked_units[p];
          cell_count[p]++;
        end
      end

      if (cfg_period > 0 && $urandom_range(cfg_period - 1) == 0) random_cfg_change();

      // Frees of held units
      if (held_count > 0 && $urandom_range(99) < free_percent) begin
        set_free(FreeRead, held[$urandom_range(held_count-1)]);
      end
      if (held_count > 0 && $urandom_range(99) < walk_percent) begin
        set_free(FreeWalk, held[$urandom_range(held_count-1)]);
      end

      // Each port charges the next unit of its oldest cell, as unit_allowed lets it
      for (int p = 0; p < NumPorts; p++) begin
        if (cell_count[p] > 0) begin
          owner_t owner = cell_owner[p][cell_first[p]];
          if (!ref_allowed(pg_index(owner))) begin
            held_back++;
          end else if (room > 0 && $urandom_range(99) < 80) begin
            set_charge(owner);
            room--;
            cell_units[p][cell_first[p]]--;
            if (cell_units[p][cell_first[p]] == 0) begin
              cell_first[p] = (cell_first[p] + 1) % CellSlots;
              cell_count[p]--;
            end
          end
        end
      end

      // New cells. The pipeline mostly honours pause.
      for (int p = 0; p < NumPorts; p++) begin
        if (cell_count[p] < CellSlots - 1 && $urandom_range(99) < 45) begin
          int prio = $urandom_range(prio_span - 1);
          int dest = $urandom_range(1);
          if (!ref_xoff[8*p+prio] || $urandom_range(99) < 10) begin
            drv_request[p] = 1'b1;
            drv_dest[p] = 1'(dest);
            drv_prio[p] = prio;
            asked_owner[p] = make_owner(p, dest, prio);
            asked_units[p] = random_cell_units();
          end
        end
      end

      cycle();
    end
  endtask

  task automatic random_run(int rounds);
    random_cfg();
    reset_dut(3);
    for (int p = 0; p < NumPorts; p++) begin
      cell_first[p] = 0;
      cell_count[p] = 0;
    end
    for (int r = 0; r < rounds; r++) begin
      random_traffic(3000, 15, 10, 200, 8);
      random_traffic(2000, 55, 40, 300, 3);
      random_traffic(2000, 50, 45, 300, 8);
      random_traffic(1500, 95, 90, 0, 8);
    end

    // Reset in mid-traffic, then a first request at once
    random_traffic(2000, 20, 10, 0, 8);
    reset_dut(2);
    for (int p = 0; p < NumPorts; p++) cell_count[p] = 0;
    random_traffic(3000, 40, 30, 200, 8);
  endtask

  initial begin
    bit failed;
    errors = 0;
    cycles = 0;
    rst_n  = 1'b0;
    cfg_defaults();
    clear_events();
    ref_reset();
    @(negedge clk);

    test_first_cycle();
    test_no_shared();
    test_tm3();
    test_tm7();
    test_meeting();
    test_exhaustion();
    test_lowered_min();
    random_run(3);

    // The random run must have reached every rule it is there for
    if (refusals == 0) mismatch("no lossy cell was refused");
    if (xoff_rises == 0) mismatch("no PG reached XOFF");
    if (xon_falls == 0) mismatch("no PG was released");
    if (headroom_charges == 0) mismatch("no unit was charged to headroom");
    if (held_back == 0) mismatch("no unit was held back for headroom");
    if (queue_meetings == 0) mismatch("two frees and two charges never met on one queue");
    if (min_refills == 0) mismatch("no charge refilled a minimum that two frees had left");
    if (min_spills == 0) mismatch("no charge passed a minimum that two frees had left");

    failed = errors != 0;
    $write("kor_tm_admit_tb: %s, %0d cycles, %0d verdicts (%0d refused), ",
           failed ? "FAIL" : "PASS", cycles, verdicts, refusals);
    $write("%0d charges (%0d to headroom), %0d frees, %0d XOFF, %0d XON, ", charges,
           headroom_charges, frees, xoff_rises, xon_falls);
    $write("%0d held back, %0d pool overshoots, %0d queue meetings, ", held_back, pool_overshoots,
           queue_meetings);
    $display("%0d minimum refills, %0d minimum spills, %0d errors", min_refills, min_spills,
             errors);
    if (failed) $fatal(1, "kor_tm_admit_tb failed");
    $finish;
  end

endmodule
