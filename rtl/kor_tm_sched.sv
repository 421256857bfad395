// Egress scheduler of one port. Every cycle we pick the queue whose head cell the port starts
// next and register the pick, so the read arbiter finds a choice waiting whenever a cell ends.
// Strict queues go first, highest priority first, and the others share by byte-granular
// deficit round robin, charged unit by unit as the arbiter reads them. The pick already sees
// this cycle's start and charge, so it never names a queue whose only cell was just started.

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

  // A charge is at most one unit, 128 bytes, so a deficit of 256 or more stays positive after
  // it, and below that the low byte decides.
  localparam int unsigned SpanWidth = 8;
  localparam deficit_t Span = deficit_t'(1) << SpanWidth;

  typedef logic [SpanWidth-1:0] span_t;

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

  // Whether value + w * 2^shift >= 0. For a negative value, -value <= w * 2^shift holds exactly
  // when ~value >> shift < w, so a shift and an 8-bit compare replace the sum.
  function automatic logic reaches_zero(input deficit_t value, input weight_t weight,
                                        input int unsigned shift);
    logic [DeficitWidth-1:0] whole;
    whole = ~value >> shift;
    return !value[DeficitWidth-1] ||
        (whole[DeficitWidth-1:WeightWidth] == '0 && whole[WeightWidth-1:0] < weight);
  endfunction

  // Whether low > fill + 1 for a charged queue, or low > 0 otherwise. low - 1 comes from
  // registers, so the fill goes straight into the compare.
  function automatic logic outlasts(input span_t low, input logic charged, input fill_t fill);
    span_t low_less_one;
    low_less_one = low - span_t'(1);
    return low != '0 && (!charged || low_less_one > span_t'(fill));
  endfunction

  logic     [ NumPrios-1:0] pause_held;
  deficit_t                 deficit           [ NumPrios];
  deficit_t                 excess            [ NumPrios];
  deficit_t                 bonus             [ NumPrios];
  prio_t                    turn;
  logic                     choice_valid;
  prio_t                    choice_prio;
  logic                     reading;
  prio_t                    reading_prio;

  logic                     port_open;
  logic     [ NumPrios-1:0] strict;
  weight_t                  weight            [ NumPrios];
  deficit_t                 quantum           [ NumPrios];
  logic     [ NumPrios-1:0] started;
  logic     [ NumPrios-1:0] eligible;
  logic     [ NumPrios-1:0] eligible_next;
  logic     [ NumPrios-1:0] being_read;
  logic     [ NumPrios-1:0] charged;
  deficit_t                 charge            [ NumPrios];
  deficit_t                 balance           [ NumPrios];
  deficit_t                 balance_excess    [ NumPrios];
  logic     [ NumPrios-1:0] positive;
  logic     [ NumPrios-1:0] topped_positive   [NumShifts];

  logic     [ NumPrios-1:0] strict_ready;
  logic     [ NumPrios-1:0] round_ready;
  logic                     strict_any;
  prio_t                    strict_pick;
  logic                     keep_turn;
  logic     [ NumPrios-1:0] pass_ready;
  logic                     new_round;
  logic     [ NumPrios-1:0] round_candidates  [NumShifts];
  logic     [NumShifts-1:0] round_any;
  logic     [NumShifts-1:0] round_shift;
  prio_t                    round_picks       [NumShifts];
  logic     [ NumPrios-1:0] after_turn;
  prio_t                    pass_pick;
  prio_t                    round_pick;
  logic                     candidate_found;
  prio_t                    candidate_pick;

  logic                     choice_valid_next;
  prio_t                    choice_prio_next;
  prio_t                    turn_next;
  deficit_t                 deficit_next      [ NumPrios];
  deficit_t                 excess_next       [ NumPrios];
  deficit_t                 round_quanta      [ NumPrios];
  deficit_t                 bonus_next        [ NumPrios];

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

  // A queue's deficit is held as deficit + bonus, where the bonus is a new round's quanta,
  // added in the cycle after the round, so no adder follows the choice of k. We also keep the
  // deficit less 256 (excess). The charge then only meets the low byte, and the round search
  // compares shifted sums with the weights, so one adder on registers stands in front of the
  // pick. A quantum q leaves d - charge + q positive when d + q is at least 256, never when
  // d + q is below 0, and in between the low byte decides.
  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      balance[j] = deficit[j] + bonus[j];
      balance_excess[j] = excess[j] + bonus[j];
      charged[j] = sched.charge && reading_prio == prio_t'(j);
      positive[j] = !balance_excess[j][DeficitWidth-1] ||
          (!balance[j][DeficitWidth-1] &&
           outlasts(balance[j][SpanWidth-1:0], charged[j], sched.charge_fill));
      for (int k = 0; k < NumShifts; k++) begin
        span_t low_sum;
        low_sum = balance[j][SpanWidth-1:0] + span_t'(quantum[j] << k);
        topped_positive[k][j] = reaches_zero(balance_excess[j], weight[j], k + QuantumShift) ||
            (reaches_zero(balance[j], weight[j], k + QuantumShift) &&
             outlasts(low_sum, charged[j], sched.charge_fill));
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
  assign new_round  = !keep_turn && pass_ready == '0 && round_ready != '0;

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
  // A larger k never turns a queue back, so round_any rises with k and its first one is k.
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
    round_pick = '0;
    for (int k = 0; k < NumShifts; k++) begin
      if (round_shift[k]) begin
        round_pick = round_picks[k];
      end
    end
  end

  assign candidate_found = new_round ? round_any != '0 : pass_ready != '0;
  assign candidate_pick  = new_round ? round_pick : pass_pick;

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

  // Deficit update. A charge of fill + 1 bytes is added as ~fill. Strict queues hold none.
  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      charge[j] = charged[j] ? ~deficit_t'(sched.charge_fill) : '0;
      deficit_next[j] = balance[j] + charge[j];
      excess_next[j] = balance_excess[j] + charge[j];
      round_quanta[j] = '0;
      for (int k = 0; k < NumShifts; k++) begin
        if (round_shift[k]) begin
          round_quanta[j] = quantum[j] << k;
        end
      end
      bonus_next[j] = (!strict_any && new_round && round_ready[j]) ? round_quanta[j] : '0;
      if (strict[j] || (!eligible[j] && !being_read[j])) begin
        deficit_next[j] = '0;
        excess_next[j]  = -Span;
        bonus_next[j]   = '0;
      end
    end
  end

  // Weights and quanta are registered to keep the weight decode off the round path. A weight
  // acts at the next round anyway.
  always_ff @(posedge clk) begin
    for (int j = 0; j < NumPrios; j++) begin
      weight[j] <= (cfg.queue[Base+j].weight == '0) ? weight_t'(1) : cfg.queue[Base+j].weight;
      quantum[j] <= deficit_t'({
        (cfg.queue[Base+j].weight == '0) ? weight_t'(1) : cfg.queue[Base+j].weight, QuantumShift'(0)
      });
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
        deficit[j] <= '0;
        excess[j]  <= -Span;
        bonus[j]   <= '0;
      end
    end else begin
      turn         <= turn_next;
      choice_valid <= choice_valid_next;
      choice_prio  <= choice_prio_next;
      for (int j = 0; j < NumPrios; j++) begin
        deficit[j] <= deficit_next[j];
        excess[j]  <= excess_next[j];
        bonus[j]   <= bonus_next[j];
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
