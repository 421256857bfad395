// Assertions on an egress scheduler: eligible choices, strict order, debt rules and range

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
    input fill_t                   charge_fill,
    input logic                    charge_last,
    input logic                    reading,
    input prio_t                   reading_prio,
    input weight_t                 weight         [NumPrios],
    input weight_t                 weight_less_one[NumPrios],
    input deficit_t                debt           [NumPrios]
);

  // A read cell is at most the largest MAX_LENGTH, and a debt at most that and one unit
  localparam int MaxCellBytes = (1 << CellLengthWidth) - 1;
  localparam deficit_t DeficitLimit = deficit_t'(MaxCellBytes + UnitBytes);
  localparam int CellBytesWidth = CellLengthWidth + 1;

  logic     [      NumPrios-1:0] pause_once;
  logic     [      NumPrios-1:0] pause_twice;
  logic     [      NumPrios-1:0] strict_ready;
  logic                          was_open;
  logic     [      NumPrios-1:0] started_only;
  prio_t                         strict_top;

  logic                          port_open;
  logic     [      NumPrios-1:0] being_read;
  deficit_t                      charge_bytes    [NumPrios];
  deficit_t                      charged         [NumPrios];
  deficit_t                      emptied         [NumPrios];
  deficit_t                      charged_before  [NumPrios];
  deficit_t                      emptied_before  [NumPrios];
  logic                          in_cell;
  prio_t                         cell_prio;
  logic     [CellBytesWidth-1:0] cell_bytes;
  logic     [CellBytesWidth-1:0] cell_bytes_next;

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

  // Debt after a charge or an empty cycle, and the bytes of the cell being read
  assign port_open = port_enable && !flush_busy;
  assign cell_bytes_next = cell_bytes + CellBytesWidth'(charge_fill) + 1'b1;

  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      being_read[j] = (reading && reading_prio == prio_t'(j)) ||
          (start && choice_prio == prio_t'(j));
      charge_bytes[j] = (charge && reading_prio == prio_t'(j)) ?
          deficit_t'(charge_fill) + deficit_t'(1) : '0;
      charged[j] = debt[j] + charge_bytes[j];
      emptied[j] = (debt[j] < 0) ? '0 : debt[j];
    end
  end

  always_ff @(posedge clk) begin
    pause_once     <= pause_in;
    pause_twice    <= pause_once;
    charged_before <= charged;
    emptied_before <= emptied;
    if (!rst_n) begin
      strict_ready <= '0;
      was_open     <= 1'b0;
      in_cell      <= 1'b0;
      cell_prio    <= '0;
      cell_bytes   <= '0;
    end else begin
      strict_ready <= ready & ~started_only & ~pause_once & strict;
      was_open     <= port_open;
      if (start) begin
        in_cell    <= 1'b1;
        cell_prio  <= choice_prio;
        cell_bytes <= '0;
      end else if (charge) begin
        cell_bytes <= cell_bytes_next;
        if (charge_last) begin
          in_cell <= 1'b0;
        end
      end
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

  // Reads of the port
  charge_in_cell :
  assert property (@(posedge clk) disable iff (!rst_n) charge |-> reading)
  else $error("port %0d charged a unit with no cell in progress", Port);

  reading_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading == in_cell && reading_prio == cell_prio)
  else $error("port %0d scheduler lost track of the cell being read", Port);

  start_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) start |->
      !reading || (charge && charge_last))
  else $error("port %0d started a cell before the last unit of the one in progress", Port);

  cell_within_max_length :
  assert property (@(posedge clk) disable iff (!rst_n) charge |->
      cell_bytes_next <= CellBytesWidth'(MaxCellBytes))
  else $error("port %0d read a cell longer than %0d bytes", Port, MaxCellBytes);

  choice_debt_settled :
  assert property (@(posedge clk) disable iff (!rst_n) choice_valid |-> debt[choice_prio] <= 0)
  else
    $error(
        "port %0d scheduler names queue %0d with debt %0d", Port, choice_prio, debt[choice_prio]
    );

  // Debts
  for (genvar j = 0; j < NumPrios; j++) begin : g_debt
    weight_loaded :
    assert property (@(posedge clk) disable iff (!rst_n)
        weight[j] != '0 && weight_less_one[j] == weight[j] - 1'b1)
    else
      $error(
          "port %0d queue %0d weight registers %0d and %0d", Port, j, weight[j], weight_less_one[j]
      );

    deficit_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        debt[j] >= -DeficitLimit && debt[j] <= DeficitLimit)
    else $error("port %0d queue %0d debt %0d out of range", Port, j, debt[j]);

    cell_debt_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) reading && reading_prio == prio_t'(j) |->
        debt[j] <= deficit_t'(UnitBytes) + deficit_t'(cell_bytes))
    else
      $error(
          "port %0d queue %0d debt %0d after %0d bytes of its cell", Port, j, debt[j], cell_bytes
      );

    strict_holds_none :
    assert property (@(posedge clk) disable iff (!rst_n) strict[j] |=> debt[j] == '0)
    else $error("port %0d strict queue %0d holds a debt", Port, j);

    closed_port_clears :
    assert property (@(posedge clk) disable iff (!rst_n) !port_open |=> debt[j] == '0)
    else $error("port %0d queue %0d holds a debt while the port is closed", Port, j);

    paused_debt_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_open && !strict[j] && ready[j] && pause_once[j] |=> debt[j] == charged_before[j])
    else $error("port %0d paused queue %0d debt changed other than by a charge", Port, j);

    empty_keeps_debt :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_open && !strict[j] && !ready[j] && !being_read[j] |=> debt[j] == emptied_before[j])
    else $error("port %0d empty queue %0d kept a credit or lost a debt", Port, j);
  end

  cp_strict_pick :
  cover property (@(posedge clk) disable iff (!rst_n) start && strict[choice_prio]);

  cp_back_to_back_starts :
  cover property (@(posedge clk) disable iff (!rst_n) start ##1 start);

endmodule

bind kor_tm_sched kor_tm_sched_checker #(
    .Port(Port)
) u_sched_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .port_enable    (cfg.port_enable[Port]),
    .flush_busy     (flush.busy[Port]),
    .pause_in       (pause_in),
    .ready          (queue.ready[Base+:NumPrios]),
    .more           (queue.more[Base+:NumPrios]),
    .strict         (strict),
    .start          (sched.start),
    .choice_valid   (sched.choice_valid),
    .choice_prio    (sched.choice_prio),
    .charge         (sched.charge),
    .charge_fill    (sched.charge_fill),
    .charge_last    (sched.charge_last),
    .reading        (reading),
    .reading_prio   (reading_prio),
    .weight         (weight),
    .weight_less_one(weight_less_one),
    .debt           (debt)
);
