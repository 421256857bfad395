// Egress scheduler of one port. Every cycle we pick the queue whose head cell the port starts
// next and register the pick, so the read arbiter finds a choice waiting whenever a cell ends.
// Strict queues go first, highest priority first, and the others share by byte-granular
// deficit round robin, charged unit by unit as the arbiter reads them. We hold each deficit
// negated, as a debt, and work out the debt after every possible round ahead of the choice,
// so a round only steers the debt register's input.

module kor_tm_sched #(
    parameter bit Port = 1'b0
) (
    input logic                       clk,
    input logic                       rst_n,
          kor_tm_cfg_if.unit          cfg,
          kor_tm_queue_if.sched       queue,
          kor_tm_flush_if.sched       flush,
    input logic                 [7:0] pause_in,
          kor_tm_sched_if.sched       sched
);

  import kor_tm_pkg::*;

  localparam int unsigned Base = int'(Port) * NumPrios;
  localparam int unsigned MaxShift = 8;
  localparam int unsigned NumShifts = MaxShift + 1;

  // A charge is at most one unit, 128 bytes, so it only meets the low byte of a debt and a
  // carry into the rest
  localparam int unsigned LowWidth = 8;
  localparam int unsigned HighWidth = DeficitWidth - LowWidth;

  typedef logic [LowWidth-1:0] low_t;
  typedef logic [LowWidth:0] low_sum_t;
  typedef logic [HighWidth-1:0] high_t;

  function automatic prio_t rotate_pick(input logic [NumPrios-1:0] candidates,
                                        input logic [NumPrios-1:0] after_turn);
    logic [NumPrios-1:0] upper;
    prio_t pick;
    upper = candidates & after_turn;
    pick  = '0;
    for (int j = NumPrios - 1; j >= 0; j--) begin
      if (candidates[j]) begin
        pick = prio_t'(j);
      end
    end
    if (upper != '0) begin
      for (int j = NumPrios - 1; j >= 0; j--) begin
        if (upper[j]) begin
          pick = prio_t'(j);
        end
      end
    end
    return pick;
  endfunction

  // Whether value < weight * 2^shift. That holds exactly when value >>> shift < weight, so a
  // shift and an 8-bit compare replace the difference.
  function automatic logic below_quanta(input deficit_t value, input weight_t weight,
                                        input int unsigned shift);
    deficit_t scaled;
    scaled = value >>> shift;
    return scaled[DeficitWidth-1] ||
        (scaled[DeficitWidth-1:WeightWidth] == '0 && scaled[WeightWidth-1:0] < weight);
  endfunction

  logic     [ NumPrios-1:0] pause_held;
  deficit_t                 debt              [ NumPrios];
  weight_t                  weight            [ NumPrios];
  weight_t                  weight_less_one   [ NumPrios];
  prio_t                    turn;
  logic                     choice_valid;
  prio_t                    choice_prio;
  logic                     reading;
  prio_t                    reading_prio;

  logic                     port_open;
  logic     [ NumPrios-1:0] strict;
  logic     [ NumPrios-1:0] started;
  logic     [ NumPrios-1:0] eligible;
  logic     [ NumPrios-1:0] eligible_next;
  logic     [ NumPrios-1:0] being_read;
  logic     [ NumPrios-1:0] charged;
  high_t                    debt_high         [ NumPrios];
  low_t                     debt_low          [ NumPrios];
  low_sum_t                 low_sum           [ NumPrios];
  logic     [ NumPrios-1:0] carry;
  low_t                     low_owed          [ NumPrios];
  high_t                    high_owed         [ NumPrios];
  deficit_t                 owed              [ NumPrios];
  deficit_t                 rounded           [NumShifts] [NumPrios];
  logic     [ NumPrios-1:0] positive;
  logic     [ NumPrios-1:0] topped_positive   [NumShifts];

  logic     [ NumPrios-1:0] strict_ready;
  logic     [ NumPrios-1:0] round_ready;
  logic                     strict_any;
  prio_t                    strict_pick;
  logic                     keep_turn;
  logic     [ NumPrios-1:0] pass_ready;
  logic                     pass_any;
  logic                     new_round;
  logic     [ NumPrios-1:0] round_candidates  [NumShifts];
  logic     [NumShifts-1:0] round_any;
  logic     [NumShifts-1:0] round_shift;
  prio_t                    round_picks       [NumShifts];
  logic     [ NumPrios-1:0] after_turn;
  prio_t                    pass_pick;
  logic                     candidate_found;
  prio_t                    candidate_pick;

  logic                     choice_valid_next;
  prio_t                    choice_prio_next;
  prio_t                    turn_next;
  logic     [ NumPrios-1:0] topped_up;
  logic     [ NumPrios-1:0] cleared;
  logic     [NumShifts-1:0] topped_by         [ NumPrios];
  deficit_t                 debt_next         [ NumPrios];

  // Eligibility, now and after this cycle's start
  assign port_open = cfg.port_enable[Port] && !flush.busy[Port];

  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      strict[j] = cfg.queue[Base+j].strict;
      started[j] = sched.start && choice_prio == prio_t'(j);
      eligible[j] = queue.ready[Base+j] && !pause_held[j] && port_open;
      eligible_next[j] = eligible[j] && !(started[j] && !queue.more[Base+j]);
      being_read[j] = (reading && reading_prio == prio_t'(j)) || started[j];
    end
  end

  // Debt after this cycle's charge of fill + 1 bytes. The high part picks between itself and
  // itself plus one, so no carry chain runs behind the low byte.
  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      debt_high[j] = debt[j][DeficitWidth-1:LowWidth];
      debt_low[j] = debt[j][LowWidth-1:0];
      charged[j] = sched.charge && reading_prio == prio_t'(j);
      low_sum[j] = low_sum_t'(debt_low[j]) + low_sum_t'(sched.charge_fill) + low_sum_t'(1);
      carry[j] = charged[j] && low_sum[j][LowWidth];
      low_owed[j] = charged[j] ? low_sum[j][LowWidth-1:0] : debt_low[j];
      high_owed[j] = carry[j] ? debt_high[j] + high_t'(1) : debt_high[j];
      owed[j] = {high_owed[j], low_owed[j]};
    end
  end

  // A deficit is positive when the owed debt is below 0, and 2^k quanta make it positive when
  // the owed debt is below them. We test the high part of the debt register against each
  // bound and let the carry only pick a result, which keeps the increment out of the compares.
  // For k of 0 and 1 the bound is not a whole number of high steps, so the top bits of the
  // low sum break the tie.
  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      positive[j] = debt_high[j][HighWidth-1] && !(carry[j] && debt_high[j] == '1);
      for (int k = 0; k < 2; k++) begin
        high_t bound;
        high_t bound_less_one;
        logic below;
        logic at;
        logic at_less_one;
        weight_t tie_limit;
        logic tie_below;
        bound = high_t'(weight[j]) >> (2 - k);
        bound_less_one = bound - high_t'(1);
        below = $signed(debt_high[j]) < $signed(bound);
        at = debt_high[j] == bound;
        at_less_one = debt_high[j] == bound_less_one;
        tie_limit = weight[j] & ((weight_t'(1) << (2 - k)) - weight_t'(1));
        tie_below = (low_owed[j] >> (QuantumShift + k)) < tie_limit;
        topped_positive[k][j] = carry[j] ? (below && !at_less_one) || (at_less_one && tie_below) :
            below || (at && tie_below);
      end
      for (int k = 2; k < NumShifts; k++) begin
        high_t brink;
        brink = (high_t'(weight_less_one[j]) << (k - 2)) | ((high_t'(1) << (k - 2)) - high_t'(1));
        topped_positive[k][j] = below_quanta(debt[j], weight[j], QuantumShift + k) &&
            !(carry[j] && debt_high[j] == brink);
      end
      for (int k = 0; k < NumShifts; k++) begin
        rounded[k][j] = owed[j] - (deficit_t'(weight[j]) << (QuantumShift + k));
      end
    end
  end

  // Strict queues, highest priority first
  assign strict_ready = eligible_next & strict;
  assign round_ready  = eligible_next & ~strict;
  assign strict_any   = |strict_ready;

  always_comb begin
    strict_pick = '0;
    for (int j = 0; j < NumPrios; j++) begin
      if (strict_ready[j]) begin
        strict_pick = prio_t'(j);
      end
    end
  end

  // Round robin turn
  assign keep_turn  = round_ready[turn] && positive[turn];
  assign pass_ready = round_ready & positive;
  assign pass_any   = pass_ready != '0;
  assign new_round  = !keep_turn && !pass_any && round_ready != '0;

  // The turn passes in rising priority order from the holder, wrapping. The queues above the
  // holder are searched first, then all of them, which reaches the holder last.
  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      after_turn[j] = prio_t'(j) > turn;
    end
  end

  assign pass_pick = rotate_pick(pass_ready, after_turn);

  // A new round adds 2^k quanta with the smallest k that makes some eligible deficit positive.
  // When even k = 8 leaves them all spent we add that much anyway and try again next cycle.
  // A larger k never turns a queue back, so round_any rises with k and round_shift is one-hot.
  always_comb begin
    for (int k = 0; k < NumShifts; k++) begin
      round_candidates[k] = round_ready & topped_positive[k];
      round_any[k] = round_candidates[k] != '0;
      round_picks[k] = rotate_pick(round_candidates[k], after_turn);
    end
    round_shift[0] = round_any[0];
    for (int k = 1; k < MaxShift; k++) begin
      round_shift[k] = round_any[k] && !round_any[k-1];
    end
    round_shift[MaxShift] = !round_any[MaxShift-1];
  end

  // A positive deficit is also positive after any round, so passing the turn is the level below
  // k = 0. The pick goes down the levels in order rather than through round_shift, which also
  // steers every debt register and is slow under that load.
  always_comb begin
    candidate_pick = round_picks[MaxShift];
    for (int k = MaxShift - 1; k >= 0; k--) begin
      if (round_any[k]) begin
        candidate_pick = round_picks[k];
      end
    end
    if (pass_any) begin
      candidate_pick = pass_pick;
    end
  end

  assign candidate_found = round_any[MaxShift];

  // Next choice
  always_comb begin
    choice_valid_next = 1'b1;
    choice_prio_next = strict_pick;
    turn_next = turn;
    if (!strict_any) begin
      if (keep_turn) begin
        choice_prio_next = turn;
      end else begin
        choice_valid_next = candidate_found;
        choice_prio_next  = candidate_pick;
        if (candidate_found) begin
          turn_next = candidate_pick;
        end
      end
    end
  end

  // Debt update. Each queue decodes its own select per k, so no single select net reaches every
  // debt bit.
  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      topped_up[j] = !strict_any && new_round && round_ready[j];

      // A closed port and strict queues hold no debt. A paused queue keeps its debt or credit,
      // and a queue with no whole cell that is not being read keeps only a debt.
      cleared[j] = strict[j] || !port_open ||
          (!queue.ready[Base+j] && !being_read[j] && debt[j] < 0);
      debt_next[j] = owed[j] & {DeficitWidth{!topped_up[j] && !cleared[j]}};
      for (int k = 0; k < NumShifts; k++) begin
        topped_by[j][k] = topped_up[j] && round_shift[k] && !cleared[j];
        debt_next[j] = debt_next[j] | (rounded[k][j] & {DeficitWidth{topped_by[j][k]}});
      end
    end
  end

  // Weights are registered to keep the weight decode off the round path. A weight acts at the
  // next round anyway.
  always_ff @(posedge clk) begin
    for (int j = 0; j < NumPrios; j++) begin
      weight[j] <= (cfg.queue[Base+j].weight == '0) ? weight_t'(1) : cfg.queue[Base+j].weight;
      weight_less_one[j] <= (cfg.queue[Base+j].weight == '0) ? '0 : cfg.queue[Base+j].weight - 1'b1;
    end
  end

  // Pause is sampled in reset too, so the first choice after reset already sees it
  always_ff @(posedge clk) begin
    pause_held <= pause_in;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn         <= prio_t'(NumPrios - 1);
      choice_valid <= 1'b0;
      choice_prio  <= '0;
      reading      <= 1'b0;
      reading_prio <= '0;
      for (int j = 0; j < NumPrios; j++) begin
        debt[j] <= '0;
      end
    end else begin
      turn         <= turn_next;
      choice_valid <= choice_valid_next;
      choice_prio  <= choice_prio_next;
      for (int j = 0; j < NumPrios; j++) begin
        debt[j] <= debt_next[j];
      end
      if (sched.start) begin
        reading      <= 1'b1;
        reading_prio <= choice_prio;
      end else if (sched.charge && sched.charge_last) begin
        reading <= 1'b0;
      end
    end
  end

  // The enable and the flush also close the registered choice, so no cell starts in the first
  // cycle of a flush or of a disabled port.
  assign sched.choice_valid = choice_valid && port_open;
  assign sched.choice_prio  = choice_prio;

endmodule
