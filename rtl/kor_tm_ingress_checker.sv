// Sink rules, admission, unit writes and cell outcomes of one ingress port. We rebuild each
// cell's length and cut from the accepted beats and compare every append and event with it.

module kor_tm_ingress_checker #(
    parameter bit Port = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic tvalid,
    input logic tready,
    input logic tlast,
    input logic [kor_tm_pkg::BeatBytes-1:0] tkeep,
    input logic tdest,
    input kor_tm_pkg::prio_t tuser,
    input kor_tm_pkg::cell_length_t max_length,
    input kor_tm_pkg::pg_cfg_t pg[kor_tm_pkg::NumPgs],
    input logic accept,
    input logic request,
    input logic request_dest,
    input kor_tm_pkg::prio_t request_prio,
    input logic decision_valid,
    input logic decision_admit,
    input logic [kor_tm_pkg::NumPrios-1:0] unit_allowed,
    input logic charge,
    input kor_tm_pkg::owner_t charge_owner,
    input logic alloc_request,
    input logic alloc_grant,
    input kor_tm_pkg::unit_t alloc_unit,
    input logic write_valid,
    input kor_tm_pkg::unit_t write_unit,
    input logic unit_valid,
    input kor_tm_pkg::unit_t unit,
    input kor_tm_pkg::owner_t unit_owner,
    input kor_tm_pkg::unit_meta_t unit_meta,
    input logic link_valid,
    input kor_tm_pkg::unit_t link_unit,
    input logic cell_valid,
    input kor_tm_pkg::list_t cell_list,
    input kor_tm_pkg::unit_t cell_first,
    input logic cell_first_last,
    input logic event_valid,
    input kor_tm_pkg::owner_t event_owner,
    input kor_tm_pkg::cell_length_t event_bytes,
    input kor_tm_pkg::cell_outcome_e event_outcome,
    input logic event_exhaust,
    input logic [1:0] slot_count,
    input logic half,
    input logic first_beat,
    input logic [2:0] drop_count
);

  import kor_tm_pkg::*;

  localparam int unsigned Depth = 8;
  localparam int unsigned IndexWidth = 3;
  localparam int unsigned SumWidth = CellLengthWidth + 1;

  typedef logic [SumWidth-1:0] sum_t;

  typedef struct packed {
    owner_t owner;
    sum_t   total;
    sum_t   stored;
    logic   cut;
    logic   lossless;
  } cell_t;

  typedef struct packed {
    owner_t owner;
    sum_t   stored;
    logic   cut;
  } stored_cell_t;

  typedef struct packed {
    owner_t owner;
    sum_t   total;
  } dropped_cell_t;

  typedef logic [IndexWidth:0] seq_t;

  function automatic cell_length_t clip(input sum_t bytes);
    return (bytes > sum_t'({CellLengthWidth{1'b1}})) ? '1 : cell_length_t'(bytes);
  endfunction

  // Cell being received
  logic                in_cell;
  cell_t               current;
  sum_t                cell_limit;
  logic          [6:0] beat_bytes;
  sum_t                total_next;
  cell_t               cell_next;

  // Ended cell still waiting for its verdict, and the verdict of the cell being received
  logic                pending;
  cell_t               pending_cell;
  logic                verdict_known;
  logic                verdict_admit;
  logic                request_q;

  // Cells with their outcome known, in order
  stored_cell_t        stored_cells  [Depth];
  dropped_cell_t       dropped_cells [Depth];
  seq_t                stored_made;
  seq_t                stored_seen;
  seq_t                dropped_made;
  seq_t                dropped_seen;
  logic                make_stored;
  logic                make_dropped;
  logic                admit_now;
  logic                stored_done;
  cell_t               make_cell;

  // Units of the cell being written
  logic                expect_first;
  unit_t               last_unit;
  unit_t               first_unit;
  sum_t                written;
  sum_t                written_cell;
  logic                last_written;

  assign beat_bytes = tlast ? 7'($countones(tkeep)) : 7'(BeatBytes);

  always_comb begin
    cell_next = current;
    if (!in_cell) begin
      cell_next.owner = '{source: Port, dest: tdest, prio: tuser};
      cell_next.total = '0;
      cell_next.stored = '0;
      cell_next.cut = 1'b0;
      cell_next.lossless = pg[{Port, tuser}].lossless;
    end
    total_next = cell_next.total + sum_t'(beat_bytes);
    cell_next.total = total_next;
    if (!cell_next.cut) begin
      cell_next.stored = total_next;
      cell_next.cut = total_next > (in_cell ? cell_limit :
          ((max_length == '0) ? sum_t'(1) : sum_t'(max_length)));
    end
  end

  // Outcome of a cell. A stored cell is known once its verdict and its stored part are, which
  // for a cut cell can be before its last beat. A dropped cell is known at its last beat.
  always_comb begin
    make_stored  = 1'b0;
    make_dropped = 1'b0;
    admit_now    = verdict_known ? verdict_admit : decision_admit;
    make_cell    = accept ? cell_next : current;
    if (decision_valid && pending) begin
      make_cell    = pending_cell;
      make_stored  = decision_admit;
      make_dropped = !decision_admit;
    end else if (in_cell && (verdict_known || decision_valid)) begin
      make_stored = admit_now && !stored_done &&
          (current.cut || (accept && (cell_next.cut || tlast)));
      make_dropped = !admit_now && accept && tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_cell       <= 1'b0;
      current       <= '0;
      cell_limit    <= '0;
      pending       <= 1'b0;
      pending_cell  <= '0;
      verdict_known <= 1'b0;
      stored_done   <= 1'b0;
      verdict_admit <= 1'b0;
      request_q     <= 1'b0;
      stored_made   <= '0;
      dropped_made  <= '0;
    end else begin
      request_q <= request;
      if (accept) begin
        in_cell <= !tlast;
        current <= cell_next;
        if (!in_cell) begin
          cell_limit <= (max_length == '0) ? sum_t'(1) : sum_t'(max_length);
        end
      end
      if (decision_valid) begin
        verdict_known <= 1'b1;
        verdict_admit <= decision_admit;
      end
      if (accept && !in_cell) begin
        verdict_known <= 1'b0;
      end
      if (decision_valid && pending) begin
        pending <= 1'b0;
      end
      if (accept && tlast && !in_cell) begin
        pending      <= 1'b1;
        pending_cell <= cell_next;
      end
      if (make_stored) begin
        stored_done <= 1'b1;
      end
      if (accept && !in_cell) begin
        stored_done <= 1'b0;
      end
      if (make_stored) begin
        stored_cells[stored_made[IndexWidth-1:0]] <= '{
            owner: make_cell.owner,
            stored: make_cell.stored,
            cut: make_cell.cut
        };
        stored_made <= stored_made + 1'b1;
      end
      if (make_dropped) begin
        dropped_cells[dropped_made[IndexWidth-1:0]] <= '{
            owner: make_cell.owner,
            total: make_cell.total
        };
        dropped_made <= dropped_made + 1'b1;
      end
    end
  end

  // Unit chain of the cell being written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_first <= 1'b1;
      last_unit    <= '0;
      first_unit   <= '0;
      written      <= '0;
      written_cell <= '0;
      last_written <= 1'b0;
    end else begin
      last_written <= unit_valid && unit_meta.last;
      if (unit_valid) begin
        last_unit <= unit;
        expect_first <= unit_meta.last;
        written      <= unit_meta.last ? '0 : (expect_first ? '0 : written) + sum_t'(unit_meta.fill) + 1'b1;
        if (expect_first) first_unit <= unit;
        if (unit_meta.last) begin
          written_cell <= (expect_first ? '0 : written) + sum_t'(unit_meta.fill) + 1'b1;
        end
      end
    end
  end

  // Seen outcomes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_seen  <= '0;
      dropped_seen <= '0;
    end else begin
      if (cell_valid) stored_seen <= stored_seen + 1'b1;
      if (event_valid && event_outcome == CellDropped) dropped_seen <= dropped_seen + 1'b1;
    end
  end

  stored_cell_t  stored_expected;
  dropped_cell_t dropped_expected;
  assign stored_expected = stored_cells[stored_seen[IndexWidth-1:0]];
  assign dropped_expected = (dropped_seen == dropped_made) ?
      '{owner: make_cell.owner, total: make_cell.total}
      : dropped_cells[dropped_seen[IndexWidth-1:0]];

  // Sink side
  accept_with_tready :
  assert property (@(posedge clk) disable iff (!rst_n) accept == (tvalid && tready))
  else $error("ingress %0d accepted a beat without tready", Port);

  request_at_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) request == (accept && !in_cell))
  else $error("ingress %0d admission request not at the first beat of a cell", Port);

  request_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      request |-> request_dest == tdest && request_prio == tuser)
  else $error("ingress %0d admission request with the wrong queue", Port);

  first_beat_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) first_beat == !in_cell)
  else $error("ingress %0d lost track of cell boundaries", Port);

  slots_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) slot_count <= 2'd2)
  else $error("ingress %0d holds more units than it has slots", Port);

  beat_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) tready && !in_cell |-> slot_count < 2'd2)
  else $error("ingress %0d offers tready for a first beat with both slots taken", Port);

  no_half_unit_between_cells :
  assert property (@(posedge clk) disable iff (!rst_n) !in_cell |-> !half)
  else $error("ingress %0d has half a unit between cells", Port);

  drop_queue_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) drop_count <= 3'd4)
  else $error("ingress %0d drop queue overrun", Port);

  // Admission
  verdict_in_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid == request_q)
  else $error("ingress %0d verdict not in the cycle after its request", Port);

  lossless_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_valid && (pending ? pending_cell.lossless : current.lossless) |-> decision_admit)
  else $error("ingress %0d lossless cell dropped", Port);

  dropped_cell_lossy :
  assert property (@(posedge clk) disable iff (!rst_n) make_dropped |-> !make_cell.lossless)
  else $error("ingress %0d lossless cell thrown away", Port);

  // Unit writes
  grant_means_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_request && alloc_grant |-> write_valid && write_unit == alloc_unit && unit_valid &&
      unit == alloc_unit && charge && charge_owner == unit_owner)
  else $error("ingress %0d granted unit not written", Port);

  write_only_when_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid || unit_valid || charge |-> alloc_request && alloc_grant)
  else $error("ingress %0d wrote a unit without a grant", Port);

  request_only_when_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_request |-> unit_allowed[unit_owner.prio] && unit_owner.source == Port)
  else $error("ingress %0d asked for a unit that its PG may not take", Port);

  one_link_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid |-> unit_valid && link_unit != unit)
  else $error("ingress %0d link write without its unit write", Port);

  link_to_previous_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_valid |-> link_valid == !expect_first && (expect_first || link_unit == last_unit))
  else $error("ingress %0d unit not linked to the previous unit of its cell", Port);

  inner_unit_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_valid && !unit_meta.last |-> unit_meta.fill == fill_t'(UnitBytes - 1))
  else $error("ingress %0d unit other than the last of its cell is not full", Port);

  // Appends and events
  append_after_last_write :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid == last_written)
  else $error("ingress %0d append not in the cycle after the last unit write", Port);

  append_first_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_valid |-> cell_first == first_unit &&
      cell_first_last == (written_cell <= sum_t'(UnitBytes)))
  else $error("ingress %0d append names the wrong first unit", Port);

  append_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_valid |-> stored_seen != stored_made &&
      written_cell == stored_expected.stored &&
      cell_list == (stored_expected.cut ? list_t'(DiscardList) :
      list_t'(queue_of(
      stored_expected.owner
  ))))
  else $error("ingress %0d append does not match the accepted beats", Port);

  append_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_valid |-> event_valid && event_owner == stored_expected.owner &&
      event_bytes == clip(
      stored_expected.stored
  ) && event_outcome == (stored_expected.cut ? CellCut : CellStored))
  else $error("ingress %0d stored or cut event does not match its append", Port);

  event_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid |-> event_outcome != CellSent &&
      (event_outcome == CellDropped || cell_valid))
  else $error("ingress %0d raised an event of the wrong kind", Port);

  dropped_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_outcome == CellDropped |->
      (dropped_seen != dropped_made || make_dropped) &&
      event_owner == dropped_expected.owner && event_bytes == clip(
      dropped_expected.total
  ))
  else $error("ingress %0d dropped event without a dropped cell", Port);

  exhaust_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) event_exhaust |-> !alloc_request)
  else $error("ingress %0d exhaust raised while a unit is requested", Port);

