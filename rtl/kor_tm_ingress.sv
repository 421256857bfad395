// Ingress port of the traffic manager. We build units in place in two unit registers (slots),
// a beat at a time, and write the oldest complete unit into a granted unit of the buffer,
// linking it into the previous unit of its cell. The first beat of a cell asks for admission,
// and a dropped cell's unit is taken back out of its slot when the verdict comes. tready is a
// flop that only looks at the state after the clock edge, so it never waits on a grant.

module kor_tm_ingress #(
    parameter bit Port = 1'b0
) (
    input logic                   clk,
    input logic                   rst_n,
          kor_tm_axis_if.sink     s_in,
          kor_tm_cfg_if.unit      cfg,
          kor_tm_admit_if.ingress admit,
          kor_tm_alloc_if.ingress alloc,
          kor_tm_write_if.source  write,
          kor_tm_link_if.ingress  link,
          kor_tm_event_if.source  cells
);

  import kor_tm_pkg::*;

  localparam int unsigned NumSlots = 2;
  localparam int unsigned SlotCountWidth = 2;
  localparam int unsigned DropDepth = 4;
  localparam int unsigned DropIndexWidth = 2;
  localparam int unsigned DropCountWidth = 3;
  localparam int unsigned BeatCountWidth = $clog2(BeatBytes + 1);
  localparam logic [SlotCountWidth-1:0] SlotsFull = SlotCountWidth'(NumSlots);
  localparam logic [DropCountWidth-1:0] DropRoom = DropCountWidth'(DropDepth - 2);

  typedef enum logic [1:0] {
    BeatsStored  = 2'd0,
    BeatsDropped = 2'd1,
    BeatsCut     = 2'd2
  } beat_mode_e;

  typedef struct packed {
    logic         complete;
    logic         decided;
    logic         first;
    logic         cut;
    unit_meta_t   meta;
    logic         dest;
    prio_t        prio;
    cell_length_t bytes;
  } slot_t;

  typedef struct packed {
    owner_t       owner;
    cell_length_t bytes;
  } drop_t;

  // Beat side
  logic                              tready_q;
  logic                              in_cell_q;
  beat_mode_e                        mode_q;
  logic                              half_q;
  logic                              dest_q;
  prio_t                             prio_q;
  cell_length_t                      length_q;
  cell_length_t                      room_q;

  logic                              accept;
  logic                              first_beat;
  logic         [BeatCountWidth-1:0] beat_bytes;
  cell_length_t                      limit;
  cell_length_t                      room;
  cell_length_t                      length_sum;
  logic                              length_carry;
  logic                              cut_now;
  logic                              drop_verdict;
  logic                              admit_verdict;
  logic                              store_beat;
  logic                              upper;
  logic                              unit_ends;

  // Slots
  slot_t                             slot_q          [ NumSlots];
  logic         [     BeatWidth-1:0] low_q           [ NumSlots];
  logic         [     BeatWidth-1:0] high_q          [ NumSlots];
  logic                              head_q;
  logic         [SlotCountWidth-1:0] count_q;

  logic                              newest;
  logic                              push_slot;
  logic                              push;
  logic                              remove;
  logic                              pop;
  slot_t                             head_slot;
  logic                              head_ready;
  logic                              waiting;
  logic                              waiting_q;

  // Cell being written and its append
  unit_t                             prev_unit_q;
  unit_t                             first_unit_q;
  unit_meta_t                        first_meta_q;
  logic                              append_q;
  list_t                             append_list_q;
  unit_t                             append_first_q;
  unit_meta_t                        append_meta_q;
  owner_t                            append_owner_q;
  cell_length_t                      append_bytes_q;
  logic                              append_cut_q;

  // Dropped cells waiting for the event port
  drop_t                             drop_fifo_q     [DropDepth];
  logic         [DropIndexWidth-1:0] drop_read_q;
  logic         [DropIndexWidth-1:0] drop_write_q;
  logic         [DropCountWidth-1:0] drop_count_q;
  logic                              drop_event;
  drop_t                             drop_now;
  logic                              drop_push;
  logic                              drop_pop;

  // Next state for tready
  logic         [SlotCountWidth-1:0] count_next;
  logic                              in_cell_next;
  beat_mode_e                        mode_next;
  logic                              half_next;
  logic         [DropCountWidth-1:0] drop_count_next;

  // Beat
  assign accept = s_in.tvalid && tready_q;
  assign s_in.tready = tready_q;
  assign first_beat = !in_cell_q;

  // Bytes of a beat. Only the last beat of a cell may be partial.
  assign beat_bytes = s_in.tlast ? BeatCountWidth'($countones(
      s_in.tkeep
  )) : BeatCountWidth'(BeatBytes);

  assign limit = (cfg.max_length == '0) ? cell_length_t'(1) : cfg.max_length;
  assign room = first_beat ? limit : room_q;
  assign cut_now = store_beat && cell_length_t'(beat_bytes) > room;

  always_comb begin
    {length_carry, length_sum} = (first_beat ? '0 : {1'b0, length_q}) +
        (CellLengthWidth + 1)'(beat_bytes);
    if (length_carry) length_sum = '1;
  end

  // Verdict on the cell that asked last cycle
  assign drop_verdict = admit.decision_valid && !admit.decision_admit;
  assign admit_verdict = admit.decision_valid && admit.decision_admit;

  // A beat is kept when it starts a cell or continues a stored one. The beat that arrives
  // with a drop verdict for its own cell is already thrown away.
  assign store_beat = accept && (first_beat || (mode_q == BeatsStored && !drop_verdict));
  assign upper = store_beat && half_q;
  assign unit_ends = s_in.tlast || cut_now;

  // Slot order. The new slot goes behind the others, into the slot of a unit dropped in this
  // cycle if there is one.
  assign newest = head_q ^ count_q[0] ^ 1'b1;
  assign push_slot = head_q ^ count_q[0] ^ remove;
  assign push = store_beat && !half_q;
  assign remove = drop_verdict;
  assign pop = alloc.request && alloc.grant;

  // Head unit and its request
  assign head_slot = slot_q[head_q];
  assign head_ready = count_q != '0 && head_slot.complete && (head_slot.decided || admit_verdict);
  assign alloc.request = head_ready && admit.unit_allowed[head_slot.prio];
  assign waiting = head_ready && !admit.unit_allowed[head_slot.prio];

  // Admission request
  assign admit.request = accept && first_beat;
  assign admit.request_dest = s_in.tdest;
  assign admit.request_prio = s_in.tuser;

  // Unit write, charge and link
  assign write.valid = pop;
  assign write.unit = alloc.unit;
  assign write.data = {high_q[head_q], low_q[head_q]};

  assign admit.charge = pop;
  assign admit.charge_owner = '{source: Port, dest: head_slot.dest, prio: head_slot.prio};

  assign link.unit_valid = pop;
  assign link.unit = alloc.unit;
  assign link.unit_owner = '{source: Port, dest: head_slot.dest, prio: head_slot.prio};
  assign link.unit_meta = head_slot.meta;
  assign link.link_valid = pop && !head_slot.first;
  assign link.link_unit = prev_unit_q;

  // Append
  assign link.cell_valid = append_q;
  assign link.cell_list = append_list_q;
  assign link.cell_first = append_first_q;
  assign link.cell_first_meta = append_meta_q;

  // Events. The append of a cell takes the event port first, and a dropped cell that meets it
  // waits in the drop queue.
  assign drop_event = (drop_verdict && !in_cell_q) ||
      (accept && s_in.tlast && in_cell_q && (mode_q == BeatsDropped || drop_verdict));
  assign drop_now = '{
          owner: '{source: Port, dest: dest_q, prio: prio_q},
          bytes: in_cell_q ? length_sum : length_q
      };
  assign drop_push = drop_event && (append_q || drop_count_q != '0);
  assign drop_pop = !append_q && drop_count_q != '0;

  always_comb begin
    cells.valid   = 1'b0;
    cells.owner   = drop_now.owner;
    cells.bytes   = drop_now.bytes;
    cells.outcome = CellDropped;
    if (append_q) begin
      cells.valid   = 1'b1;
      cells.owner   = append_owner_q;
      cells.bytes   = append_bytes_q;
      cells.outcome = append_cut_q ? CellCut : CellStored;
    end else if (drop_count_q != '0) begin
      cells.valid = 1'b1;
      cells.owner = drop_fifo_q[drop_read_q].owner;
      cells.bytes = drop_fifo_q[drop_read_q].bytes;
    end else if (drop_event) begin
      cells.valid = 1'b1;
    end
  end

  assign cells.exhaust = waiting && !waiting_q;

  // Next state that tready depends on
  always_comb begin
    count_next   = count_q - SlotCountWidth'(pop) - SlotCountWidth'(remove) + SlotCountWidth'(push);
    in_cell_next = accept ? !s_in.tlast : in_cell_q;

    if (accept && s_in.tlast) begin
      mode_next = BeatsStored;
    end else if (drop_verdict && in_cell_q) begin
      mode_next = BeatsDropped;
    end else if (cut_now) begin
      mode_next = BeatsCut;
    end else if (accept && first_beat) begin
      mode_next = BeatsStored;
    end else begin
      mode_next = mode_q;
    end

    if (drop_verdict && in_cell_q) begin
      half_next = 1'b0;
    end else if (store_beat) begin
      half_next = push && !unit_ends;
    end else begin
      half_next = half_q;
    end

    drop_count_next = drop_count_q + DropCountWidth'(drop_push) - DropCountWidth'(drop_pop);
  end

  // Beat side state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tready_q  <= 1'b1;
      in_cell_q <= 1'b0;
      mode_q    <= BeatsStored;
      half_q    <= 1'b0;
      dest_q    <= 1'b0;
      prio_q    <= '0;
      length_q  <= '0;
      room_q    <= '0;
    end else begin
      tready_q <= (count_next < SlotsFull || half_next || (in_cell_next && mode_next != BeatsStored))
          && drop_count_next <= DropRoom;
      in_cell_q <= in_cell_next;
      mode_q <= mode_next;
      half_q <= half_next;
      if (accept) begin
        length_q <= length_sum;
        room_q   <= room - cell_length_t'(beat_bytes);
      end
      if (accept && first_beat) begin
        dest_q <= s_in.tdest;
        prio_q <= s_in.tuser;
      end
    end
  end

  // Slot contents
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NumSlots; s++) begin
        slot_q[s] <= '0;
      end
      head_q  <= 1'b0;
      count_q <= '0;
    end else begin
      head_q  <= head_q ^ pop;
      count_q <= count_next;
      for (int s = 0; s < NumSlots; s++) begin
        if (admit_verdict) begin
          slot_q[s].decided <= 1'b1;
        end
        if (upper && newest == 1'(s)) begin
          slot_q[s].complete  <= 1'b1;
          slot_q[s].cut       <= cut_now;
          slot_q[s].meta.last <= unit_ends;
          slot_q[s].meta.fill <= fill_t'(BeatBytes - 1) + fill_t'(beat_bytes);
          slot_q[s].bytes     <= length_sum;
        end
        if (push && push_slot == 1'(s)) begin
          slot_q[s] <= '{
              complete: unit_ends,
              decided: !first_beat,
              first: first_beat,
              cut: cut_now,
              meta: '{last: unit_ends, fill: fill_t'(beat_bytes - 1'b1)},
              dest: first_beat ? s_in.tdest : dest_q,
              prio: first_beat ? s_in.tuser : prio_q,
              bytes: length_sum
          };
        end
      end
    end
  end

  // Beat data need no reset, because a slot is only read once its control says it is full
  always_ff @(posedge clk) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (push && push_slot == 1'(s)) low_q[s] <= s_in.tdata;
      if (upper && newest == 1'(s)) high_q[s] <= s_in.tdata;
    end
  end

  // Write side state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q      <= 1'b0;
      prev_unit_q    <= '0;
      first_unit_q   <= '0;
      first_meta_q   <= '0;
      append_q       <= 1'b0;
      append_list_q  <= '0;
      append_first_q <= '0;
      append_meta_q  <= '0;
      append_owner_q <= '0;
      append_bytes_q <= '0;
      append_cut_q   <= 1'b0;
    end else begin
      waiting_q <= waiting;
      append_q  <= pop && head_slot.meta.last;
      if (pop) begin
        prev_unit_q <= alloc.unit;
        if (head_slot.first) begin
          first_unit_q <= alloc.unit;
          first_meta_q <= head_slot.meta;
        end
      end
      if (pop && head_slot.meta.last) begin
        append_list_q <= head_slot.cut ? list_t'(DiscardList) : list_t'(queue_of(
            '{source: Port, dest: head_slot.dest, prio: head_slot.prio}
        ));
        append_first_q <= head_slot.first ? alloc.unit : first_unit_q;
        append_meta_q <= head_slot.first ? head_slot.meta : first_meta_q;
        append_owner_q <= '{source: Port, dest: head_slot.dest, prio: head_slot.prio};
        append_bytes_q <= head_slot.bytes;
        append_cut_q <= head_slot.cut;
      end
    end
  end

  // Drop queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_read_q  <= '0;
      drop_write_q <= '0;
      drop_count_q <= '0;
    end else begin
      drop_read_q  <= drop_read_q + DropIndexWidth'(drop_pop);
      drop_write_q <= drop_write_q + DropIndexWidth'(drop_push);
      drop_count_q <= drop_count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_push) drop_fifo_q[drop_write_q] <= drop_now;
  end

endmodule
