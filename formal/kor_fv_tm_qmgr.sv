// Formal wrapper: unit places, list counts and cell order of the queue manager

module kor_fv_tm_qmgr
  import kor_tm_pkg::*;
#(
    parameter int unsigned Units = 3
) (
    input logic                      clk,
    input logic       [NumPorts-1:0] write,
    input unit_t      [NumPorts-1:0] write_unit,
    input unit_meta_t [NumPorts-1:0] write_meta,
    input owner_t     [NumPorts-1:0] write_owner,
    input list_t      [NumPorts-1:0] append_list,
    input logic                      start,
    input queue_t                    start_queue,
    input logic                      start_slot,
    input logic                      read,
    input logic                      read_slot,
    input logic       [NumPorts-1:0] flush_start,
    input logic                      pick_first,
    input logic                      pick_first_port,
    input logic                      pick_second,
    input logic                      pick_second_port
);

  // The reader holds one cell per egress port
  localparam int unsigned NumSlots = NumPorts;

  // Every place a chain of units can sit in: the cells of each list, the walker's cell, the
  // reader's cells, and each port's finished and open cell
  localparam int unsigned ListChains = NumLists * Units;
  localparam int unsigned WalkChain = ListChains;
  localparam int unsigned ReadChain = WalkChain + 1;
  localparam int unsigned DoneChain = ReadChain + NumSlots;
  localparam int unsigned OpenChain = DoneChain + NumPorts;
  localparam int unsigned NumChains = OpenChain + NumPorts;

  localparam int unsigned LengthWidth = 8;
  localparam int unsigned IndexWidth = $clog2(Units);
  localparam list_t Discard = list_t'(DiscardList);

  typedef logic [LengthWidth-1:0] length_t;

  typedef enum logic [1:0] {
    WatchIdle,
    WatchListed,
    WatchGone
  } watch_state_e;

  logic rst_n;

  initial rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  kor_tm_link_if link[NumPorts] ();
  kor_tm_queue_if queue ();
  kor_tm_lookup_if lookup ();
  kor_tm_free_if free_walk ();
  kor_tm_flush_if flush ();

  kor_tm_qmgr #(
      .Units(Units)
  ) u_qmgr (
      .clk      (clk),
      .rst_n    (rst_n),
      .link0    (link[0]),
      .link1    (link[1]),
      .queue    (queue),
      .lookup   (lookup),
      .free_walk(free_walk),
      .flush    (flush)
  );

  // Free units
  logic       [   Units-1:0] unit_free;

  // Ingress ports: the open cell being written and the finished cell waiting for its append
  logic       [NumPorts-1:0] open_valid;
  unit_t      [NumPorts-1:0] open_first;
  unit_meta_t [NumPorts-1:0] open_first_meta;
  unit_t      [NumPorts-1:0] open_prev;
  logic       [NumPorts-1:0] done_valid;
  unit_t      [NumPorts-1:0] done_first;
  unit_meta_t [NumPorts-1:0] done_first_meta;

  // Reader: the next unit to read of each cell it holds
  logic       [NumSlots-1:0] slot_valid;
  unit_t      [NumSlots-1:0] slot_unit;
  logic       [NumSlots-1:0] slot_last;
  unit_t                     read_unit;

  assign read_unit = slot_unit[read_slot];

  for (genvar p = 0; p < NumPorts; p++) begin : g_link
    assign link[p].unit_valid = write[p];
    assign link[p].unit = write_unit[p];
    assign link[p].unit_owner = write_owner[p];
    assign link[p].unit_meta = write_meta[p];
    assign link[p].link_valid = write[p] && open_valid[p];
    assign link[p].link_unit = open_prev[p];
    assign link[p].cell_valid = done_valid[p];
    assign link[p].cell_list = append_list[p];
    assign link[p].cell_first = done_first[p];
    assign link[p].cell_first_meta = done_first_meta[p];
  end

  assign queue.start = start;
  assign queue.start_queue = start_queue;
  assign lookup.unit = read_unit;
  assign flush.start = flush_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_free       <= '1;
      open_valid      <= '0;
      open_first      <= '0;
      open_first_meta <= '0;
      open_prev       <= '0;
      done_valid      <= '0;
      done_first      <= '0;
      done_first_meta <= '0;
      slot_valid      <= '0;
      slot_unit       <= '0;
      slot_last       <= '0;
    end else begin
      // Frees take effect in the next cycle, writes at once
      for (int u = 0; u < Units; u++) begin
        if ((read && read_unit == unit_t'(u)) ||
            (free_walk.valid && free_walk.unit == unit_t'(u))) begin
          unit_free[u] <= 1'b1;
        end
        for (int p = 0; p < NumPorts; p++) begin
          if (write[p] && write_unit[p] == unit_t'(u)) begin
            unit_free[u] <= 1'b0;
          end
        end
      end

      // A cell is finished by the write of its last unit and appended in the next cycle
      for (int p = 0; p < NumPorts; p++) begin
        done_valid[p] <= write[p] && write_meta[p].last;
        if (write[p]) begin
          if (write_meta[p].last) begin
            open_valid[p]      <= 1'b0;
            done_first[p]      <= open_valid[p] ? open_first[p] : write_unit[p];
            done_first_meta[p] <= open_valid[p] ? open_first_meta[p] : write_meta[p];
          end else begin
            open_valid[p] <= 1'b1;
            open_prev[p]  <= write_unit[p];
            if (!open_valid[p]) begin
              open_first[p]      <= write_unit[p];
              open_first_meta[p] <= write_meta[p];
            end
          end
        end
      end

      // The reader reads one unit a cycle and frees it. A start takes a queue's head into an
      // idle slot, or into the slot whose last unit is read in this cycle.
      if (read) begin
        slot_unit[read_slot] <= lookup.next;
        slot_last[read_slot] <= lookup.next_meta.last;
        if (slot_last[read_slot]) begin
          slot_valid[read_slot] <= 1'b0;
        end
      end
      if (start) begin
        slot_valid[start_slot] <= 1'b1;
        slot_unit[start_slot]  <= queue.head[start_queue];
        slot_last[start_slot]  <= queue.head_meta[start_queue].last;
      end
    end
  end

  // Environment rules: a port writes only a free unit of the reduced buffer, the two ports
  // never the same one, and appends to one of the 17 lists. The reader starts only a queue
  // that holds a cell, never in the cycle that queue is relinked, into a slot that is free by
  // then, and reads only a cell it holds.
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        assume (!write[p] || (write_unit[p] < unit_t'(Units) && unit_free[write_unit[p]]));
        assume (append_list[p] <= Discard);
      end
      assume (!(write[0] && write[1] && write_unit[0] == write_unit[1]));
      assume (!start || queue.ready[start_queue]);
      assume (!(start && flush.moved_valid && start_queue == flush.moved_queue));
      assume (!start || !slot_valid[start_slot] ||
              (read && read_slot == start_slot && slot_last[start_slot]));
      assume (!read || slot_valid[read_slot]);
    end
  end

  // Cells of each list, followed from the head by the cell links
  unit_t   cell_unit [NumLists][Units];
  logic    cell_last [NumLists][Units];
  logic    tail_found[NumLists];
  length_t tail_cells[NumLists];

  always_comb begin
    for (int l = 0; l < NumLists; l++) begin
      cell_unit[l][0] = u_qmgr.list_head[l];
      cell_last[l][0] = u_qmgr.list_head_meta[l].last;
      for (int k = 1; k < Units; k++) begin
        cell_unit[l][k] = u_qmgr.record_cell_next[cell_unit[l][k-1][IndexWidth-1:0]];
        cell_last[l][k] = u_qmgr.record_cell_next_meta[cell_unit[l][k-1][IndexWidth-1:0]].last;
      end
      tail_found[l] = 1'b0;
      tail_cells[l] = '0;
      for (int k = 0; k < Units; k++) begin
        if (!tail_found[l] && cell_unit[l][k] == u_qmgr.list_tail[l]) begin
          tail_found[l] = 1'b1;
          tail_cells[l] = length_t'(k + 1);
        end
      end
    end
  end

  // Units of each chain, followed by the unit links to the unit marked last, or for an open
  // cell to the unit written last. A chain is broken when it does not end within the buffer,
  // names a unit beyond it, or has a unit marked last inside an open cell.
  logic  [NumChains-1:0] chain_valid;
  unit_t                 chain_first     [NumChains];
  logic                  chain_first_last[NumChains];
  logic  [NumChains-1:0] chain_open;
  unit_t                 chain_end       [NumChains];
  unit_t                 chain_node      [NumChains] [Units];
  logic  [    Units-1:0] chain_node_valid[NumChains];
  logic  [NumChains-1:0] chain_broken;

  always_comb begin
    for (int l = 0; l < NumLists; l++) begin
      for (int k = 0; k < Units; k++) begin
        chain_valid[l*Units+k]      = unit_count_t'(k) < u_qmgr.list_count[l];
        chain_first[l*Units+k]      = cell_unit[l][k];
        chain_first_last[l*Units+k] = cell_last[l][k];
        chain_open[l*Units+k]       = 1'b0;
        chain_end[l*Units+k]        = '0;
      end
    end
    chain_valid[WalkChain]      = u_qmgr.walk_state != '0;
    chain_first[WalkChain]      = u_qmgr.walk_unit;
    chain_first_last[WalkChain] = u_qmgr.walk_last;
    chain_open[WalkChain]       = 1'b0;
    chain_end[WalkChain]        = '0;
    for (int s = 0; s < NumSlots; s++) begin
      chain_valid[ReadChain+s]      = slot_valid[s];
      chain_first[ReadChain+s]      = slot_unit[s];
      chain_first_last[ReadChain+s] = slot_last[s];
      chain_open[ReadChain+s]       = 1'b0;
      chain_end[ReadChain+s]        = '0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      chain_valid[DoneChain+p]      = done_valid[p];
      chain_first[DoneChain+p]      = done_first[p];
      chain_first_last[DoneChain+p] = done_first_meta[p].last;
      chain_open[DoneChain+p]       = 1'b0;
      chain_end[DoneChain+p]        = '0;
      chain_valid[OpenChain+p]      = open_valid[p];
      chain_first[OpenChain+p]      = open_first[p];
      chain_first_last[OpenChain+p] = open_first_meta[p].last;
      chain_open[OpenChain+p]       = 1'b1;
      chain_end[OpenChain+p]        = open_prev[p];
    end

    for (int c = 0; c < NumChains; c++) begin
      unit_t unit;
      logic  last;
      logic  ended;
      unit                = chain_first[c];
      last                = chain_first_last[c];
      ended               = !chain_valid[c];
      chain_broken[c]     = 1'b0;
      chain_node_valid[c] = '0;
      for (int j = 0; j < Units; j++) begin
        chain_node[c][j] = unit;
        if (!ended) begin
          chain_node_valid[c][j] = 1'b1;
          if (unit >= unit_t'(Units)) begin
            chain_broken[c] = 1'b1;
          end

          // An open cell has no unit marked last yet
          if (chain_open[c] && last) begin
            chain_broken[c] = 1'b1;
          end
          if (chain_open[c] ? unit == chain_end[c] : last) begin
            ended = 1'b1;
          end else begin
            last = u_qmgr.record_next_meta[unit[IndexWidth-1:0]].last;
            unit = u_qmgr.record_next[unit[IndexWidth-1:0]];
          end
        end
      end
      if (!ended) begin
        chain_broken[c] = 1'b1;
      end
    end
  end

  // Places of each unit, counted up to two: the free units, the unit the walker frees in this
  // cycle, and every chain's units
  logic [Units-1:0] placed;
  logic [Units-1:0] placed_twice;

  always_comb begin
    placed       = unit_free;
    placed_twice = '0;
    for (int u = 0; u < Units; u++) begin
      if (free_walk.valid && free_walk.unit == unit_t'(u)) begin
        placed_twice[u] = placed[u];
        placed[u]       = 1'b1;
      end
      for (int c = 0; c < NumChains; c++) begin
        for (int j = 0; j < Units; j++) begin
          if (chain_node_valid[c][j] && chain_node[c][j] == unit_t'(u)) begin
            placed_twice[u] = placed_twice[u] || placed[u];
            placed[u]       = 1'b1;
          end
        end
      end
    end
  end

  // Two watched cells, the second appended to the list of the first behind it. Each leaves
  // its list when the reader or the walker starts it, or moves to the discard list with a
  // relink of its queue.
  watch_state_e first_state;
  unit_t        first_unit;
  list_t        first_list;
  watch_state_e second_state;
  unit_t        second_unit;
  list_t        second_list;

  watch_state_e first_state_next;
  list_t        first_list_next;
  logic         first_picked;
  logic         second_picked;
  logic         first_taken;
  logic         second_taken;
  logic         first_relinked;
  logic         second_relinked;

  function automatic logic relinked(input watch_state_e state, input list_t list);
    return state == WatchListed && flush.moved_valid && list == list_t'(flush.moved_queue);
  endfunction

  // A cell leaves for good when the reader or the walker starts it
  logic  reader_took;
  unit_t reader_took_unit;
  list_t reader_took_list;
  logic  walker_took;
  unit_t walker_took_unit;

  assign reader_took = start;
  assign reader_took_unit = queue.head[start_queue];
  assign reader_took_list = list_t'(start_queue);
  assign walker_took = u_qmgr.walk_start;
  assign walker_took_unit = u_qmgr.list_head[Discard];

  assign first_picked = first_state == WatchIdle && pick_first && done_valid[pick_first_port];
  assign first_taken = first_state == WatchListed &&
      ((reader_took && first_list == reader_took_list && reader_took_unit == first_unit) ||
       (walker_took && first_list == Discard && walker_took_unit == first_unit));
  assign second_taken = second_state == WatchListed &&
      ((reader_took && second_list == reader_took_list && reader_took_unit == second_unit) ||
       (walker_took && second_list == Discard && walker_took_unit == second_unit));
  assign first_relinked = relinked(first_state, first_list) && !first_taken;
  assign second_relinked = relinked(second_state, second_list) && !second_taken;

  always_comb begin
    first_state_next = first_state;
    first_list_next  = first_list;
    if (first_picked) begin
      first_state_next = WatchListed;
      first_list_next  = pick_first_port ? append_list[1] : append_list[0];
    end else if (first_taken) begin
      first_state_next = WatchGone;
    end else if (first_relinked) begin
      first_list_next = Discard;
    end
  end

  // The second cell joins behind the first: a later append to the list the first is in, or
  // port 1's append in the cycle port 0 appends the first
  always_comb begin
    second_picked = 1'b0;
    if (second_state == WatchIdle && pick_second && done_valid[pick_second_port] &&
        first_state_next == WatchListed &&
        first_list_next == append_list[pick_second_port]) begin
      second_picked = first_state == WatchListed ||
          (first_picked && !pick_first_port && pick_second_port);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_state  <= WatchIdle;
      first_unit   <= '0;
      first_list   <= '0;
      second_state <= WatchIdle;
      second_unit  <= '0;
      second_list  <= '0;
    end else begin
      first_state <= first_state_next;
      first_list  <= first_list_next;
      if (first_picked) begin
        first_unit <= done_first[pick_first_port];
      end
      if (second_picked) begin
        second_state <= WatchListed;
        second_unit  <= done_first[pick_second_port];
        second_list  <= append_list[pick_second_port];
      end else if (second_taken) begin
        second_state <= WatchGone;
      end else if (second_relinked) begin
        second_list <= Discard;
      end
    end
  end

  // Position of each watched cell in its list
  logic    first_found;
  length_t first_position;
  logic    second_found;
  length_t second_position;

  always_comb begin
    first_found     = 1'b0;
    first_position  = '0;
    second_found    = 1'b0;
    second_position = '0;
    for (int k = 0; k < Units; k++) begin
      if (!first_found && unit_count_t'(k) < u_qmgr.list_count[first_list] &&
          cell_unit[first_list][k] == first_unit) begin
        first_found    = 1'b1;
        first_position = length_t'(k);
      end
      if (!second_found && unit_count_t'(k) < u_qmgr.list_count[second_list] &&
          cell_unit[second_list][k] == second_unit) begin
        second_found    = 1'b1;
        second_position = length_t'(k);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Every unit is in exactly one place, and every chain ends within the buffer
      unit_placed : assert (placed == '1);
      unit_placed_once : assert (placed_twice == '0);
      chains_whole : assert (chain_broken == '0);

      // Cell order of two watched cells. A watched cell stays in its list until it leaves,
      // and the second never leaves the list while the first is ahead of it there.
      watched_list_known :
      assert ((first_state == WatchIdle || first_list <= Discard) &&
              (second_state == WatchIdle || second_list <= Discard));
      first_listed : assert (first_state != WatchListed || first_found);
      second_listed : assert (second_state != WatchListed || second_found);
      second_behind_first :
      assert (!(first_state == WatchListed && second_state == WatchListed) ||
              (first_list == second_list && first_position < second_position));
      taken_in_order :
      assert (!(second_taken && first_state == WatchListed && first_list == second_list));
      second_after_first : assert (second_state == WatchIdle || first_state != WatchIdle);

      // Interesting traces
      both_appended :
      cover (link[0].cell_valid && link[1].cell_valid && append_list[0] == append_list[1]);
      started_while_appended :
      cover (start && !queue.more[start_queue] && link[0].cell_valid &&
             append_list[0] == list_t'(start_queue));
      started_while_both_appended :
      cover (start && !queue.more[start_queue] && link[0].cell_valid && link[1].cell_valid &&
             append_list[0] == list_t'(start_queue) && append_list[1] == list_t'(start_queue));
      relinked_cells : cover (flush.moved_valid && flush.moved_cells != '0);
      walked_unit : cover (free_walk.valid);
      watched_both_taken : cover (second_taken && first_state == WatchGone);
      watched_relinked : cover (first_relinked && second_relinked);
    end
  end

  // Each list's count is the number of cells linked from its head to its tail
  for (genvar l = 0; l < NumLists; l++) begin : g_list
    always_comb begin
      if (rst_n) begin
        count_is_chain :
        assert (u_qmgr.list_count[l] == '0 ||
                (tail_found[l] && unit_count_t'(tail_cells[l]) == u_qmgr.list_count[l]));
        count_flags :
        assert (u_qmgr.list_ready[l] == (u_qmgr.list_count[l] != '0) &&
                u_qmgr.list_more[l] == (u_qmgr.list_count[l] > unit_count_t'(1)));
      end
    end
  end

endmodule
