// Global, PG and queue event counters of the traffic manager register block

module kor_tm_apb_counters
  import kor_tm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Cell events, already registered on entry
    input logic          [NumPorts-1:0] in_valid,
    input queue_t        [NumPorts-1:0] in_queue,
    input cell_length_t  [NumPorts-1:0] in_bytes,
    input cell_outcome_e [NumPorts-1:0] in_outcome,
    input logic          [NumPorts-1:0] in_exhaust,
    input logic          [NumPorts-1:0] out_valid,
    input prio_t         [NumPorts-1:0] out_prio,
    input cell_length_t  [NumPorts-1:0] out_bytes,
    input cell_outcome_e [NumPorts-1:0] out_outcome,
    input logic                         moved_valid,
    input queue_t                       moved_queue,
    input unit_count_t                  moved_cells,
    input logic          [  NumPgs-1:0] xoff,
    input logic          [  NumPgs-1:0] xoff_rise,

    // Clears by register writes
    input logic                 cut_cells_clear,
    input logic                 flushed_cells_clear,
    input logic                 exhaust_events_clear,
    input logic                 dropped_cells_clear,
    input logic [   NumPgs-1:0] pg_cells_clear,
    input logic [   NumPgs-1:0] pg_bytes_clear,
    input logic [   NumPgs-1:0] pg_dropped_clear,
    input logic [   NumPgs-1:0] pg_cut_clear,
    input logic [   NumPgs-1:0] pg_xoff_clear,
    input logic [   NumPgs-1:0] pg_paused_clear,
    input logic [NumQueues-1:0] queue_cells_clear,
    input logic [NumQueues-1:0] queue_bytes_clear,
    input logic [NumQueues-1:0] queue_dropped_clear,
    input logic [NumQueues-1:0] queue_cut_clear,
    input logic [NumQueues-1:0] queue_flushed_clear,
    input logic [NumQueues-1:0] queue_sent_clear,
    input logic [NumQueues-1:0] queue_sent_bytes_clear,

    // Counts
    output logic [CounterWidth-1:0]                       cut_cells,
    output logic [CounterWidth-1:0]                       flushed_cells,
    output logic [CounterWidth-1:0]                       exhaust_events,
    output logic [CounterWidth-1:0]                       dropped_cells,
    output logic [      NumPgs-1:0][    CounterWidth-1:0] pg_cells,
    output logic [      NumPgs-1:0][WideCounterWidth-1:0] pg_bytes,
    output logic [      NumPgs-1:0][    CounterWidth-1:0] pg_dropped,
    output logic [      NumPgs-1:0][    CounterWidth-1:0] pg_cut,
    output logic [      NumPgs-1:0][    CounterWidth-1:0] pg_xoff,
    output logic [      NumPgs-1:0][    CounterWidth-1:0] pg_paused,
    output logic [   NumQueues-1:0][    CounterWidth-1:0] queue_cells,
    output logic [   NumQueues-1:0][WideCounterWidth-1:0] queue_bytes,
    output logic [   NumQueues-1:0][    CounterWidth-1:0] queue_dropped,
    output logic [   NumQueues-1:0][    CounterWidth-1:0] queue_cut,
    output logic [   NumQueues-1:0][    CounterWidth-1:0] queue_flushed,
    output logic [   NumQueues-1:0][    CounterWidth-1:0] queue_sent,
    output logic [   NumQueues-1:0][WideCounterWidth-1:0] queue_sent_bytes
);

  // Both ports can report to one queue or to the global counts in a cycle
  localparam int unsigned PairWidth = 2;
  localparam int unsigned PairBytesWidth = CellLengthWidth + 1;

  logic [NumPorts-1:0] stored;
  logic [NumPorts-1:0] dropped;
  logic [NumPorts-1:0] cut;
  logic [NumPorts-1:0] sent;

  logic [PairWidth-1:0] cut_cells_inc;
  logic [PairWidth-1:0] dropped_cells_inc;
  logic [PairWidth-1:0] exhaust_events_inc;
  unit_count_t flushed_cells_inc;

  logic [NumPgs-1:0] pg_cells_inc;
  cell_length_t [NumPgs-1:0] pg_bytes_inc;
  logic [NumPgs-1:0] pg_dropped_inc;
  logic [NumPgs-1:0] pg_cut_inc;

  logic [NumQueues-1:0][PairWidth-1:0] queue_cells_inc;
  logic [NumQueues-1:0][PairBytesWidth-1:0] queue_bytes_inc;
  logic [NumQueues-1:0][PairWidth-1:0] queue_dropped_inc;
  logic [NumQueues-1:0][PairWidth-1:0] queue_cut_inc;
  unit_count_t [NumQueues-1:0] queue_flushed_inc;
  logic [NumQueues-1:0] queue_sent_inc;
  cell_length_t [NumQueues-1:0] queue_sent_bytes_inc;

  // Outcome decode
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      stored[port]  = in_valid[port] && in_outcome[port] == CellStored;
      dropped[port] = in_valid[port] && in_outcome[port] == CellDropped;
      cut[port]     = in_valid[port] && in_outcome[port] == CellCut;
      sent[port]    = out_valid[port] && out_outcome[port] == CellSent;
    end
  end

  // Global increments
  always_comb begin
    cut_cells_inc      = '0;
    dropped_cells_inc  = '0;
    exhaust_events_inc = '0;
    for (int port = 0; port < NumPorts; port++) begin
      cut_cells_inc      = cut_cells_inc + PairWidth'(cut[port]);
      dropped_cells_inc  = dropped_cells_inc + PairWidth'(dropped[port]);
      exhaust_events_inc = exhaust_events_inc + PairWidth'(in_exhaust[port]);
    end
    flushed_cells_inc = moved_valid ? moved_cells : '0;
  end

  // PG increments. The PG of an ingress event is its own port and the cell's priority.
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int prio = 0; prio < NumPrios; prio++) begin
        automatic int   pg = port * NumPrios + prio;
        automatic logic hit = in_queue[port][PrioWidth-1:0] == prio_t'(prio);
        pg_cells_inc[pg]   = stored[port] && hit;
        pg_bytes_inc[pg]   = stored[port] && hit ? in_bytes[port] : '0;
        pg_dropped_inc[pg] = dropped[port] && hit;
        pg_cut_inc[pg]     = cut[port] && hit;
      end
    end
  end

  // Queue increments
  always_comb begin
    for (int queue = 0; queue < NumQueues; queue++) begin
      queue_cells_inc[queue]   = '0;
      queue_bytes_inc[queue]   = '0;
      queue_dropped_inc[queue] = '0;
      queue_cut_inc[queue]     = '0;
      for (int port = 0; port < NumPorts; port++) begin
        automatic logic hit = in_queue[port] == queue_t'(queue);
        queue_cells_inc[queue] = queue_cells_inc[queue] + PairWidth'(stored[port] && hit);
        queue_dropped_inc[queue] = queue_dropped_inc[queue] + PairWidth'(dropped[port] && hit);
        queue_cut_inc[queue] = queue_cut_inc[queue] + PairWidth'(cut[port] && hit);
        if (stored[port] && hit) begin
          queue_bytes_inc[queue] = queue_bytes_inc[queue] + PairBytesWidth'(in_bytes[port]);
        end
      end
      queue_flushed_inc[queue] = moved_valid && moved_queue == queue_t'(queue) ? moved_cells : '0;
    end
  end

  // The queue of a sent cell is the egress port and the cell's priority
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int prio = 0; prio < NumPrios; prio++) begin
        automatic int   queue = port * NumPrios + prio;
        automatic logic hit = sent[port] && out_prio[port] == prio_t'(prio);
        queue_sent_inc[queue]       = hit;
        queue_sent_bytes_inc[queue] = hit ? out_bytes[port] : '0;
      end
    end
  end

  // Global counters
  kor_sat_counter #(
      .Width   (CounterWidth),
      .IncWidth(PairWidth)
  ) u_cut_cells (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(cut_cells_clear),
      .inc  (cut_cells_inc),
      .count(cut_cells)
  );

  kor_sat_counter #(
      .Width   (CounterWidth),
      .IncWidth(UnitCountWidth)
  ) u_flushed_cells (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(flushed_cells_clear),
      .inc  (flushed_cells_inc),
      .count(flushed_cells)
  );

  kor_sat_counter #(
      .Width   (CounterWidth),
      .IncWidth(PairWidth)
  ) u_exhaust_events (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(exhaust_events_clear),
      .inc  (exhaust_events_inc),
      .count(exhaust_events)
  );

  kor_sat_counter #(
      .Width   (CounterWidth),
      .IncWidth(PairWidth)
  ) u_dropped_cells (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(dropped_cells_clear),
      .inc  (dropped_cells_inc),
      .count(dropped_cells)
  );

  // PG bank
  for (genvar pg = 0; pg < NumPgs; pg++) begin : g_pg
    kor_sat_counter #(
        .Width   (CounterWidth),
        .IncWidth(1)
    ) u_cells (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(pg_cells_clear[pg]),
        .inc  (pg_cells_inc[pg]),
        .count(pg_cells[pg])
    );

    kor_sat_counter #(
        .Width   (WideCounterWidth),
        .IncWidth(CellLengthWidth)
    ) u_bytes (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(pg_bytes_clear[pg]),
        .inc  (pg_bytes_inc[pg]),
        .count(pg_bytes[pg])
    );

    kor_sat_counter #(
        .Width   (CounterWidth),
        .IncWidth(1)
    ) u_dropped (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(pg_dropped_clear[pg]),
        .inc  (pg_dropped_inc[pg]),
        .count(pg_dropped[pg])
    );

    kor_sat_counter #(
        .Width   (CounterWidth),
        .IncWidth(1)
    ) u_cut (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(pg_cut_clear[pg]),
        .inc  (pg_cut_inc[pg]),
        .count(pg_cut[pg])
    );

    kor_sat_counter #(
        .Width   (CounterWidth),
        .IncWidth(1)
    ) u_xoff (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(pg_xoff_clear[pg]),
        .inc  (xoff_rise[pg]),
        .count(pg_xoff[pg])
    );

    kor_sat_counter #(
        .Width   (CounterWidth),
        .IncWidth(1)
    ) u_paused (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(pg_paused_clear[pg]),
        .inc  (xoff[pg]),
        .count(pg_paused[pg])
    );
  end

  // Queue bank
  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_queue
    kor_sat_counter #(
        .Width   (CounterWidth),
        .IncWidth(PairWidth)
    ) u_cells (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_cells_clear[queue]),
        .inc  (queue_cells_inc[queue]),
        .count(queue_cells[queue])
    );

    kor_sat_counter #(
        .Width   (WideCounterWidth),
        .IncWidth(PairBytesWidth)
    ) u_bytes (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_bytes_clear[queue]),
        .inc  (queue_bytes_inc[queue]),
        .count(queue_bytes[queue])
    );

    kor_sat_counter #(
        .Width   (CounterWidth),
        .IncWidth(PairWidth)
    ) u_dropped (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_dropped_clear[queue]),
        .inc  (queue_dropped_inc[queue]),
        .count(queue_dropped[queue])
    );

    kor_sat_counter #(
        .Width   (CounterWidth),
        .IncWidth(PairWidth)
    ) u_cut (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_cut_clear[queue]),
        .inc  (queue_cut_inc[queue]),
        .count(queue_cut[queue])
    );

    kor_sat_counter #(
        .Width   (CounterWidth),
        .IncWidth(UnitCountWidth)
    ) u_flushed (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_flushed_clear[queue]),
        .inc  (queue_flushed_inc[queue]),
        .count(queue_flushed[queue])
    );

    kor_sat_counter #(
        .Width   (CounterWidth),
        .IncWidth(1)
    ) u_sent (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_sent_clear[queue]),
        .inc  (queue_sent_inc[queue]),
        .count(queue_sent[queue])
    );

    kor_sat_counter #(
        .Width   (WideCounterWidth),
        .IncWidth(CellLengthWidth)
    ) u_sent_bytes (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_sent_bytes_clear[queue]),
        .inc  (queue_sent_bytes_inc[queue]),
        .count(queue_sent_bytes[queue])
    );
  end

endmodule
