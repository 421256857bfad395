// Assertions on the admission and accounting unit

module kor_tm_admit_checker
  import kor_tm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input pg_cfg_t                    pg_cfg        [   NumPgs],
    input unit_count_t                headroom_pool,
    input unit_count_t                reserve,
    input logic        [NumPorts-1:0] request,
    input prio_t                      request_prio  [ NumPorts],
    input logic        [NumPorts-1:0] decision_valid,
    input logic        [NumPorts-1:0] decision_admit,
    input logic        [  NumPgs-1:0] unit_allowed,
    input logic        [NumPorts-1:0] charge,
    input owner_t                     charge_owner  [ NumPorts],
    input logic        [         1:0] free_valid,
    input owner_t                     free_owner    [        2],
    input unit_count_t                pg_used       [   NumPgs],
    input unit_count_t                pg_min_used   [   NumPgs],
    input unit_count_t                pg_shared     [   NumPgs],
    input unit_count_t                pg_headroom   [   NumPgs],
    input unit_count_t                queue_used    [NumQueues],
    input unit_count_t                shared_used,
    input unit_count_t                headroom_used,
    input unit_count_t                shared_size,
    input logic        [  NumPgs-1:0] xoff,
    input logic        [  NumPgs-1:0] xoff_out
);

  localparam int unsigned Limit = BufferUnits;

  // Sums over PGs and queues
  int pg_total;
  int queue_total;
  int pg_shared_total;
  int pg_headroom_total;
  int size_expected;
  int pg_frees[NumPgs];
  int queue_frees[NumQueues];

  always_comb begin
    pg_total = 0;
    pg_shared_total = 0;
    pg_headroom_total = 0;
    size_expected = Limit - int'(headroom_pool) - int'(reserve);
    for (int g = 0; g < NumPgs; g++) begin
      pg_total += int'(pg_used[g]);
      pg_shared_total += int'(pg_shared[g]);
      pg_headroom_total += int'(pg_headroom[g]);
      size_expected -= int'(pg_cfg[g].min);
      pg_frees[g] = 0;
      for (int f = 0; f < 2; f++) begin
        if (free_valid[f] && pg_of(free_owner[f]) == QueueWidth'(g)) begin
          pg_frees[g] += 1;
        end
      end
    end
    if (size_expected < 0) begin
      size_expected = 0;
    end
    queue_total = 0;
    for (int q = 0; q < NumQueues; q++) begin
      queue_total += int'(queue_used[q]);
      queue_frees[q] = 0;
      for (int f = 0; f < 2; f++) begin
        if (free_valid[f] && queue_of(free_owner[f]) == QueueWidth'(q)) begin
          queue_frees[q] += 1;
        end
      end
    end
  end

  // Values of the cycle before, kept here because some simulators take no $past of an
  // element of an unpacked array
  logic was_running;
  logic [NumPgs-1:0] was_lossless;
  logic [NumPgs-1:0] was_paused;
  unit_count_t was_headroom[NumPgs];
  unit_count_t was_headroom_limit[NumPgs];
  unit_count_t was_headroom_used;
  unit_count_t was_headroom_pool;
  int was_size_expected;

  always_ff @(posedge clk) begin
    was_running <= rst_n;
    was_paused <= xoff;
    was_headroom_used <= headroom_used;
    was_headroom_pool <= headroom_pool;
    was_size_expected <= size_expected;
    for (int g = 0; g < NumPgs; g++) begin
      was_lossless[g] <= pg_cfg[g].lossless;
      was_headroom[g] <= pg_headroom[g];
      was_headroom_limit[g] <= pg_cfg[g].headroom;
    end
  end

  // Shadow of the PG parts and XOFF states, kept from the frees and charges seen at the ports
  // of the unit with the rules of the specification
  int shadow_min[NumPgs];
  int shadow_shared[NumPgs];
  int shadow_headroom[NumPgs];
  logic [NumPgs-1:0] shadow_xoff;

  int shadow_min_next[NumPgs];
  int shadow_shared_next[NumPgs];
  int shadow_headroom_next[NumPgs];
  logic [NumPgs-1:0] shadow_xoff_next;
  logic [NumPgs-1:0] shadow_to_headroom;
  int shadow_shared_total;
  int shadow_headroom_total;
  int shadow_free_shared;
  int shadow_threshold[NumPgs];

  function automatic int scaled(input int free_units, input int alpha);
    if (alpha >= 4) return free_units * (1 << (alpha - 4));
    return free_units / (1 << (4 - alpha));
  endfunction

  // XOFF compare on the parts of this cycle, against the size of the cycle before
  always_comb begin
    shadow_shared_total   = 0;
    shadow_headroom_total = 0;
    for (int g = 0; g < NumPgs; g++) begin
      shadow_shared_total += shadow_shared[g];
      shadow_headroom_total += shadow_headroom[g];
    end
    shadow_free_shared = was_size_expected - shadow_shared_total;
    if (shadow_free_shared < 0) begin
      shadow_free_shared = 0;
    end
    for (int g = 0; g < NumPgs; g++) begin
      shadow_threshold[g] = scaled(shadow_free_shared, int'(pg_cfg[g].alpha));
      if (!pg_cfg[g].lossless) begin
        shadow_xoff_next[g] = 1'b0;
      end else if (shadow_xoff[g]) begin
        shadow_xoff_next[g] = !(shadow_headroom[g] == 0 &&
                                shadow_shared[g] + int'(pg_cfg[g].hysteresis) <= shadow_threshold[g]);
      end else begin
        shadow_xoff_next[g] = shadow_shared[g] >= shadow_threshold[g] && shadow_shared[g] > 0;
      end
    end
  end

  // Reader's free, walker's free, port 0's charge, port 1's charge, each on the result of the
  // one before
  always_comb begin
    shadow_min_next = shadow_min;
    shadow_shared_next = shadow_shared;
    shadow_headroom_next = shadow_headroom;
    shadow_to_headroom = '0;
    for (int f = 0; f < 2; f++) begin
      logic [QueueWidth-1:0] g;
      g = pg_of(free_owner[f]);
      if (free_valid[f]) begin
        if (shadow_headroom_next[g] > 0) begin
          shadow_headroom_next[g] -= 1;
        end else if (shadow_shared_next[g] > 0) begin
          shadow_shared_next[g] -= 1;
        end else begin
          shadow_min_next[g] -= 1;
        end
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      logic [QueueWidth-1:0] g;
      g = pg_of(charge_owner[p]);
      if (charge[p]) begin
        if (shadow_min_next[g] < int'(pg_cfg[g].min)) begin
          shadow_min_next[g] += 1;
        end else if (pg_cfg[g].lossless && shadow_xoff[g]) begin
          shadow_headroom_next[g] += 1;
          shadow_to_headroom[g] = 1'b1;
        end else begin
          shadow_shared_next[g] += 1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < NumPgs; g++) begin
        shadow_min[g] <= 0;
        shadow_shared[g] <= 0;
        shadow_headroom[g] <= 0;
      end
      shadow_xoff <= '0;
    end else begin
      shadow_min <= shadow_min_next;
      shadow_shared <= shadow_shared_next;
      shadow_headroom <= shadow_headroom_next;
      shadow_xoff <= shadow_xoff_next;
    end
  end

  // A PG that was lossy with no headroom in the cycle before
  logic [NumPgs-1:0] was_lossy_empty;

  always_ff @(posedge clk) begin
    for (int g = 0; g < NumPgs; g++) begin
      was_lossy_empty[g] <= !pg_cfg[g].lossless && pg_headroom[g] == '0;
    end
  end

  // Pools and totals
  pools_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      shared_used <= unit_count_t'(Limit) && headroom_used <= unit_count_t'(Limit))
  else $error("pool counter out of range: shared %0d, headroom %0d", shared_used, headroom_used);

  pg_total_matches_queues :
  assert property (@(posedge clk) disable iff (!rst_n) pg_total == queue_total)
  else $error("PG counts sum to %0d, queue counts to %0d", pg_total, queue_total);

  pg_total_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) pg_total <= Limit)
  else $error("%0d units charged in a buffer of %0d", pg_total, Limit);

  shared_is_sum :
  assert property (@(posedge clk) disable iff (!rst_n) int'(shared_used) == pg_shared_total)
  else $error("shared_used %0d, PG shared parts sum to %0d", shared_used, pg_shared_total);

  headroom_is_sum :
  assert property (@(posedge clk) disable iff (!rst_n) int'(headroom_used) == pg_headroom_total)
  else $error("headroom_used %0d, PG headroom parts sum to %0d", headroom_used, pg_headroom_total);

  shared_size_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_running |-> int'(shared_size) == was_size_expected)
  else $error("shared_size %0d, expected %0d", shared_size, was_size_expected);

  shared_follows_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(shared_used) == shadow_shared_total)
  else $error("shared_used %0d, shadow shared parts sum to %0d", shared_used, shadow_shared_total);

  headroom_follows_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(headroom_used) == shadow_headroom_total)
  else
    $error(
        "headroom_used %0d, shadow headroom parts sum to %0d", headroom_used, shadow_headroom_total
    );

  // A pool lowered under the units it holds is left by frees alone
  headroom_within_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_running |-> int'(headroom_used) <= int'(was_headroom_pool) + 1 ||
      headroom_used <= was_headroom_used)
  else $error("headroom_used %0d beyond the pool of %0d and one", headroom_used, was_headroom_pool);

  // Two charges can reach the pool on one registered count, never more
  headroom_pool_overshoot :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_running && headroom_used > was_headroom_used |->
      int'(headroom_used) <= int'(was_headroom_pool) + 1)
  else $error("headroom_used %0d beyond the pool of %0d", headroom_used, was_headroom_pool);

  // Per PG
  for (genvar g = 0; g < NumPgs; g++) begin : g_pg
    pg_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        pg_used[g] <= unit_count_t'(Limit) && pg_min_used[g] <= unit_count_t'(Limit) &&
        pg_shared[g] <= unit_count_t'(Limit) && pg_headroom[g] <= unit_count_t'(Limit))
    else $error("PG %0d counter out of range", g);

    pg_parts_add :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(pg_used[g]) == int'(pg_min_used[g]) + int'(pg_shared[g]) + int'(pg_headroom[g]))
    else
      $error(
          "PG %0d used %0d, parts %0d + %0d + %0d",
          g,
          pg_used[g],
          pg_min_used[g],
          pg_shared[g],
          pg_headroom[g]
      );

    min_part_follows :
    assert property (@(posedge clk) disable iff (!rst_n) int'(pg_min_used[g]) == shadow_min[g])
    else $error("PG %0d minimum part %0d, shadow %0d", g, pg_min_used[g], shadow_min[g]);

    shared_part_follows :
    assert property (@(posedge clk) disable iff (!rst_n) int'(pg_shared[g]) == shadow_shared[g])
    else $error("PG %0d shared part %0d, shadow %0d", g, pg_shared[g], shadow_shared[g]);

    headroom_part_follows :
    assert property (@(posedge clk) disable iff (!rst_n) int'(pg_headroom[g]) == shadow_headroom[g])
    else $error("PG %0d headroom part %0d, shadow %0d", g, pg_headroom[g], shadow_headroom[g]);

    xoff_follows_shadow :
    assert property (@(posedge clk) disable iff (!rst_n) xoff[g] == shadow_xoff[g])
    else $error("PG %0d XOFF state %0d, shadow %0d", g, xoff[g], shadow_xoff[g]);

    headroom_charge_with_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_to_headroom[g] |-> pg_headroom[g] < pg_cfg[g].headroom &&
        headroom_used < headroom_pool)
    else
      $error(
          "PG %0d charged headroom with %0d of %0d used and the pool at %0d of %0d",
          g,
          pg_headroom[g],
          pg_cfg[g].headroom,
          headroom_used,
          headroom_pool
      );

    // Units charged while lossless are kept until freed after the PG is made lossy
    lossy_holds_no_headroom :
    assert property (@(posedge clk) disable iff (!rst_n)
        was_running && was_lossy_empty[g] && !pg_cfg[g].lossless |-> pg_headroom[g] == '0)
    else $error("lossy PG %0d holds %0d headroom units", g, pg_headroom[g]);

    pg_free_held :
    assert property (@(posedge clk) disable iff (!rst_n) pg_frees[g] <= int'(pg_used[g]))
    else $error("PG %0d freed %0d units while it holds %0d", g, pg_frees[g], pg_used[g]);

    lossy_not_paused :
    assert property (@(posedge clk) disable iff (!rst_n) !pg_cfg[g].lossless |-> !xoff_out[g])
    else $error("lossy PG %0d shows XOFF", g);

    xoff_state_shown :
    assert property (@(posedge clk) disable iff (!rst_n)
        pg_cfg[g].lossless |-> xoff_out[g] == xoff[g])
    else $error("PG %0d pause output differs from its XOFF state", g);

    lossy_state_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) !pg_cfg[g].lossless |=> !xoff[g])
    else $error("PG %0d kept its XOFF state after it was made lossy", g);

    xon_with_empty_headroom :
    assert property (@(posedge clk) disable iff (!rst_n)
        was_running && was_paused[g] && !xoff[g] && was_lossless[g] |-> was_headroom[g] == '0)
    else $error("PG %0d released while it held headroom", g);

    headroom_lossless_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        was_running && pg_headroom[g] > was_headroom[g] |-> was_lossless[g] && was_paused[g])
    else $error("headroom charged to PG %0d while lossy or not paused", g);

    headroom_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        was_running && pg_headroom[g] > was_headroom[g] |-> pg_headroom[g] <= was_headroom_limit[g])
    else $error("PG %0d headroom %0d beyond its limit", g, pg_headroom[g]);

    held_only_when_paused :
    assert property (@(posedge clk) disable iff (!rst_n)
        !unit_allowed[g] |-> pg_cfg[g].lossless && xoff[g] && pg_min_used[g] >= pg_cfg[g].min)
    else $error("PG %0d held back without a full pause", g);
  end

  // Per queue
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    queue_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) queue_used[q] <= unit_count_t'(Limit))
    else $error("queue %0d counter out of range", q);

    queue_free_held :
    assert property (@(posedge clk) disable iff (!rst_n) queue_frees[q] <= int'(queue_used[q]))
    else $error("queue %0d freed %0d units while it holds %0d", q, queue_frees[q], queue_used[q]);
  end

  // Per port
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    verdict_after_request :
    assert property (@(posedge clk) disable iff (!rst_n) request[p] |=> decision_valid[p])
    else $error("port %0d request got no verdict", p);

    verdict_only_after_request :
    assert property (@(posedge clk) disable iff (!rst_n) decision_valid[p] |-> $past(request[p]))
    else $error("port %0d verdict without a request", p);

    verdict_known :
    assert property (@(posedge clk) disable iff (!rst_n) decision_valid[p] |-> !$isunknown(
        decision_admit[p]
    ))
    else $error("port %0d verdict unknown", p);

    lossless_admitted :
    assert property (@(posedge clk) disable iff (!rst_n)
        request[p] && pg_cfg[{1'(p), request_prio[p]}].lossless |=> decision_admit[p])
    else $error("port %0d lossless cell refused", p);

    charge_allowed :
    assert property (@(posedge clk) disable iff (!rst_n) charge[p] |-> unit_allowed[{
      1'(p), charge_owner[p].prio
    }])
    else $error("port %0d charged priority %0d while not allowed", p, charge_owner[p].prio);

    charge_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        charge[p] |-> charge_owner[p].source == 1'(p))
    else $error("port %0d charged a unit of the other port", p);
  end

endmodule

bind kor_tm_admit kor_tm_admit_checker u_admit_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .pg_cfg        (cfg.pg),
    .headroom_pool (cfg.headroom_pool),
    .reserve       (cfg.reserve),
    .request       (request),
    .request_prio  (request_prio),
    .decision_valid(decision_valid),
    .decision_admit(decision_admit),
    .unit_allowed  (unit_allowed),
    .charge        (charge),
    .charge_owner  (charge_owner),
    .free_valid    (free_valid),
    .free_owner    (free_owner),
    .pg_used       (pg_used),
    .pg_min_used   (pg_min_used),
    .pg_shared     (pg_shared),
    .pg_headroom   (pg_headroom),
    .queue_used    (queue_used),
    .shared_used   (shared_used),
    .headroom_used (headroom_used),
    .shared_size   (shared_size),
    .xoff          (xoff),
    .xoff_out      (acct.xoff)
);
