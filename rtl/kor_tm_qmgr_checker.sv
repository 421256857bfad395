// Assertions on the queue manager's lists, cell links, flush relinks and discard walker

module kor_tm_qmgr_checker
  import kor_tm_pkg::*;
#(
    parameter int unsigned NumCellWrites = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            link0_unit_valid,
    input unit_t                           link0_unit,
    input owner_t                          link0_unit_owner,
    input unit_meta_t                      link0_unit_meta,
    input logic                            link0_link_valid,
    input unit_t                           link0_link_unit,
    input logic                            link0_cell_valid,
    input list_t                           link0_cell_list,
    input unit_t                           link0_cell_first,
    input unit_meta_t                      link0_cell_first_meta,
    input logic                            link1_unit_valid,
    input unit_t                           link1_unit,
    input owner_t                          link1_unit_owner,
    input unit_meta_t                      link1_unit_meta,
    input logic                            link1_link_valid,
    input unit_t                           link1_link_unit,
    input logic                            link1_cell_valid,
    input list_t                           link1_cell_list,
    input unit_t                           link1_cell_first,
    input unit_meta_t                      link1_cell_first_meta,
    input logic                            start,
    input queue_t                          start_queue,
    input unit_t                           list_head            [     NumLists],
    input unit_meta_t                      list_head_meta       [     NumLists],
    input unit_t                           list_tail            [     NumLists],
    input unit_count_t                     list_count           [     NumLists],
    input logic        [     NumLists-1:0] list_ready,
    input logic        [     NumLists-1:0] list_more,
    input logic        [     NumLists-1:0] start_hit,
    input logic        [NumCellWrites-1:0] cell_write,
    input unit_t                           cell_write_unit      [NumCellWrites],
    input logic                            walk_cell,
    input unit_t                           walk_unit,
    input logic                            walk_last,
    input logic                            walk_start,
    input logic                            free_valid,
    input unit_t                           free_unit,
    input owner_t                          free_owner,
    input logic        [     NumPorts-1:0] flush_start,
    input logic        [     NumPorts-1:0] flush_busy,
    input logic                            moved_valid,
    input queue_t                          moved_queue,
    input unit_count_t                     moved_cells,
    input logic                            discard_busy
);

  localparam list_t Discard = list_t'(DiscardList);

  // Shadow of what the ports wrote, to compare the design's own copies against
  owner_t     written_owner[BufferUnits];
  unit_meta_t written_meta [BufferUnits];
  prio_t      expected_prio[   NumPorts];

  always_ff @(posedge clk) begin
    if (link0_unit_valid) begin
      written_owner[link0_unit] <= link0_unit_owner;
      written_meta[link0_unit]  <= link0_unit_meta;
    end
    if (link1_unit_valid) begin
      written_owner[link1_unit] <= link1_unit_owner;
      written_meta[link1_unit]  <= link1_unit_meta;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!rst_n || !flush_busy[p]) begin
        expected_prio[p] <= '0;
      end else if (moved_valid && moved_queue[QueueWidth-1] == 1'(p)) begin
        expected_prio[p] <= expected_prio[p] + 1'b1;
      end
    end
  end

  // Inputs from the ports and the reader
  appends_name_a_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!link0_cell_valid || link0_cell_list <= Discard) &&
      (!link1_cell_valid || link1_cell_list <= Discard))
  else $error("cell appended to list beyond the discard list");

  start_of_ready_queue :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> list_ready[list_t'(start_queue)])
  else $error("start of queue %0d, which holds no cell", start_queue);

  no_start_in_own_relink :
  assert property (@(posedge clk) disable iff (!rst_n)
      moved_valid |-> !(start && start_queue == moved_queue))
  else $error("start of queue %0d in the cycle of its relink", start_queue);

  append0_meta_as_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      link0_cell_valid |-> link0_cell_first_meta == written_meta[link0_cell_first])
  else $error("port 0 appended unit %0d with a meta other than its own", link0_cell_first);

  append1_meta_as_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      link1_cell_valid |-> link1_cell_first_meta == written_meta[link1_cell_first])
  else $error("port 1 appended unit %0d with a meta other than its own", link1_cell_first);

  link_writers_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      link0_unit_valid && link1_unit_valid |-> link0_unit != link1_unit)
  else $error("both ports write unit %0d", link0_unit);

  // List state
  for (genvar l = 0; l < NumLists; l++) begin : g_list
    count_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        list_ready[l] == (list_count[l] != '0) && list_more[l] == (list_count[l] > 1))
    else $error("list %0d flags do not match its count %0d", l, list_count[l]);

    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) list_count[l] <= unit_count_t'(BufferUnits))
    else $error("list %0d count %0d past the buffer", l, list_count[l]);

    start_not_below_zero :
    assert property (@(posedge clk) disable iff (!rst_n) start_hit[l] |-> list_count[l] != '0)
    else $error("list %0d started while empty", l);

    single_cell_head_is_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        list_count[l] == 1 |-> list_head[l] == list_tail[l])
    else
      $error(
          "list %0d holds one cell but head %0d and tail %0d differ", l, list_head[l], list_tail[l]
      );

    several_cells_head_not_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        list_more[l] |-> list_head[l] != list_tail[l])
    else $error("list %0d holds several cells with head equal to tail", l);

    head_meta_as_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        list_ready[l] |-> list_head_meta[l] == written_meta[list_head[l]])
    else $error("list %0d head meta differs from the meta written with unit %0d", l, list_head[l]);

    not_walked_while_listed :
    assert property (@(posedge clk) disable iff (!rst_n) list_ready[l] && walk_cell |->
        walk_unit != list_head[l] && walk_unit != list_tail[l])
    else $error("walker holds unit %0d of list %0d", walk_unit, l);
  end

  // Cell links
  for (genvar w = 0; w < NumCellWrites; w++) begin : g_write
    no_link_into_freed_unit :
    assert property (@(posedge clk) disable iff (!rst_n)
        cell_write[w] && free_valid |-> cell_write_unit[w] != free_unit)
    else $error("cell link written into unit %0d as the walker frees it", free_unit);

    no_link_into_walked_unit :
    assert property (@(posedge clk) disable iff (!rst_n)
        cell_write[w] && walk_cell |-> cell_write_unit[w] != walk_unit)
    else $error("cell link written into unit %0d held by the walker", walk_unit);

    for (genvar v = w + 1; v < NumCellWrites; v++) begin : g_other
      writes_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          cell_write[w] && cell_write[v] |-> cell_write_unit[w] != cell_write_unit[v])
      else $error("two cell links written into unit %0d", cell_write_unit[w]);
    end
  end

  unit_link_not_into_freed_unit :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |->
      !(link0_unit_valid && link0_link_valid && link0_link_unit == free_unit) &&
      !(link1_unit_valid && link1_link_valid && link1_link_unit == free_unit))
  else $error("unit link written into unit %0d as the walker frees it", free_unit);

  // Discard walker
  walker_starts_listed_cell :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> list_ready[Discard])
  else $error("walker started an empty discard list");

  walker_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_cell && walk_last && list_ready[Discard] |-> walk_start)
  else $error("walker idles between cells with the discard list not empty");

  walker_one_unit_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_cell |=> free_valid && free_unit == $past(
      walk_unit
  ))
  else $error("walker did not free its unit in the next cycle");

  walker_frees_only_walked :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> $past(walk_cell))
  else $error("walker freed a unit it did not hold");

  walker_owner_as_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> free_owner == written_owner[free_unit])
  else
    $error(
        "walker freed unit %0d with owner %0h, written as %0h",
        free_unit,
        free_owner,
        written_owner[free_unit]
    );

  discard_busy_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_busy == (list_ready[Discard] || walk_cell || free_valid))
  else
    $error(
        "discard busy is %0d while the discard list or the walker holds a unit: %0d",
        discard_busy,
        list_ready[Discard] || walk_cell || free_valid
    );

  // Flush relinks
  moved_not_below_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      moved_valid |-> moved_cells <= list_count[list_t'(moved_queue)])
  else
    $error(
        "queue %0d moves %0d cells of %0d",
        moved_queue,
        moved_cells,
        list_count[list_t'(moved_queue)]
    );

  moved_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) moved_valid |->
      moved_cells == list_count[list_t'(moved_queue)])
  else $error("queue %0d moved count %0d does not match its list", moved_queue, moved_cells);

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    relink_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        moved_valid && moved_queue[QueueWidth-1] == 1'(p) |-> flush_busy[p] && $past(
        flush_busy[p]
    ))
    else $error("queue %0d relinked outside its port's flush", moved_queue);

    flush_rises_after_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush_start[p] && !flush_busy[p] |=> flush_busy[p])
    else $error("flush of port %0d did not start", p);

    flush_holds_without_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flush_busy[p] && !flush_start[p] |=> !flush_busy[p])
    else $error("flush of port %0d began without a command", p);

    relinks_in_priority_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        moved_valid && moved_queue[QueueWidth-1] == 1'(p) |->
        moved_queue[PrioWidth-1:0] == expected_prio[p])
    else $error("port %0d relinked priority %0d out of order", p, moved_queue[PrioWidth-1:0]);

    flush_ends_after_last_relink :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        flush_busy[p]
    ) |-> $past(
        moved_valid && moved_queue == {1'(p), 3'd7}
    ))
    else $error("flush of port %0d ended before its last queue moved", p);

    last_relink_ends_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        moved_valid && moved_queue == {1'(p), 3'd7} |=> !flush_busy[p])
    else $error("flush of port %0d did not end after its last queue moved", p);
  end

