// Assertions on an egress scheduler: eligible choices, strict order and debt range

module kor_tm_sched_checker
  import kor_tm_pkg::*;
#(
    parameter bit Port = 1'b0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    port_enable,
    input logic                    flush_busy,
    input logic     [NumPrios-1:0] pause_in,
    input logic     [NumPrios-1:0] ready,
    input logic     [NumPrios-1:0] more,
    input logic     [NumPrios-1:0] strict,
    input logic                    start,
    input logic                    choice_valid,
    input prio_t                   choice_prio,
    input logic                    charge,
    input logic                    reading,
    input deficit_t                debt        [NumPrios]
);

  // Debts, the negated deficits, stay between 2^8 quanta of the largest weight below zero and
  // two maximum cells
  localparam int MaxCellBytes = 16384 + BeatBytes;
  localparam deficit_t DebtFloor = deficit_t'(-255 * 64 * 256);
  localparam deficit_t DebtCeiling = deficit_t'(2 * MaxCellBytes);

  logic  [NumPrios-1:0] pause_once;
  logic  [NumPrios-1:0] pause_twice;
  logic  [NumPrios-1:0] strict_ready;
  logic                 was_open;
  logic  [NumPrios-1:0] started_only;
  prio_t                strict_top;

  // Independent view of the queues the scheduler could name in the next cycle
  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      started_only[j] = start && choice_prio == prio_t'(j) && !more[j];
    end
    strict_top = '0;
    for (int j = 0; j < NumPrios; j++) begin
      if (strict_ready[j]) begin
        strict_top = prio_t'(j);
      end
    end
  end

  always_ff @(posedge clk) begin
    pause_once  <= pause_in;
    pause_twice <= pause_once;
    if (!rst_n) begin
      strict_ready <= '0;
      was_open     <= 1'b0;
    end else begin
      strict_ready <= ready & ~started_only & ~pause_once & strict;
      was_open     <= port_enable && !flush_busy;
    end
  end

  // Choice
  choice_names_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) choice_valid |->
      ready[choice_prio] && port_enable && !flush_busy && !pause_twice[choice_prio])
  else $error("port %0d scheduler names queue %0d, which is not eligible", Port, choice_prio);

  start_needs_choice :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> choice_valid)
  else $error("port %0d started a cell without a choice", Port);

  no_start_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) start |->
      port_enable && !flush_busy && !pause_twice[choice_prio])
  else $error("port %0d started a cell of a paused, disabled or flushing queue", Port);

  only_cell_not_named :
  assert property (@(posedge clk) disable iff (!rst_n) start && !more[choice_prio] |=>
      !(choice_valid && choice_prio == $past(
      choice_prio
  )))
  else $error("port %0d scheduler names a queue whose only cell was just started", Port);

  strict_served_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      strict_ready != '0 && was_open && port_enable && !flush_busy |->
      choice_valid && choice_prio == strict_top)
  else $error("port %0d did not choose strict queue %0d", Port, strict_top);

  charge_in_cell :
  assert property (@(posedge clk) disable iff (!rst_n) charge |-> reading)
  else $error("port %0d charged a unit with no cell in progress", Port);

  // Debts
  for (genvar j = 0; j < NumPrios; j++) begin : g_debt
    debt_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        debt[j] >= DebtFloor && debt[j] <= DebtCeiling)
    else $error("port %0d queue %0d debt %0d out of range", Port, j, debt[j]);

    strict_holds_none :
    assert property (@(posedge clk) disable iff (!rst_n) $past(strict[j]) |-> debt[j] == '0)
    else $error("port %0d strict queue %0d holds a debt", Port, j);
  end

  cp_strict_pick :
  cover property (@(posedge clk) disable iff (!rst_n) start && strict[choice_prio]);

  cp_back_to_back_starts :
  cover property (@(posedge clk) disable iff (!rst_n) start ##1 start);

endmodule

bind kor_tm_sched kor_tm_sched_checker #(
    .Port(Port)
) u_sched_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .port_enable (cfg.port_enable[Port]),
    .flush_busy  (flush.busy[Port]),
    .pause_in    (pause_in),
    .ready       (queue.ready[Base+:NumPrios]),
    .more        (queue.more[Base+:NumPrios]),
    .strict      (strict),
    .start       (sched.start),
    .choice_valid(sched.choice_valid),
    .choice_prio (sched.choice_prio),
    .charge      (sched.charge),
    .reading     (reading),
    .debt        (debt)
);
