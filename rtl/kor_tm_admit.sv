// Admission and buffer accounting of the traffic manager. Every PG's units are kept in three
// parts (minimum, shared and headroom) beside a count per queue, and each cycle we apply the
// reader's free, the walker's free and the two ports' charges in that order, each step seeing
// the one before. Lossy verdicts and the XOFF state are taken from the registered counts
// against dynamic thresholds of free_shared, and unit_allowed holds back a paused lossless PG
// whose headroom is used up.

module kor_tm_admit (
    input logic                 clk,
    input logic                 rst_n,
          kor_tm_cfg_if.unit    cfg,
          kor_tm_admit_if.admit admit0,
          kor_tm_admit_if.admit admit1,
          kor_tm_free_if.sink   free_read,
          kor_tm_free_if.sink   free_walk,
          kor_tm_acct_if.admit  acct
);

  import kor_tm_pkg::*;

  localparam int unsigned NumFrees = 2;
  localparam int unsigned FreeRead = 0;
  localparam int unsigned FreeWalk = 1;
  localparam int unsigned SizeWidth = UnitCountWidth + 6;
  localparam logic [SizeWidth-1:0] BufferSize = SizeWidth'(BufferUnits);

  typedef logic signed [2:0] step_t;

  function automatic step_t units_of(input logic [1:0] flags);
    return step_t'({1'b0, flags[1] & flags[0], flags[1] ^ flags[0]});
  endfunction

  // One unit in, up to two out: -2 to +1
  function automatic step_t step_of(input logic gain, input logic loss_first,
                                    input logic loss_second);
    return units_of({1'b0, gain}) - units_of({loss_first, loss_second});
  endfunction

  // Interface signals by index
  logic [NumPorts-1:0] request;
  logic [NumPorts-1:0] request_dest;
  prio_t request_prio[NumPorts];
  logic [NumPorts-1:0] charge;
  owner_t charge_owner[NumPorts];
  logic [NumFrees-1:0] free_valid;
  owner_t free_owner[NumFrees];

  assign request[0] = admit0.request;
  assign request[1] = admit1.request;
  assign request_dest[0] = admit0.request_dest;
  assign request_dest[1] = admit1.request_dest;
  assign request_prio[0] = admit0.request_prio;
  assign request_prio[1] = admit1.request_prio;
  assign charge[0] = admit0.charge;
  assign charge[1] = admit1.charge;
  assign charge_owner[0] = admit0.charge_owner;
  assign charge_owner[1] = admit1.charge_owner;
  assign free_valid[FreeRead] = free_read.valid;
  assign free_valid[FreeWalk] = free_walk.valid;
  assign free_owner[FreeRead] = free_read.owner;
  assign free_owner[FreeWalk] = free_walk.owner;

  // Counters
  unit_count_t pg_used[NumPgs];
  unit_count_t pg_min_used[NumPgs];
  unit_count_t pg_shared[NumPgs];
  unit_count_t pg_headroom[NumPgs];
  unit_count_t queue_used[NumQueues];
  unit_count_t shared_used;
  unit_count_t headroom_used;
  unit_count_t shared_size;
  logic [NumPgs-1:0] xoff;

  unit_count_t pg_used_next[NumPgs];
  unit_count_t pg_min_used_next[NumPgs];
  unit_count_t pg_shared_next[NumPgs];
  unit_count_t pg_headroom_next[NumPgs];
  unit_count_t queue_used_next[NumQueues];
  unit_count_t shared_used_next;
  unit_count_t headroom_used_next;
  unit_count_t shared_size_next;
  logic [NumPgs-1:0] xoff_next;

  // Configuration by PG
  logic [NumPgs-1:0] lossless;

  always_comb begin
    for (int g = 0; g < NumPgs; g++) begin
      lossless[g] = cfg.pg[g].lossless;
    end
  end

  // Shared pool size
  logic [SizeWidth-1:0] min_pairs[NumPgs/2];
  logic [SizeWidth-1:0] min_quads[NumPgs/4];
  logic [SizeWidth-1:0] min_octets[NumPgs/8];
  logic [SizeWidth-1:0] pools_total;
  logic [SizeWidth-1:0] set_aside;

  always_comb begin
    for (int k = 0; k < NumPgs / 2; k++) begin
      min_pairs[k] = SizeWidth'(cfg.pg[2*k].min) + SizeWidth'(cfg.pg[2*k+1].min);
    end
    for (int k = 0; k < NumPgs / 4; k++) begin
      min_quads[k] = min_pairs[2*k] + min_pairs[2*k+1];
    end
    for (int k = 0; k < NumPgs / 8; k++) begin
      min_octets[k] = min_quads[2*k] + min_quads[2*k+1];
    end
    pools_total = SizeWidth'(cfg.headroom_pool) + SizeWidth'(cfg.reserve);
    set_aside = min_octets[0] + min_octets[1] + pools_total;
    shared_size_next = (set_aside >= BufferSize) ? '0 : unit_count_t'(BufferSize - set_aside);
  end

  // The size register has no reset and follows the configuration in every cycle, reset
  // included. The register block shows its reset values from the first cycle of reset, so
  // a reset of two cycles or more leaves shared_size right in the first cycle after it.
  always_ff @(posedge clk) begin
    shared_size <= shared_size_next;
  end

  // Dynamic thresholds
  unit_count_t free_shared;
  threshold_t pg_threshold[NumPgs];
  threshold_t queue_threshold[NumQueues];
  unit_count_t queue_shared[NumQueues];

  assign free_shared = (shared_used >= shared_size) ? '0 : shared_size - shared_used;

  always_comb begin
    for (int g = 0; g < NumPgs; g++) begin
      pg_threshold[g] = scale_by_alpha(free_shared, cfg.pg[g].alpha);
    end
    for (int q = 0; q < NumQueues; q++) begin
      queue_threshold[q] = scale_by_alpha(free_shared, cfg.queue[q].alpha);
      queue_shared[q] = (queue_used[q] > cfg.queue[q].min) ? queue_used[q] - cfg.queue[q].min : '0;
    end
  end

  // Compares on registered counts
  logic pool_open;
  logic [NumPgs-1:0] min_open;
  logic [NumPgs-1:0] min_open_after_one;
  logic [NumPgs-1:0] min_open_after_two;
  logic [NumPgs-1:0] pg_under;
  logic [NumQueues-1:0] queue_under;
  logic [NumPgs-1:0] headroom_open;
  logic [NumPgs-1:0] xoff_rise;
  logic [NumPgs-1:0] xoff_fall;

  assign pool_open = shared_used < shared_size;

  always_comb begin
    for (int g = 0; g < NumPgs; g++) begin
      min_open[g] = pg_min_used[g] < cfg.pg[g].min;
      min_open_after_one[g] = pg_min_used[g] <= cfg.pg[g].min;
      min_open_after_two[g] = {1'b0, pg_min_used[g]} <= {1'b0, cfg.pg[g].min} + 12'd1;
      pg_under[g] = threshold_t'(pg_shared[g]) < pg_threshold[g];
      headroom_open[g] = pg_headroom[g] < cfg.pg[g].headroom && headroom_used < cfg.headroom_pool;
      xoff_rise[g] = !pg_under[g] && pg_shared[g] != '0;
      xoff_fall[g] = pg_headroom[g] == '0 &&
          threshold_t'(pg_shared[g]) + threshold_t'(cfg.pg[g].hysteresis) <= pg_threshold[g];
    end
    for (int q = 0; q < NumQueues; q++) begin
      queue_under[q] = threshold_t'(queue_shared[q]) < queue_threshold[q];
    end
  end

  // Verdicts
  logic [NumPorts-1:0] admit_now;
  logic [NumPorts-1:0] decision_valid;
  logic [NumPorts-1:0] decision_admit;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic [QueueWidth-1:0] g;
      logic [QueueWidth-1:0] q;
      g = {1'(p), request_prio[p]};
      q = {request_dest[p], request_prio[p]};
      admit_now[p] = lossless[g] || (pool_open && (min_open[g] || (pg_under[g] && queue_under[q])));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decision_valid <= '0;
      decision_admit <= '0;
    end else begin
      decision_valid <= request;
      decision_admit <= request & admit_now;
    end
  end

  assign admit0.decision_valid = decision_valid[0];
  assign admit0.decision_admit = decision_admit[0];
  assign admit1.decision_valid = decision_valid[1];
  assign admit1.decision_admit = decision_admit[1];

  // Headroom checks
  logic [NumPgs-1:0] unit_allowed;

  assign unit_allowed = ~lossless | ~xoff | min_open | headroom_open;
  assign admit0.unit_allowed = unit_allowed[NumPrios-1:0];
  assign admit1.unit_allowed = unit_allowed[NumPgs-1:NumPrios];

  // XOFF and XON
  always_comb begin
    for (int g = 0; g < NumPgs; g++) begin
      xoff_next[g] = lossless[g] && (xoff[g] ? !xoff_fall[g] : xoff_rise[g]);
    end
  end

  // PG parts. The order of the steps only decides which part of a PG a unit comes from or
  // goes to. A free takes headroom, then shared, then minimum, and the walker's free sees the
  // reader's when both hit one PG, so the part of each free follows from whether the headroom
  // and shared parts hold none, one or more units. The charge then sees the minimum compare
  // for the number of units freed from the minimum, made ahead on the registered counts.
  logic [NumPgs-1:0] read_hit;
  logic [NumPgs-1:0] walk_hit;
  logic [NumPgs-1:0] charge_hit;
  logic [NumPgs-1:0] read_from_shared;
  logic [NumPgs-1:0] read_from_headroom;
  logic [NumPgs-1:0] walk_from_shared;
  logic [NumPgs-1:0] walk_from_headroom;
  logic [NumPgs-1:0] charge_to_shared;
  logic [NumPgs-1:0] charge_to_headroom;

  always_comb begin
    for (int g = 0; g < NumPgs; g++) begin
      logic  headroom_one;
      logic  headroom_two;
      logic  shared_one;
      logic  shared_two;
      logic  read_from_min;
      logic  walk_from_min;
      logic  headroom_left;
      logic  shared_left;
      logic  min_room;
      logic  charge_to_min;
      step_t min_step;
      step_t shared_step;
      step_t headroom_step;
      step_t used_step;

      // Registered counts
      headroom_one = pg_headroom[g] != '0;
      headroom_two = pg_headroom[g][UnitCountWidth-1:1] != '0;
      shared_one = pg_shared[g] != '0;
      shared_two = pg_shared[g][UnitCountWidth-1:1] != '0;

      // Reader's free
      read_hit[g] = free_valid[FreeRead] && pg_of(free_owner[FreeRead]) == QueueWidth'(g);
      read_from_headroom[g] = read_hit[g] && headroom_one;
      read_from_shared[g] = read_hit[g] && !headroom_one && shared_one;
      read_from_min = read_hit[g] && !headroom_one && !shared_one;

      // Walker's free, after the reader's
      walk_hit[g] = free_valid[FreeWalk] && pg_of(free_owner[FreeWalk]) == QueueWidth'(g);
      headroom_left = read_hit[g] ? headroom_two : headroom_one;
      shared_left = (read_hit[g] && !headroom_one) ? shared_two : shared_one;
      walk_from_headroom[g] = walk_hit[g] && headroom_left;
      walk_from_shared[g] = walk_hit[g] && !headroom_left && shared_left;
      walk_from_min = walk_hit[g] && !headroom_left && !shared_left;

      // Charge, after both frees
      charge_hit[g] = charge[g/NumPrios] && charge_owner[g/NumPrios].prio == prio_t'(g % NumPrios);
      case ({
        read_from_min, walk_from_min
      })
        2'b00:   min_room = min_open[g];
        2'b11:   min_room = min_open_after_two[g];
        default: min_room = min_open_after_one[g];
      endcase
      charge_to_min = charge_hit[g] && min_room;
      charge_to_headroom[g] = charge_hit[g] && !min_room && lossless[g] && xoff[g];
      charge_to_shared[g] = charge_hit[g] && !min_room && !(lossless[g] && xoff[g]);

      // One small step per counter
      min_step = step_of(charge_to_min, read_from_min, walk_from_min);
      shared_step = step_of(charge_to_shared[g], read_from_shared[g], walk_from_shared[g]);
      headroom_step = step_of(charge_to_headroom[g], read_from_headroom[g], walk_from_headroom[g]);
      used_step = step_of(charge_hit[g], read_hit[g], walk_hit[g]);
      pg_min_used_next[g] = pg_min_used[g] + unit_count_t'(min_step);
      pg_shared_next[g] = pg_shared[g] + unit_count_t'(shared_step);
      pg_headroom_next[g] = pg_headroom[g] + unit_count_t'(headroom_step);
      pg_used_next[g] = pg_used[g] + unit_count_t'(used_step);
    end
  end

  // Pools. At most one PG is hit by each free and each port's charge, so the steps of the four
  // are ORs over the PGs.
  logic [NumPorts-1:0] port_to_shared;
  logic [NumPorts-1:0] port_to_headroom;
  step_t pool_shared_step;
  step_t pool_headroom_step;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_to_shared[p]   = |charge_to_shared[p*NumPrios+:NumPrios];
      port_to_headroom[p] = |charge_to_headroom[p*NumPrios+:NumPrios];
    end
    pool_shared_step = units_of(port_to_shared) - units_of({|walk_from_shared, |read_from_shared});
    pool_headroom_step = units_of(port_to_headroom) -
        units_of({|walk_from_headroom, |read_from_headroom});
    shared_used_next = shared_used + unit_count_t'(pool_shared_step);
    headroom_used_next = headroom_used + unit_count_t'(pool_headroom_step);
  end

  // Queues see the four steps in any order
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      step_t queue_step;
      queue_step = '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (charge[p] && queue_of(charge_owner[p]) == QueueWidth'(q)) begin
          queue_step = queue_step + step_t'(1);
        end
      end
      for (int f = 0; f < NumFrees; f++) begin
        if (free_valid[f] && queue_of(free_owner[f]) == QueueWidth'(q)) begin
          queue_step = queue_step - step_t'(1);
        end
      end
      queue_used_next[q] = queue_used[q] + unit_count_t'(queue_step);
    end
  end

  // State
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < NumPgs; g++) begin
        pg_used[g]     <= '0;
        pg_min_used[g] <= '0;
        pg_shared[g]   <= '0;
        pg_headroom[g] <= '0;
      end
      for (int q = 0; q < NumQueues; q++) begin
        queue_used[q] <= '0;
      end
      shared_used   <= '0;
      headroom_used <= '0;
      xoff          <= '0;
    end else begin
      pg_used       <= pg_used_next;
      pg_min_used   <= pg_min_used_next;
      pg_shared     <= pg_shared_next;
      pg_headroom   <= pg_headroom_next;
      queue_used    <= queue_used_next;
      shared_used   <= shared_used_next;
      headroom_used <= headroom_used_next;
      xoff          <= xoff_next;
    end
  end

  // Accounting outputs. A PG made lossy shows a clear XOFF state from the cycle of the
  // write, one cycle before its register clears.
  assign acct.pg_used = pg_used;
  assign acct.pg_headroom = pg_headroom;
  assign acct.queue_used = queue_used;
  assign acct.shared_size = shared_size;
  assign acct.shared_used = shared_used;
  assign acct.headroom_used = headroom_used;
  assign acct.xoff = xoff & lossless;

endmodule
