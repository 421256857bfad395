// Queue manager. We keep a record per buffer unit in flops and the 17 lists (16 queues and
// the discard list) as head, head meta, tail and cell count registers. Each cycle every list
// takes its new state from all of its events at once: a start at the head, a flush relink, and
// the appends of both ports in port order. Flushes move whole queues onto the discard list,
// and the discard walker frees that list one unit per cycle from the records alone.

module kor_tm_qmgr
  import kor_tm_pkg::*;
#(
    parameter int unsigned Units = BufferUnits
) (
    input logic                    clk,
    input logic                    rst_n,
          kor_tm_link_if.qmgr      link0,
          kor_tm_link_if.qmgr      link1,
          kor_tm_queue_if.qmgr     queue,
          kor_tm_lookup_if.records lookup,
          kor_tm_free_if.source    free_walk,
          kor_tm_flush_if.qmgr     flush
);

  // Cell link writers: the relink, port 0 and port 1
  localparam int unsigned NumCellWrites = 3;
  localparam int unsigned RelinkWrite = 0;
  localparam int unsigned Port0Write = 1;
  localparam int unsigned Port1Write = 2;

  localparam list_t Discard = list_t'(DiscardList);
  localparam prio_t LastPrio = prio_t'(NumPrios - 1);

  typedef enum logic [1:0] {
    FlushIdle,
    FlushRelink,
    FlushLast
  } flush_state_e;

  typedef enum logic {
    WalkIdle,
    WalkCell
  } walk_state_e;

  // Unit records
  owner_t       [        Units-1:0] record_owner;
  unit_t        [        Units-1:0] record_next;
  unit_meta_t   [        Units-1:0] record_next_meta;
  unit_t        [        Units-1:0] record_cell_next;
  unit_meta_t   [        Units-1:0] record_cell_next_meta;

  // List state
  unit_t                            list_head             [     NumLists];
  unit_meta_t                       list_head_meta        [     NumLists];
  unit_t                            list_tail             [     NumLists];
  unit_count_t                      list_count            [     NumLists];
  logic         [     NumLists-1:0] list_ready;
  logic         [     NumLists-1:0] list_more;

  unit_t                            queue_head            [    NumQueues];
  unit_meta_t                       queue_head_meta       [    NumQueues];
  unit_t                            queue_tail            [    NumQueues];
  unit_count_t                      queue_count           [    NumQueues];
  logic         [    NumQueues-1:0] queue_ready;
  logic         [    NumQueues-1:0] queue_more;

  unit_t                            next_head             [     NumLists];
  unit_meta_t                       next_head_meta        [     NumLists];
  unit_t                            next_tail             [     NumLists];
  unit_count_t                      next_count            [     NumLists];
  logic         [     NumLists-1:0] next_ready;
  logic         [     NumLists-1:0] next_more;

  // Events of the cycle
  list_t                            start_list;

  logic         [     NumLists-1:0] start_hit;
  logic         [     NumLists-1:0] relink_hit;
  logic         [     NumLists-1:0] append0_hit;
  logic         [     NumLists-1:0] append1_hit;
  logic         [     NumLists-1:0] kept;
  unit_t                            append0_tail;
  unit_t                            append1_tail;
  unit_t                            start_head;
  unit_t                            start_next;
  unit_meta_t                       start_next_meta;
  unit_t                            walk_next_cell;
  unit_meta_t                       walk_next_cell_meta;

  // Flush and relink
  flush_state_e                     flush_state           [     NumPorts];
  prio_t                            flush_prio            [     NumPorts];
  logic         [     NumPorts-1:0] flush_grant;
  logic                             relink_valid;
  queue_t                           relink_queue;
  logic                             moved_any;
  unit_count_t                      moved_cells;
  unit_t                            moved_head;
  unit_meta_t                       moved_head_meta;
  unit_t                            moved_tail;

  // Cell link writes
  logic         [NumCellWrites-1:0] cell_write;
  unit_t                            cell_write_unit       [NumCellWrites];
  unit_t                            cell_write_next       [NumCellWrites];
  unit_meta_t                       cell_write_next_meta  [NumCellWrites];

  // Discard walker
  walk_state_e                      walk_state;
  walk_state_e                      walk_state_next;
  unit_t                            walk_unit;
  logic                             walk_last;
  logic                             walk_start;
  logic                             free_valid;
  unit_t                            free_unit;
  owner_t                           free_owner;
  logic                             discard_busy;

  // Record lookups. Only the reader's lookup leaves the module unregistered. A start's head
  // advance (head mux, cell link lookup, head register) is the longest path of the module.
  assign lookup.next = record_next[lookup.unit];
  assign lookup.next_meta = record_next_meta[lookup.unit];
  assign lookup.owner = record_owner[lookup.unit];

  assign start_list = list_t'(queue.start_queue);

  assign start_head = queue_head[queue.start_queue];
  assign start_next = record_cell_next[start_head];
  assign start_next_meta = record_cell_next_meta[start_head];

  assign walk_next_cell = record_cell_next[list_head[Discard]];
  assign walk_next_cell_meta = record_cell_next_meta[list_head[Discard]];

  // Relinked queue. The read side never starts a cell of a queue in its relink cycle, so the
  // relink moves the queue from its registered head and keeps the start off this path.
  assign moved_cells = queue_count[relink_queue];
  assign moved_any = relink_valid && queue_ready[relink_queue];
  assign moved_head = queue_head[relink_queue];
  assign moved_head_meta = queue_head_meta[relink_queue];
  assign moved_tail = queue_tail[relink_queue];

  // Event decode
  always_comb begin
    start_hit   = '0;
    relink_hit  = '0;
    append0_hit = '0;
    append1_hit = '0;
    if (queue.start) begin
      start_hit[start_list] = 1'b1;
    end
    start_hit[Discard] = walk_start;
    if (relink_valid) begin
      relink_hit[list_t'(relink_queue)] = 1'b1;
    end
    if (link0.cell_valid) begin
      append0_hit[link0.cell_list] = 1'b1;
    end
    if (link1.cell_valid) begin
      append1_hit[link1.cell_list] = 1'b1;
    end
  end

  // Next list state
  always_comb begin
    for (int l = 0; l < NumLists; l++) begin
      unit_t       kept_head;
      unit_meta_t  kept_head_meta;
      unit_count_t kept_count;
      logic        relink_joins;
      logic        any_join;
      unit_count_t join_count;
      unit_t       join_first;
      unit_meta_t  join_first_meta;
      unit_t       join_last;

      // What stays after the start and the relink
      if (l == DiscardList) begin
        kept_head      = start_hit[l] ? walk_next_cell : list_head[l];
        kept_head_meta = start_hit[l] ? walk_next_cell_meta : list_head_meta[l];
      end else begin
        kept_head      = start_hit[l] ? start_next : list_head[l];
        kept_head_meta = start_hit[l] ? start_next_meta : list_head_meta[l];
      end
      kept[l] = !relink_hit[l] && (start_hit[l] ? list_more[l] : list_ready[l]);
      kept_count = relink_hit[l] ? '0 : list_count[l] - unit_count_t'(start_hit[l]);

      // What joins, in order
      relink_joins = l == DiscardList && moved_any;
      any_join = relink_joins || append0_hit[l] || append1_hit[l];
      join_count = (relink_joins ? moved_cells : '0) + unit_count_t'(append0_hit[l]) +
          unit_count_t'(append1_hit[l]);
      if (relink_joins) begin
        join_first      = moved_head;
        join_first_meta = moved_head_meta;
      end else if (append0_hit[l]) begin
        join_first      = link0.cell_first;
        join_first_meta = link0.cell_first_meta;
      end else begin
        join_first      = link1.cell_first;
        join_first_meta = link1.cell_first_meta;
      end
      if (append1_hit[l]) begin
        join_last = link1.cell_first;
      end else if (append0_hit[l]) begin
        join_last = link0.cell_first;
      end else begin
        join_last = moved_tail;
      end

      next_head[l]      = kept[l] ? kept_head : join_first;
      next_head_meta[l] = kept[l] ? kept_head_meta : join_first_meta;
      next_tail[l]      = any_join ? join_last : list_tail[l];
      next_count[l]     = kept_count + join_count;
      next_ready[l]     = kept[l] || any_join;
      next_more[l]      = next_count[l] > unit_count_t'(1);
    end
  end

  // Tail of the list each port appends to
  always_comb begin
    append0_tail = '0;
    append1_tail = '0;
    for (int l = 0; l < NumLists; l++) begin
      if (append0_hit[l]) begin
        append0_tail = list_tail[l];
      end
      if (append1_hit[l]) begin
        append1_tail = list_tail[l];
      end
    end
  end

  // Cell links. A cell that joins behind a list's tail is linked into that tail, or into the
  // cell joining just ahead of it. Nothing is linked into a cell started in this cycle.
  always_comb begin
    cell_write                        = '0;
    cell_write_unit[RelinkWrite]      = list_tail[Discard];
    cell_write_next[RelinkWrite]      = moved_head;
    cell_write_next_meta[RelinkWrite] = moved_head_meta;
    cell_write_unit[Port0Write]       = append0_tail;
    cell_write_next[Port0Write]       = link0.cell_first;
    cell_write_next_meta[Port0Write]  = link0.cell_first_meta;
    cell_write_unit[Port1Write]       = append1_tail;
    cell_write_next[Port1Write]       = link1.cell_first;
    cell_write_next_meta[Port1Write]  = link1.cell_first_meta;

    cell_write[RelinkWrite]           = moved_any && kept[Discard];

    if (link0.cell_valid) begin
      if (link0.cell_list == Discard && moved_any) begin
        cell_write[Port0Write]      = 1'b1;
        cell_write_unit[Port0Write] = moved_tail;
      end else begin
        cell_write[Port0Write] = |(kept & append0_hit);
      end
    end

    if (link1.cell_valid) begin
      if (link0.cell_valid && link0.cell_list == link1.cell_list) begin
        cell_write[Port1Write]      = 1'b1;
        cell_write_unit[Port1Write] = link0.cell_first;
      end else if (link1.cell_list == Discard && moved_any) begin
        cell_write[Port1Write]      = 1'b1;
        cell_write_unit[Port1Write] = moved_tail;
      end else begin
        cell_write[Port1Write] = |(kept & append1_hit);
      end
    end
  end

  // Record writes. The records are packed vectors, so synthesis builds flops and a decoder
  // for them rather than an inferred memory.
  always_ff @(posedge clk) begin
    if (link0.unit_valid) begin
      record_owner[link0.unit] <= link0.unit_owner;
    end
    if (link1.unit_valid) begin
      record_owner[link1.unit] <= link1.unit_owner;
    end
    if (link0.unit_valid && link0.link_valid) begin
      record_next[link0.link_unit]      <= link0.unit;
      record_next_meta[link0.link_unit] <= link0.unit_meta;
    end
    if (link1.unit_valid && link1.link_valid) begin
      record_next[link1.link_unit]      <= link1.unit;
      record_next_meta[link1.link_unit] <= link1.unit_meta;
    end
    for (int w = 0; w < NumCellWrites; w++) begin
      if (cell_write[w]) begin
        record_cell_next[cell_write_unit[w]]      <= cell_write_next[w];
        record_cell_next_meta[cell_write_unit[w]] <= cell_write_next_meta[w];
      end
    end
  end

  // List registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < NumLists; l++) begin
        list_head[l]      <= '0;
        list_head_meta[l] <= '0;
        list_tail[l]      <= '0;
        list_count[l]     <= '0;
      end
      list_ready <= '0;
      list_more  <= '0;
    end else begin
      for (int l = 0; l < NumLists; l++) begin
        list_head[l]      <= next_head[l];
        list_head_meta[l] <= next_head_meta[l];
        list_tail[l]      <= next_tail[l];
        list_count[l]     <= next_count[l];
      end
      list_ready <= next_ready;
      list_more  <= next_more;
    end
  end

  // Queue views and outputs
  assign queue_ready = list_ready[NumQueues-1:0];
  assign queue_more  = list_more[NumQueues-1:0];
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      queue_head[q]      = list_head[q];
      queue_head_meta[q] = list_head_meta[q];
      queue_tail[q]      = list_tail[q];
      queue_count[q]     = list_count[q];
    end
  end

  assign queue.ready = queue_ready;
  assign queue.more  = queue_more;
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      queue.head[q]      = queue_head[q];
      queue.head_meta[q] = queue_head_meta[q];
      queue.cells[q]     = queue_count[q];
    end
  end

  // Flush sequencing. Port 0 takes the relink slot first when both ports flush.
  assign flush_grant[0] = flush_state[0] == FlushRelink;
  assign flush_grant[1] = flush_state[1] == FlushRelink && !flush_grant[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        flush_state[p] <= FlushIdle;
        flush_prio[p]  <= '0;
      end
      relink_valid <= 1'b0;
      relink_queue <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        case (flush_state[p])
          FlushIdle: begin
            if (flush.start[p]) begin
              flush_state[p] <= FlushRelink;
              flush_prio[p]  <= '0;
            end
          end
          FlushRelink: begin
            if (flush_grant[p]) begin
              flush_prio[p] <= flush_prio[p] + 1'b1;
              if (flush_prio[p] == LastPrio) begin
                flush_state[p] <= FlushLast;
              end
            end
          end
          FlushLast: flush_state[p] <= FlushIdle;
          default:   flush_state[p] <= FlushIdle;
        endcase
      end
      relink_valid <= |flush_grant;
      relink_queue <= flush_grant[0] ? {1'b0, flush_prio[0]} : {1'b1, flush_prio[1]};
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      flush.busy[p] = flush_state[p] != FlushIdle;
    end
  end

  assign flush.moved_valid = relink_valid;
  assign flush.moved_queue = relink_queue;
  assign flush.moved_cells = moved_cells;
  assign flush.discard_busy = discard_busy;

  // Discard walker
  assign walk_start = (walk_state == WalkIdle || walk_last) && list_ready[Discard];
  assign walk_state_next = (walk_state == WalkCell && !walk_last) || walk_start ? WalkCell :
      WalkIdle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_state   <= WalkIdle;
      walk_unit    <= '0;
      walk_last    <= 1'b0;
      free_valid   <= 1'b0;
      free_unit    <= '0;
      free_owner   <= '0;
      discard_busy <= 1'b0;
    end else begin
      walk_state <= walk_state_next;
      if (walk_start) begin
        walk_unit <= list_head[Discard];
        walk_last <= list_head_meta[Discard].last;
      end else if (walk_state == WalkCell && !walk_last) begin
        walk_unit <= record_next[walk_unit];
        walk_last <= record_next_meta[walk_unit].last;
      end

      // The free leaves from a register, a cycle after its record lookup
      free_valid   <= walk_state == WalkCell;
      free_unit    <= walk_unit;
      free_owner   <= record_owner[walk_unit];
      discard_busy <= next_ready[Discard] || walk_state_next == WalkCell || walk_state == WalkCell;
    end
  end

  assign free_walk.valid = free_valid;
  assign free_walk.unit  = free_unit;
  assign free_walk.owner = free_owner;

endmodule