endmodule

bind kor_tm_qmgr kor_tm_qmgr_checker #(
    .NumCellWrites(NumCellWrites)
) u_qmgr_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .link0_unit_valid     (link0.unit_valid),
    .link0_unit           (link0.unit),
    .link0_unit_owner     (link0.unit_owner),
    .link0_unit_meta      (link0.unit_meta),
    .link0_link_valid     (link0.link_valid),
    .link0_link_unit      (link0.link_unit),
    .link0_cell_valid     (link0.cell_valid),
    .link0_cell_list      (link0.cell_list),
    .link0_cell_first     (link0.cell_first),
    .link0_cell_first_meta(link0.cell_first_meta),
    .link1_unit_valid     (link1.unit_valid),
    .link1_unit           (link1.unit),
    .link1_unit_owner     (link1.unit_owner),
    .link1_unit_meta      (link1.unit_meta),
    .link1_link_valid     (link1.link_valid),
    .link1_link_unit      (link1.link_unit),
    .link1_cell_valid     (link1.cell_valid),
    .link1_cell_list      (link1.cell_list),
    .link1_cell_first     (link1.cell_first),
    .link1_cell_first_meta(link1.cell_first_meta),
    .start                (queue.start),
    .start_queue          (queue.start_queue),
    .list_head            (list_head),
    .list_head_meta       (list_head_meta),
    .list_tail            (list_tail),
    .list_count           (list_count),
    .list_ready           (list_ready),
    .list_more            (list_more),
    .start_hit            (start_hit),
    .cell_write           (cell_write),
    .cell_write_unit      (cell_write_unit),
    .walk_cell            (walk_state == WalkCell),
    .walk_unit            (walk_unit),
    .walk_last            (walk_last),
    .walk_start           (walk_start),
    .free_valid           (free_walk.valid),
    .free_unit            (free_walk.unit),
    .free_owner           (free_walk.owner),
    .flush_start          (flush.start),
    .flush_busy           (flush.busy),
    .moved_valid          (flush.moved_valid),
    .moved_queue          (flush.moved_queue),
    .moved_cells          (flush.moved_cells),
    .discard_busy         (flush.discard_busy)
);
