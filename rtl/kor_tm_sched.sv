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
  localparam int unsigned ShiftWidth = 4;

  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic [FillWidth:0] charge_bytes_t;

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

  function automatic logic exceeds(input deficit_t value, input charge_bytes_t bytes);
    return !value[DeficitWidth-1] &&
        (value[DeficitWidth-2:FillWidth+1] != '0 || value[FillWidth:0] > bytes);
  endfunction

  logic          [NumPrios-1:0] pause_held;
  deficit_t                     deficit           [ NumPrios];
  deficit_t                     bonus             [ NumPrios];
  prio_t                        turn;
  logic                         choice_valid;
  prio_t                        choice_prio;
  logic                         reading;
  prio_t                        reading_prio;

  logic                         port_open;
  logic          [NumPrios-1:0] strict;
  deficit_t                     quantum           [ NumPrios];
  logic          [NumPrios-1:0] started;
  logic          [NumPrios-1:0] eligible;
  logic          [NumPrios-1:0] eligible_next;
  logic          [NumPrios-1:0] being_read;
  charge_bytes_t                spent;
  charge_bytes_t                amount            [ NumPrios];
  deficit_t                     balance           [ NumPrios];
  logic          [NumPrios-1:0] positive;
  logic          [NumPrios-1:0] topped_positive   [NumShifts];

  logic          [NumPrios-1:0] strict_ready;
  logic          [NumPrios-1:0] round_ready;
  logic                         strict_any;
  prio_t                        strict_pick;
  logic                         keep_turn;
  logic          [NumPrios-1:0] pass_ready;
  logic                         new_round;
  shift_t                       round_shift;
  logic          [NumPrios-1:0] round_positive;
  deficit_t                     round_quanta      [ NumPrios];
  logic          [NumPrios-1:0] after_turn;
  prio_t                        pass_pick;
  prio_t                        round_pick;
  logic                         candidate_found;
  prio_t                        candidate_pick;

  logic                         choice_valid_next;
  prio_t                        choice_prio_next;
  prio_t                        turn_next;
  deficit_t                     deficit_next      [ NumPrios];
  deficit_t                     bonus_next        [ NumPrios];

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
  // added in the cycle after the round. That keeps every adder in front of the choice of k.
  // The charge of a cycle is at most one unit, so a compare of the low byte tells whether the
  // deficit stays positive after it.
  assign spent = charge_bytes_t'(sched.charge_fill) + charge_bytes_t'(1);

  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      amount[j]   = (sched.charge && reading_prio == prio_t'(j)) ? spent : '0;
      balance[j]  = deficit[j] + bonus[j];
      positive[j] = exceeds(balance[j], amount[j]);
      for (int k = 0; k < NumShifts; k++) begin
        topped_positive[k][j] = exceeds(balance[j] + (quantum[j] << k), amount[j]);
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

  // A new round adds 2^k quanta with the smallest k that makes some eligible deficit positive.
  // When even k = 8 leaves them all spent we add that much anyway and try again next cycle.
  always_comb begin
    round_shift = shift_t'(MaxShift);
    for (int k = MaxShift; k >= 0; k--) begin
      if ((round_ready & topped_positive[k]) != '0) begin
        round_shift = shift_t'(k);
      end
    end
    round_positive = '0;
    for (int j = 0; j < NumPrios; j++) begin
      round_quanta[j] = '0;
    end
    for (int k = 0; k < NumShifts; k++) begin
      if (round_shift == shift_t'(k)) begin
        round_positive = round_ready & topped_positive[k];
        for (int j = 0; j < NumPrios; j++) begin
          round_quanta[j] = quantum[j] << k;
        end
      end
    end
  end

  // The turn passes in rising priority order from the holder, wrapping. The queues above the
  // holder are searched first, then all of them, which reaches the holder last.
  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      after_turn[j] = prio_t'(j) > turn;
    end
  end

  assign pass_pick = rotate_pick(pass_ready, after_turn);
  assign round_pick = rotate_pick(round_positive, after_turn);

  assign candidate_found = new_round ? round_positive != '0 : pass_ready != '0;
  assign candidate_pick = new_round ? round_pick : pass_pick;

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

  // Deficit update. Strict queues hold none.
  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      deficit_next[j] = balance[j] - deficit_t'(amount[j]);
      bonus_next[j]   = (!strict_any && new_round && round_ready[j]) ? round_quanta[j] : '0;
      if (strict[j] || (!eligible[j] && !being_read[j])) begin
        deficit_next[j] = '0;
        bonus_next[j]   = '0;
      end
    end
  end

  // Quanta are registered to keep the weight decode off the round path. A weight acts at the
  // next round anyway.
  always_ff @(posedge clk) begin
    for (int j = 0; j < NumPrios; j++) begin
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
        bonus[j]   <= '0;
      end
    end else begin
      turn         <= turn_next;
      choice_valid <= choice_valid_next;
      choice_prio  <= choice_prio_next;
      for (int j = 0; j < NumPrios; j++) begin
        deficit[j] <= deficit_next[j];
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
