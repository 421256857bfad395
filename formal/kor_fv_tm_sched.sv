// Formal wrapper: eligible choices, strict order and debts of an egress scheduler

module kor_fv_tm_sched
  import kor_tm_pkg::*;
#(
    parameter bit Port = 1'b0,
    parameter bit ReadRules = 1'b0
) (
    input logic                   clk,
    input logic                   port_enable,
    input logic                   flush_busy,
    input logic    [NumPrios-1:0] pause_in,
    input logic    [NumPrios-1:0] ready,
    input logic    [NumPrios-1:0] more,
    input logic    [NumPrios-1:0] strict,
    input weight_t                weight     [NumPrios],
    input logic                   start,
    input logic                   charge,
    input fill_t                  charge_fill,
    input logic                   charge_last
);

  localparam int unsigned Base = int'(Port) * NumPrios;

  // A read cell is at most the largest MAX_LENGTH, and a debt at most that and one unit
  localparam int MaxCellBytes = (1 << CellLengthWidth) - 1;
  localparam deficit_t DeficitLimit = deficit_t'(MaxCellBytes + UnitBytes);
  localparam int CellBytesWidth = CellLengthWidth + 1;

  logic rst_n;

  initial rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  kor_tm_cfg_if cfg ();
  kor_tm_queue_if queue ();
  kor_tm_flush_if flush ();
  kor_tm_sched_if sched ();

  always_comb begin
    cfg.port_enable = '0;
    cfg.port_enable[Port] = port_enable;
    cfg.max_length = '0;
    cfg.headroom_pool = '0;
    cfg.reserve = '0;
    for (int g = 0; g < NumPgs; g++) begin
      cfg.pg[g] = '0;
    end
    for (int q = 0; q < NumQueues; q++) begin
      cfg.queue[q] = '0;
    end
    for (int j = 0; j < NumPrios; j++) begin
      cfg.queue[Base+j].strict = strict[j];
      cfg.queue[Base+j].weight = weight[j];
    end
    queue.ready = '0;
    queue.more = '0;
    queue.ready[Base+:NumPrios] = ready;
    queue.more[Base+:NumPrios] = more;
    for (int q = 0; q < NumQueues; q++) begin
      queue.head[q] = '0;
      queue.head_meta[q] = '0;
      queue.cells[q] = '0;
    end
    queue.start = start;
    queue.start_queue = {Port, sched.choice_prio};
    flush.start = '0;
    flush.busy = '0;
    flush.busy[Port] = flush_busy;
    flush.moved_valid = 1'b0;
    flush.discard_busy = 1'b0;
  end

  assign sched.start = start;
  assign sched.charge = charge;
  assign sched.charge_fill = charge_fill;
  assign sched.charge_last = charge_last;

  kor_tm_sched #(
      .Port(Port)
  ) u_sched (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .queue   (queue),
      .flush   (flush),
      .pause_in(pause_in),
      .sched   (sched)
  );

  // Previous cycle
  logic [NumPrios-1:0] ready_before;
  logic [NumPrios-1:0] started_only;
  logic [NumPrios-1:0] started_only_before;
  logic                busy_before;
  logic [NumPrios-1:0] pause_once;
  logic [NumPrios-1:0] pause_twice;
  logic                open_before;
  logic [NumPrios-1:0] strict_ready_before;
  logic                start_before;

  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      started_only[j] = start && sched.choice_prio == prio_t'(j) && !more[j];
    end
  end

  always_ff @(posedge clk) begin
    pause_once  <= pause_in;
    pause_twice <= pause_once;
    if (!rst_n) begin
      ready_before        <= '0;
      started_only_before <= '0;
      busy_before         <= 1'b0;
      open_before         <= 1'b0;
      strict_ready_before <= '0;
      start_before        <= 1'b0;
    end else begin
      ready_before        <= ready;
      started_only_before <= started_only;
      busy_before         <= flush_busy;
      open_before         <= port_enable && !flush_busy;
      strict_ready_before <= ready & ~started_only & ~pause_once & strict;
      start_before        <= start;
    end
  end

  // Cell being read, kept beside the scheduler's own view
  logic                       in_cell;
  prio_t                      cell_prio;
  logic  [CellBytesWidth-1:0] cell_bytes;
  logic  [CellBytesWidth-1:0] cell_bytes_next;

  assign cell_bytes_next = cell_bytes + CellBytesWidth'(charge_fill) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_cell    <= 1'b0;
      cell_prio  <= '0;
      cell_bytes <= '0;
    end else if (start) begin
      in_cell    <= 1'b1;
      cell_prio  <= sched.choice_prio;
      cell_bytes <= '0;
    end else begin
      if (charge && charge_last) begin
        in_cell <= 1'b0;
      end
      if (charge) begin
        cell_bytes <= cell_bytes_next;
      end
    end
  end

  // The queue manager shows a second cell only behind a first, and a queue loses its last
  // cell only to a start of this port or to a flush relink, which happens while the port is
  // busy. The reader starts only the chosen queue and charges units only inside a cell. Unit
  // sizes, weights, pause, enable and the strict marks are free.
  always_comb begin
    if (rst_n) begin
      assume ((more & ~ready) == '0);
      assume ((ready_before & ~ready & ~started_only_before) == '0 || busy_before || flush_busy);
      assume (!start || sched.choice_valid);
      assume (!charge || in_cell);
    end
  end

  // Strict queue of the highest priority that was eligible in the previous cycle
  prio_t strict_top;

  always_comb begin
    strict_top = '0;
    for (int j = 0; j < NumPrios; j++) begin
      if (strict_ready_before[j]) strict_top = prio_t'(j);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      choice_names_eligible :
      assert (!sched.choice_valid || (ready[sched.choice_prio] && port_enable && !flush_busy &&
                                      !pause_twice[sched.choice_prio]));
      only_cell_not_named :
      assert (!(sched.choice_valid && started_only_before[sched.choice_prio]));
      strict_served_first :
      assert (strict_ready_before == '0 || !open_before || !port_enable || flush_busy ||
              (sched.choice_valid && sched.choice_prio == strict_top));

      strict_chosen : cover (start && strict[sched.choice_prio]);
      round_chosen : cover (start && !strict[sched.choice_prio] && start_before);
      strict_over_round :
      cover (sched.choice_valid && strict_ready_before != '0 && (ready & ~strict) != '0);
    end
  end

  // Helper invariants for the induction, read from inside the scheduler
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (u_sched.pause_held == pause_once);
      assert (!u_sched.choice_valid ||
              (ready_before[u_sched.choice_prio] && !started_only_before[u_sched.choice_prio] &&
               !pause_twice[u_sched.choice_prio] && open_before));
    end
  end

  // Debts, and what the pause and empty rules leave of them a cycle later
  logic                    open_now;
  deficit_t                debt          [NumPrios];
  deficit_t                charged       [NumPrios];
  deficit_t                emptied       [NumPrios];
  logic     [NumPrios-1:0] paused;
  logic     [NumPrios-1:0] empty;
  deficit_t                charged_before[NumPrios];
  deficit_t                emptied_before[NumPrios];
  logic     [NumPrios-1:0] paused_before;
  logic     [NumPrios-1:0] empty_before;
  logic     [NumPrios-1:0] strict_before;
  logic                    closed_before;
  logic     [NumPrios-1:0] credit_before;

  assign open_now = port_enable && !flush_busy;

  always_comb begin
    for (int j = 0; j < NumPrios; j++) begin
      debt[j] = u_sched.debt[j];
      charged[j] = (charge && cell_prio == prio_t'(j)) ?
          debt[j] + deficit_t'(charge_fill) + deficit_t'(1) : debt[j];
      emptied[j] = (debt[j] < 0) ? '0 : debt[j];
      paused[j] = open_now && !strict[j] && ready[j] && pause_once[j];
      empty[j] = open_now && !strict[j] && !ready[j] && !(in_cell && cell_prio == prio_t'(j)) &&
          !(start && sched.choice_prio == prio_t'(j));
    end
  end

  always_ff @(posedge clk) begin
    charged_before <= charged;
    emptied_before <= emptied;
    for (int j = 0; j < NumPrios; j++) begin
      credit_before[j] <= debt[j] < 0;
    end
    if (!rst_n) begin
      paused_before <= '0;
      empty_before  <= '0;
      strict_before <= '0;
      closed_before <= 1'b0;
    end else begin
      paused_before <= paused;
      empty_before  <= empty;
      strict_before <= strict;
      closed_before <= !open_now;
    end
  end

  for (genvar j = 0; j < NumPrios; j++) begin : g_debt
    always_ff @(posedge clk) begin
      if (rst_n) begin
        paused_debt_kept : assert (!paused_before[j] || debt[j] == charged_before[j]);
        empty_keeps_debt : assert (!empty_before[j] || debt[j] == emptied_before[j]);
        closed_port_clears : assert (!closed_before || debt[j] == '0);
        strict_holds_none : assert (!strict_before[j] || debt[j] == '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      reading_matches : assert (u_sched.reading == in_cell);
      reading_prio_matches : assert (u_sched.reading_prio == cell_prio);

      paused_with_credit : cover (paused_before[0] && debt[0] < 0);
      paused_with_debt : cover (paused_before[0] && debt[0] > 0);
      credit_dropped : cover (empty_before[0] && credit_before[0]);
      debt_kept : cover (empty_before[0] && debt[0] > 0);
    end
  end

  // The reader starts a cell only once the last unit of the one before is read, and reads no
  // cell longer than the largest MAX_LENGTH. The debt bounds rest on these rules, so only their
  // tasks assume them.
  if (ReadRules) begin : g_read_rules
    always_comb begin
      if (rst_n) begin
        assume (!start || !in_cell || (charge && charge_last));
        assume (!charge || cell_bytes_next <= CellBytesWidth'(MaxCellBytes));
      end
    end

    for (genvar j = 0; j < NumPrios; j++) begin : g_bound
      always_ff @(posedge clk) begin
        if (rst_n) begin
          deficit_in_range : assert (debt[j] >= -DeficitLimit && debt[j] <= DeficitLimit);
          weight_loaded :
          assert (u_sched.weight[j] != '0 &&
                  u_sched.weight_less_one[j] == u_sched.weight[j] - 1'b1);
          cell_debt_bounded :
          assert (!(in_cell && cell_prio == prio_t'(j)) ||
                  debt[j] <= deficit_t'(UnitBytes) + deficit_t'(cell_bytes));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        choice_debt_settled : assert (!u_sched.choice_valid || debt[u_sched.choice_prio] <= 0);
        cell_within_max_length : assert (cell_bytes <= CellBytesWidth'(MaxCellBytes));
      end
    end
  end

endmodule
