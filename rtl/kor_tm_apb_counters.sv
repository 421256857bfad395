// Global, PG and queue event counters of the traffic manager register block.
// Every cell event is decoded into hit bits and increments of the counters it touches before
// the entry register, so in the cycle the increments land a counter only gates its byte count,
// adds and saturates. The adds are split in kor_tm_event_counter to keep the 48-bit byte counts
// short enough for the clock.

module kor_tm_apb_counters
  import kor_tm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Cell events as the units raise them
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

    // Registered events for the interrupt status
    output logic cut_event,
    output logic dropped_event,
    output logic exhaust_event,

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

  // Width of the part of each counter that adds the increment
  localparam int unsigned LowWidth = 16;

  logic [NumPorts-1:0] stored;
  logic [NumPorts-1:0] dropped;
  logic [NumPorts-1:0] cut;
  logic [NumPorts-1:0] sent;

  // Increments, decoded and then registered
  logic [PairWidth-1:0] cut_cells_inc;
  logic [PairWidth-1:0] dropped_cells_inc;
  logic [PairWidth-1:0] exhaust_events_inc;
  unit_count_t flushed_cells_inc;
  logic [NumPgs-1:0] pg_cells_inc;
  logic [NumPgs-1:0] pg_dropped_inc;
  logic [NumPgs-1:0] pg_cut_inc;
  logic [NumPgs-1:0] pg_xoff_inc;
  logic [NumQueues-1:0][NumPorts-1:0] queue_stored;
  logic [NumQueues-1:0][PairWidth-1:0] queue_dropped_inc;
  logic [NumQueues-1:0][PairWidth-1:0] queue_cut_inc;
  logic [NumQueues-1:0] queue_moved;
  logic [NumQueues-1:0] queue_sent_inc;

  logic [PairWidth-1:0] cut_cells_inc_q;
  logic [PairWidth-1:0] dropped_cells_inc_q;
  logic [PairWidth-1:0] exhaust_events_inc_q;
  unit_count_t flushed_cells_inc_q;
  cell_length_t [NumPorts-1:0] in_bytes_q;
  cell_length_t [NumPorts-1:0] out_bytes_q;
  unit_count_t moved_cells_q;
  logic [NumPgs-1:0] pg_cells_inc_q;
  logic [NumPgs-1:0] pg_dropped_inc_q;
  logic [NumPgs-1:0] pg_cut_inc_q;
  logic [NumPgs-1:0] pg_xoff_inc_q;
  logic [NumPgs-1:0] pg_paused_inc_q;
  logic [NumQueues-1:0][NumPorts-1:0] queue_stored_q;
  logic [NumQueues-1:0][PairWidth-1:0] queue_dropped_inc_q;
  logic [NumQueues-1:0][PairWidth-1:0] queue_cut_inc_q;
  logic [NumQueues-1:0] queue_moved_q;
  logic [NumQueues-1:0] queue_sent_inc_q;

  // Increments after the entry register
  cell_length_t [NumPgs-1:0] pg_bytes_inc;
  logic [NumQueues-1:0][PairWidth-1:0] queue_cells_inc;
  logic [NumQueues-1:0][PairBytesWidth-1:0] queue_bytes_inc;
  unit_count_t [NumQueues-1:0] queue_flushed_inc;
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
        automatic logic hit = in_queue[port][PrioWidth-1:0] == prio_t'(prio);
        pg_cells_inc[port*NumPrios+prio]   = stored[port] && hit;
        pg_dropped_inc[port*NumPrios+prio] = dropped[port] && hit;
        pg_cut_inc[port*NumPrios+prio]     = cut[port] && hit;
      end
    end
  end

  // XOFF events count the rise of the state, and the paused increment is that state registered
  assign pg_xoff_inc = xoff & ~pg_paused_inc_q;

  // Queue increments. Stores keep one hit bit per port, because the byte counts of two cells
  // are added only after the register.
  always_comb begin
    for (int queue = 0; queue < NumQueues; queue++) begin
      queue_dropped_inc[queue] = '0;
      queue_cut_inc[queue]     = '0;
      for (int port = 0; port < NumPorts; port++) begin
        automatic logic hit = in_queue[port] == queue_t'(queue);
        queue_stored[queue][port] = stored[port] && hit;
        queue_dropped_inc[queue] = queue_dropped_inc[queue] + PairWidth'(dropped[port] && hit);
        queue_cut_inc[queue] = queue_cut_inc[queue] + PairWidth'(cut[port] && hit);
      end
      queue_moved[queue] = moved_valid && moved_queue == queue_t'(queue);
    end
  end

  // The queue of a sent cell is the egress port and the cell's priority
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int prio = 0; prio < NumPrios; prio++) begin
        queue_sent_inc[port*NumPrios+prio] = sent[port] && out_prio[port] == prio_t'(prio);
      end
    end
  end

  // Entry registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_cells_inc_q      <= '0;
      dropped_cells_inc_q  <= '0;
      exhaust_events_inc_q <= '0;
      flushed_cells_inc_q  <= '0;
      in_bytes_q           <= '0;
      out_bytes_q          <= '0;
      moved_cells_q        <= '0;
      pg_cells_inc_q       <= '0;
      pg_dropped_inc_q     <= '0;
      pg_cut_inc_q         <= '0;
      pg_xoff_inc_q        <= '0;
      pg_paused_inc_q      <= '0;
      queue_stored_q       <= '0;
      queue_dropped_inc_q  <= '0;
      queue_cut_inc_q      <= '0;
      queue_moved_q        <= '0;
      queue_sent_inc_q     <= '0;
    end else begin
      cut_cells_inc_q      <= cut_cells_inc;
      dropped_cells_inc_q  <= dropped_cells_inc;
      exhaust_events_inc_q <= exhaust_events_inc;
      flushed_cells_inc_q  <= flushed_cells_inc;
      in_bytes_q           <= in_bytes;
      out_bytes_q          <= out_bytes;
      moved_cells_q        <= moved_cells;
      pg_cells_inc_q       <= pg_cells_inc;
      pg_dropped_inc_q     <= pg_dropped_inc;
      pg_cut_inc_q         <= pg_cut_inc;
      pg_xoff_inc_q        <= pg_xoff_inc;
      pg_paused_inc_q      <= xoff;
      queue_stored_q       <= queue_stored;
      queue_dropped_inc_q  <= queue_dropped_inc;
      queue_cut_inc_q      <= queue_cut_inc;
      queue_moved_q        <= queue_moved;
      queue_sent_inc_q     <= queue_sent_inc;
    end
  end

  assign cut_event     = cut_cells_inc_q != '0;
  assign dropped_event = dropped_cells_inc_q != '0;
  assign exhaust_event = exhaust_events_inc_q != '0;

  // Byte and flush increments gated by their hit bits
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int prio = 0; prio < NumPrios; prio++) begin
        automatic int index = port * NumPrios + prio;
        pg_bytes_inc[index] = pg_cells_inc_q[index] ? in_bytes_q[port] : '0;
        queue_sent_bytes_inc[index] = queue_sent_inc_q[index] ? out_bytes_q[port] : '0;
      end
    end
    for (int queue = 0; queue < NumQueues; queue++) begin
      queue_cells_inc[queue] = PairWidth'(queue_stored_q[queue][0]) +
          PairWidth'(queue_stored_q[queue][1]);
      queue_bytes_inc[queue] = '0;
      for (int port = 0; port < NumPorts; port++) begin
        if (queue_stored_q[queue][port]) begin
          queue_bytes_inc[queue] = queue_bytes_inc[queue] + PairBytesWidth'(in_bytes_q[port]);
        end
      end
      queue_flushed_inc[queue] = queue_moved_q[queue] ? moved_cells_q : '0;
    end
  end

  // Global counters
  kor_tm_event_counter #(
      .Width   (CounterWidth),
      .IncWidth(PairWidth),
      .LowWidth(LowWidth)
  ) u_cut_cells (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(cut_cells_clear),
      .inc  (cut_cells_inc_q),
      .count(cut_cells)
  );

  kor_tm_event_counter #(
      .Width   (CounterWidth),
      .IncWidth(UnitCountWidth),
      .LowWidth(LowWidth)
  ) u_flushed_cells (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(flushed_cells_clear),
      .inc  (flushed_cells_inc_q),
      .count(flushed_cells)
  );

  kor_tm_event_counter #(
      .Width   (CounterWidth),
      .IncWidth(PairWidth),
      .LowWidth(LowWidth)
  ) u_exhaust_events (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(exhaust_events_clear),
      .inc  (exhaust_events_inc_q),
      .count(exhaust_events)
  );

  kor_tm_event_counter #(
      .Width   (CounterWidth),
      .IncWidth(PairWidth),
      .LowWidth(LowWidth)
  ) u_dropped_cells (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(dropped_cells_clear),
      .inc  (dropped_cells_inc_q),
      .count(dropped_cells)
  );

  // PG bank
  for (genvar pg = 0; pg < NumPgs; pg++) begin : g_pg
    kor_tm_event_counter #(
        .Width   (CounterWidth),
        .IncWidth(1),
        .LowWidth(LowWidth)
    ) u_cells (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(pg_cells_clear[pg]),
        .inc  (pg_cells_inc_q[pg]),
        .count(pg_cells[pg])
    );

    kor_tm_event_counter #(
        .Width   (WideCounterWidth),
        .IncWidth(CellLengthWidth),
        .LowWidth(LowWidth)
    ) u_bytes (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(pg_bytes_clear[pg]),
        .inc  (pg_bytes_inc[pg]),
        .count(pg_bytes[pg])
    );

    kor_tm_event_counter #(
        .Width   (CounterWidth),
        .IncWidth(1),
        .LowWidth(LowWidth)
    ) u_dropped (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(pg_dropped_clear[pg]),
        .inc  (pg_dropped_inc_q[pg]),
        .count(pg_dropped[pg])
    );

    kor_tm_event_counter #(
        .Width   (CounterWidth),
        .IncWidth(1),
        .LowWidth(LowWidth)
    ) u_cut (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(pg_cut_clear[pg]),
        .inc  (pg_cut_inc_q[pg]),
        .count(pg_cut[pg])
    );

    kor_tm_event_counter #(
        .Width   (CounterWidth),
        .IncWidth(1),
        .LowWidth(LowWidth)
    ) u_xoff (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(pg_xoff_clear[pg]),
        .inc  (pg_xoff_inc_q[pg]),
        .count(pg_xoff[pg])
    );

    kor_tm_event_counter #(
        .Width   (CounterWidth),
        .IncWidth(1),
        .LowWidth(LowWidth)
    ) u_paused (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(pg_paused_clear[pg]),
        .inc  (pg_paused_inc_q[pg]),
        .count(pg_paused[pg])
    );
  end

  // Queue bank
  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_queue
    kor_tm_event_counter #(
        .Width   (CounterWidth),
        .IncWidth(PairWidth),
        .LowWidth(LowWidth)
    ) u_cells (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_cells_clear[queue]),
        .inc  (queue_cells_inc[queue]),
        .count(queue_cells[queue])
    );

    kor_tm_event_counter #(
        .Width   (WideCounterWidth),
        .IncWidth(PairBytesWidth),
        .LowWidth(LowWidth)
    ) u_bytes (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_bytes_clear[queue]),
        .inc  (queue_bytes_inc[queue]),
        .count(queue_bytes[queue])
    );

    kor_tm_event_counter #(
        .Width   (CounterWidth),
        .IncWidth(PairWidth),
        .LowWidth(LowWidth)
    ) u_dropped (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_dropped_clear[queue]),
        .inc  (queue_dropped_inc_q[queue]),
        .count(queue_dropped[queue])
    );

    kor_tm_event_counter #(
        .Width   (CounterWidth),
        .IncWidth(PairWidth),
        .LowWidth(LowWidth)
    ) u_cut (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_cut_clear[queue]),
        .inc  (queue_cut_inc_q[queue]),
        .count(queue_cut[queue])
    );

    kor_tm_event_counter #(
        .Width   (CounterWidth),
        .IncWidth(UnitCountWidth),
        .LowWidth(LowWidth)
    ) u_flushed (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_flushed_clear[queue]),
        .inc  (queue_flushed_inc[queue]),
        .count(queue_flushed[queue])
    );

    kor_tm_event_counter #(
        .Width   (CounterWidth),
        .IncWidth(1),
        .LowWidth(LowWidth)
    ) u_sent (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_sent_clear[queue]),
        .inc  (queue_sent_inc_q[queue]),
        .count(queue_sent[queue])
    );

    kor_tm_event_counter #(
        .Width   (WideCounterWidth),
        .IncWidth(CellLengthWidth),
        .LowWidth(LowWidth)
    ) u_sent_bytes (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(queue_sent_bytes_clear[queue]),
        .inc  (queue_sent_bytes_inc[queue]),
        .count(queue_sent_bytes[queue])
    );
  end

endmodule
