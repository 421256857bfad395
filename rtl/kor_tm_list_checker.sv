// Places of every unit and order of every list, against a reference of the queue manager

module kor_tm_list_checker
  import kor_tm_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          link0_unit_valid,
    input unit_t                         link0_unit,
    input logic                          link0_link_valid,
    input unit_t                         link0_link_unit,
    input logic                          link0_cell_valid,
    input list_t                         link0_cell_list,
    input unit_t                         link0_cell_first,
    input logic                          link1_unit_valid,
    input unit_t                         link1_unit,
    input logic                          link1_link_valid,
    input unit_t                         link1_link_unit,
    input logic                          link1_cell_valid,
    input list_t                         link1_cell_list,
    input unit_t                         link1_cell_first,
    input logic                          start,
    input queue_t                        start_queue,
    input unit_t                         start_head,
    input logic                          read_valid,
    input unit_t                         read_unit,
    input logic                          free_read_valid,
    input unit_t                         free_read_unit,
    input logic                          free_walk_valid,
    input unit_t                         free_walk_unit,
    input logic                          moved_valid,
    input queue_t                        moved_queue,
    input unit_count_t                   moved_cells,
    input logic                          walk_start,
    input unit_t                         list_head       [NumLists],
    input unit_t                         list_tail       [NumLists],
    input unit_count_t                   list_count      [NumLists],
    input unit_t       [BufferUnits-1:0] record_cell_next
);

  localparam list_t Discard = list_t'(DiscardList);

  // Simulation only. Each cell gets a slot of the reference while any unit of it is held, and
  // a unit's place is its cell's place.
  typedef enum logic [2:0] {
    PlaceFree,
    PlaceIngress0,
    PlaceIngress1,
    PlaceListed,
    PlaceRead,
    PlaceWalked
  } place_e;

  logic        unit_free  [BufferUnits];
  int unsigned unit_slot  [BufferUnits];
  place_e      slot_place [BufferUnits];
  unit_t       slot_first [BufferUnits];
  int unsigned slot_units [BufferUnits];
  int unsigned idle_slots [          $];

  // Cells of each list, head first, as slots
  int unsigned listed     [   NumLists] [$];
  unit_t       listed_head[   NumLists];
  unit_count_t listed_size[   NumLists];

  function automatic place_e place_of(input unit_t unit);
    return unit_free[unit] ? PlaceFree : slot_place[unit_slot[unit]];
  endfunction


  // Each list's count is the number of cells linked from its head to its tail. We walk one
  // list a cycle, in turn, to keep the cost of a long list down. The walk comes first in the
  // reference's own process, so it sees the reference and the lists as they were before the
  // edge in every simulator.
  list_t       chain_list;
  list_t       checked_list;
  logic        chain_checked;
  logic        chain_reached_tail;
  logic        chain_in_order;
  unit_count_t chain_count;

  // Reference updates, in the order the queue manager takes the events of one cycle. A slot
  // freed in this cycle goes to the back of the idle slots, so it is not taken again at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_slots.delete();
      for (int u = 0; u < BufferUnits; u++) begin
        unit_free[u]  <= 1'b1;
        unit_slot[u]  <= 0;
        slot_place[u] <= PlaceFree;
        slot_units[u] <= 0;
        idle_slots.push_back(u);
      end
      for (int l = 0; l < NumLists; l++) begin
        listed[l].delete();
      end
      chain_list    <= '0;
      chain_checked <= 1'b0;
    end else begin
      unit_t chain_unit;
      logic  reached;
      logic  ordered;

      // List walk
      chain_unit = list_head[chain_list];
      reached    = list_count[chain_list] == '0;
      ordered    = listed[chain_list].size() == int'(list_count[chain_list]);
      for (int k = 0; k < int'(list_count[chain_list]); k++) begin
        if (k != 0) begin
          chain_unit = record_cell_next[chain_unit];
        end
        if (ordered && slot_first[listed[chain_list][k]] != chain_unit) begin
          ordered = 1'b0;
        end
        if (chain_unit == list_tail[chain_list]) begin
          reached = k == int'(list_count[chain_list]) - 1;
          break;
        end
      end
      chain_checked      <= 1'b1;
      checked_list       <= chain_list;
      chain_reached_tail <= reached;
      chain_in_order     <= ordered;
      chain_count        <= list_count[chain_list];
      chain_list         <= chain_list == Discard ? '0 : chain_list + 1'b1;

      // Frees
      if (free_read_valid) begin
        unit_free[free_read_unit] <= 1'b1;
        slot_units[unit_slot[free_read_unit]] <= slot_units[unit_slot[free_read_unit]] - 1;
        if (slot_units[unit_slot[free_read_unit]] == 1) begin
          slot_place[unit_slot[free_read_unit]] <= PlaceFree;
          idle_slots.push_back(unit_slot[free_read_unit]);
        end
      end
      if (free_walk_valid) begin
        unit_free[free_walk_unit] <= 1'b1;
        slot_units[unit_slot[free_walk_unit]] <= slot_units[unit_slot[free_walk_unit]] - 1;
        if (slot_units[unit_slot[free_walk_unit]] == 1) begin
          slot_place[unit_slot[free_walk_unit]] <= PlaceFree;
          idle_slots.push_back(unit_slot[free_walk_unit]);
        end
      end

      // Starts, the relink and the appends
      if (start && listed[list_t'(start_queue)].size() != 0) begin
        slot_place[listed[list_t'(start_queue)][0]] <= PlaceRead;
        void'(listed[list_t'(start_queue)].pop_front());
      end
      if (walk_start && listed[Discard].size() != 0) begin
        slot_place[listed[Discard][0]] <= PlaceWalked;
        void'(listed[Discard].pop_front());
      end
      if (moved_valid) begin
        while (listed[list_t'(moved_queue)].size() != 0) begin
          listed[Discard].push_back(listed[list_t'(moved_queue)].pop_front());
        end
      end
      if (link0_cell_valid) begin
        slot_place[unit_slot[link0_cell_first]] <= PlaceListed;
        listed[link0_cell_list].push_back(unit_slot[link0_cell_first]);
      end
      if (link1_cell_valid) begin
        slot_place[unit_slot[link1_cell_first]] <= PlaceListed;
        listed[link1_cell_list].push_back(unit_slot[link1_cell_first]);
      end

      // Unit writes. The first unit of a cell takes an idle slot.
      if (link0_unit_valid) begin
        unit_free[link0_unit] <= 1'b0;
        if (link0_link_valid) begin
          unit_slot[link0_unit] <= unit_slot[link0_link_unit];
          slot_units[unit_slot[link0_link_unit]] <= slot_units[unit_slot[link0_link_unit]] + 1;
        end else begin
          unit_slot[link0_unit]     <= idle_slots[0];
          slot_place[idle_slots[0]] <= PlaceIngress0;
          slot_first[idle_slots[0]] <= link0_unit;
          slot_units[idle_slots[0]] <= 1;
          void'(idle_slots.pop_front());
        end
      end
      if (link1_unit_valid) begin
        unit_free[link1_unit] <= 1'b0;
        if (link1_link_valid) begin
          unit_slot[link1_unit] <= unit_slot[link1_link_unit];
          slot_units[unit_slot[link1_link_unit]] <= slot_units[unit_slot[link1_link_unit]] + 1;
        end else begin
          unit_slot[link1_unit]     <= idle_slots[0];
          slot_place[idle_slots[0]] <= PlaceIngress1;
          slot_first[idle_slots[0]] <= link1_unit;
          slot_units[idle_slots[0]] <= 1;
          void'(idle_slots.pop_front());
        end
      end
    end

    // Oldest cell of each list, as the assertions of the next cycle see it
    for (int l = 0; l < NumLists; l++) begin
      listed_size[l] <= unit_count_t'(listed[l].size());
      listed_head[l] <= listed[l].size() != 0 ? slot_first[listed[l][0]] : '0;
    end
  end

  // Places of the units that move in this cycle
  place_e read_place;
  place_e free_read_place;
  place_e free_walk_place;
  place_e write0_place;
  place_e write1_place;
  place_e link0_place;
  place_e link1_place;
  place_e append0_place;
  place_e append1_place;
  logic   append0_first;
  logic   append1_first;

  always_comb begin
    read_place      = place_of(read_unit);
    free_read_place = place_of(free_read_unit);
    free_walk_place = place_of(free_walk_unit);
    write0_place    = place_of(link0_unit);
    write1_place    = place_of(link1_unit);
    link0_place     = place_of(link0_link_unit);
    link1_place     = place_of(link1_link_unit);
    append0_place   = place_of(link0_cell_first);
    append1_place   = place_of(link1_cell_first);
    append0_first   = slot_first[unit_slot[link0_cell_first]] == link0_cell_first;
    append1_first   = slot_first[unit_slot[link1_cell_first]] == link1_cell_first;
  end

  // Every unit is in exactly one place: each unit leaves only the place the reference holds
  // it in
  write0_takes_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      link0_unit_valid |-> write0_place == PlaceFree)
  else $error("port 0 wrote unit %0d, held as %s", link0_unit, write0_place.name());

  write1_takes_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      link1_unit_valid |-> write1_place == PlaceFree &&
      !(link0_unit_valid && link0_unit == link1_unit))
  else $error("port 1 wrote unit %0d, held as %s", link1_unit, write1_place.name());

  link0_in_own_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      link0_unit_valid && link0_link_valid |-> link0_place == PlaceIngress0)
  else $error("port 0 linked into unit %0d, held as %s", link0_link_unit, link0_place.name());

  link1_in_own_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      link1_unit_valid && link1_link_valid |-> link1_place == PlaceIngress1)
  else $error("port 1 linked into unit %0d, held as %s", link1_link_unit, link1_place.name());

  append0_of_received :
  assert property (@(posedge clk) disable iff (!rst_n)
      link0_cell_valid |-> append0_place == PlaceIngress0 && append0_first)
  else $error("port 0 appended unit %0d, held as %s", link0_cell_first, append0_place.name());

  append1_of_received :
  assert property (@(posedge clk) disable iff (!rst_n)
      link1_cell_valid |-> append1_place == PlaceIngress1 && append1_first)
  else $error("port 1 appended unit %0d, held as %s", link1_cell_first, append1_place.name());

  read_of_started :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> read_place == PlaceRead)
  else $error("reader read unit %0d, held as %s", read_unit, read_place.name());

  read_frees_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_read_valid |-> free_read_place == PlaceRead)
  else $error("reader freed unit %0d, held as %s", free_read_unit, free_read_place.name());

  walker_frees_walked :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_walk_valid |-> free_walk_place == PlaceWalked)
  else $error("walker freed unit %0d, held as %s", free_walk_unit, free_walk_place.name());

  // Cells leave each list in the order they joined it, each once
  start_takes_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) start |->
      listed_size[list_t'(start_queue)] != '0 && start_head == listed_head[list_t'(start_queue)])
  else
    $error(
        "reader started unit %0d of queue %0d, oldest cell %0d",
        start_head,
        start_queue,
        listed_head[list_t'(start_queue)]
    );

  walk_takes_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |->
      listed_size[Discard] != '0 && list_head[Discard] == listed_head[Discard])
  else
    $error(
        "walker started unit %0d, oldest discarded cell %0d",
        list_head[Discard],
        listed_head[Discard]
    );

  moved_as_listed :
  assert property (@(posedge clk) disable iff (!rst_n) moved_valid |->
      moved_cells == listed_size[list_t'(moved_queue)] -
      unit_count_t'(start && start_queue == moved_queue))
  else $error("queue %0d moved %0d cells", moved_queue, moved_cells);

  count_is_chain :
  assert property (@(posedge clk) disable iff (!rst_n) chain_checked |-> chain_reached_tail)
  else
    $error(
        "list %0d: %0d cells counted, not the cells from head to tail", checked_list, chain_count
    );

  chain_as_listed :
  assert property (@(posedge clk) disable iff (!rst_n) chain_checked |-> chain_in_order)
  else $error("list %0d: cells from head to tail differ from the cells appended", checked_list);

endmodule

bind kor_tm kor_tm_list_checker u_list_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .link0_unit_valid(link0_if.unit_valid),
    .link0_unit      (link0_if.unit),
    .link0_link_valid(link0_if.link_valid),
    .link0_link_unit (link0_if.link_unit),
    .link0_cell_valid(link0_if.cell_valid),
    .link0_cell_list (link0_if.cell_list),
    .link0_cell_first(link0_if.cell_first),
    .link1_unit_valid(link1_if.unit_valid),
    .link1_unit      (link1_if.unit),
    .link1_link_valid(link1_if.link_valid),
    .link1_link_unit (link1_if.link_unit),
    .link1_cell_valid(link1_if.cell_valid),
    .link1_cell_list (link1_if.cell_list),
    .link1_cell_first(link1_if.cell_first),
    .start           (queue_if.start),
    .start_queue     (queue_if.start_queue),
    .start_head      (queue_if.head[queue_if.start_queue]),
    .read_valid      (read_if.valid),
    .read_unit       (read_if.unit),
    .free_read_valid (free_read_if.valid),
    .free_read_unit  (free_read_if.unit),
    .free_walk_valid (free_walk_if.valid),
    .free_walk_unit  (free_walk_if.unit),
    .moved_valid     (flush_if.moved_valid),
    .moved_queue     (flush_if.moved_queue),
    .moved_cells     (flush_if.moved_cells),
    .walk_start      (u_qmgr.walk_start),
    .list_head       (u_qmgr.list_head),
    .list_tail       (u_qmgr.list_tail),
    .list_count      (u_qmgr.list_count),
    .record_cell_next(u_qmgr.record_cell_next)
);