endmodule

bind kor_tm_ingress kor_tm_ingress_checker #(
    .Port(Port)
) u_ingress_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .tvalid         (s_in.tvalid),
    .tready         (s_in.tready),
    .tlast          (s_in.tlast),
    .tkeep          (s_in.tkeep),
    .tdest          (s_in.tdest),
    .tuser          (s_in.tuser),
    .max_length     (cfg.max_length),
    .pg             (cfg.pg),
    .accept         (accept),
    .request        (admit.request),
    .request_dest   (admit.request_dest),
    .request_prio   (admit.request_prio),
    .decision_valid (admit.decision_valid),
    .decision_admit (admit.decision_admit),
    .unit_allowed   (admit.unit_allowed),
    .charge         (admit.charge),
    .charge_owner   (admit.charge_owner),
    .alloc_request  (alloc.request),
    .alloc_grant    (alloc.grant),
    .alloc_unit     (alloc.unit),
    .write_valid    (write.valid),
    .write_unit     (write.unit),
    .unit_valid     (link.unit_valid),
    .unit           (link.unit),
    .unit_owner     (link.unit_owner),
    .unit_meta      (link.unit_meta),
    .link_valid     (link.link_valid),
    .link_unit      (link.link_unit),
    .cell_valid     (link.cell_valid),
    .cell_list      (link.cell_list),
    .cell_first     (link.cell_first),
    .cell_first_last(link.cell_first_meta.last),
    .event_valid    (cells.valid),
    .event_owner    (cells.owner),
    .event_bytes    (cells.bytes),
    .event_outcome  (cells.outcome),
    .event_exhaust  (cells.exhaust),
    .slot_count     (count_q),
    .half           (half_q),
    .first_beat     (first_beat),
    .drop_count     (drop_count_q)
);
