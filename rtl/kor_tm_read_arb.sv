// Read arbiter: the one buffer read of a cycle, shared round robin by the two egress ports.
// Each port either follows its cell in progress, one unit per read through the link of the
// unit just read, or starts the head cell of its scheduler's choice. The read address is
// registered, and in the cycle of the read we look up the unit's record, charge its bytes to
// the scheduler and learn the next unit of the cell. The unit is freed in the next cycle.

module kor_tm_read_arb (
    input logic                   clk,
    input logic                   rst_n,
          kor_tm_sched_if.reader  sched0,
          kor_tm_sched_if.reader  sched1,
          kor_tm_queue_if.reader  queue,
          kor_tm_lookup_if.reader lookup,
          kor_tm_read_if.reader   read,
          kor_tm_free_if.source   free_read,
          kor_tm_unit_if.arb      unit0,
          kor_tm_unit_if.arb      unit1
);

  import kor_tm_pkg::*;

  // Read stage
  logic                      read_valid;
  unit_t                     read_unit;
  unit_meta_t                read_meta;
  logic                      read_port;
  prio_t                     read_prio;

  // Data return stage
  logic                      return_valid;
  logic                      return_port;
  unit_meta_t                return_meta;
  prio_t                     return_prio;
  unit_t                     return_unit;
  owner_t                    return_owner;

  // Cursors of the cells in progress
  logic       [NumPorts-1:0] cursor_valid;
  unit_t                     cursor_unit  [NumPorts];
  unit_meta_t                cursor_meta  [NumPorts];
  prio_t                     cell_prio    [NumPorts];
  logic                      last_port;

  logic       [NumPorts-1:0] choice_valid;
  prio_t                     choice_prio  [NumPorts];
  logic       [NumPorts-1:0] room;
  logic       [NumPorts-1:0] follow;
  logic       [NumPorts-1:0] next_valid;
  unit_t                     next_unit    [NumPorts];
  unit_meta_t                next_meta    [NumPorts];
  logic       [NumPorts-1:0] request;
  logic                      granted;
  logic                      grant_port;
  logic                      begin_cell;
  queue_t                    begin_queue;

  assign choice_valid   = {sched1.choice_valid, sched0.choice_valid};
  assign choice_prio[0] = sched0.choice_prio;
  assign choice_prio[1] = sched1.choice_prio;
  assign room           = {unit1.room, unit0.room};

  // Next unit of each port's cell. A unit read now that is not the last of its cell hands its
  // link straight to the pick, so a port can read one unit per cycle.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      follow[p] = read_valid && read_port == 1'(p) && !read_meta.last;
      next_valid[p] = cursor_valid[p] || follow[p];
      next_unit[p] = cursor_valid[p] ? cursor_unit[p] : lookup.next;
      next_meta[p] = cursor_valid[p] ? cursor_meta[p] : lookup.next_meta;
      request[p] = (next_valid[p] || choice_valid[p]) && room[p];
    end
  end

  // Round robin pick
  always_comb begin
    granted = request != '0;
    grant_port = request[1];
    if (request == 2'b11) begin
      grant_port = !last_port;
    end
  end

  // Cell start
  assign begin_cell = granted && !next_valid[grant_port];
  assign begin_queue = {grant_port, choice_prio[grant_port]};

  assign queue.start = begin_cell;
  assign queue.start_queue = begin_queue;
  assign sched0.start = begin_cell && !grant_port;
  assign sched1.start = begin_cell && grant_port;

  // Read stage outputs
  assign read.valid = read_valid;
  assign read.unit = read_unit;
  assign lookup.unit = read_unit;

  // The free leaves from registers, so the 1,024-way owner lookup ends at a flop instead of
  // running on into the admission counters and the free bitmaps.
  assign free_read.valid = return_valid;
  assign free_read.unit = return_unit;
  assign free_read.owner = return_owner;

  assign sched0.charge = read_valid && !read_port;
  assign sched0.charge_fill = read_meta.fill;
  assign sched0.charge_last = read_meta.last;
  assign sched1.charge = read_valid && read_port;
  assign sched1.charge_fill = read_meta.fill;
  assign sched1.charge_last = read_meta.last;

  // Port side
  assign unit0.grant = granted && !grant_port;
  assign unit1.grant = granted && grant_port;

  assign unit0.valid = return_valid && !return_port;
  assign unit0.data = read.data;
  assign unit0.meta = return_meta;
  assign unit0.prio = return_prio;
  assign unit1.valid = return_valid && return_port;
  assign unit1.data = read.data;
  assign unit1.meta = return_meta;
  assign unit1.prio = return_prio;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid   <= 1'b0;
      read_unit    <= '0;
      read_meta    <= '0;
      read_port    <= 1'b0;
      read_prio    <= '0;
      return_valid <= 1'b0;
      return_port  <= 1'b0;
      return_meta  <= '0;
      return_prio  <= '0;
      return_unit  <= '0;
      return_owner <= '0;
      last_port    <= 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        cursor_valid[p] <= 1'b0;
        cursor_unit[p]  <= '0;
        cursor_meta[p]  <= '0;
        cell_prio[p]    <= '0;
      end
    end else begin
      read_valid   <= granted;
      return_valid <= read_valid;
      return_port  <= read_port;
      return_meta  <= read_meta;
      return_prio  <= read_prio;
      return_unit  <= read_unit;
      return_owner <= lookup.owner;

      if (granted) begin
        last_port <= grant_port;
        read_port <= grant_port;
        if (begin_cell) begin
          read_unit <= queue.head[begin_queue];
          read_meta <= queue.head_meta[begin_queue];
          read_prio <= choice_prio[grant_port];
        end else begin
          read_unit <= next_unit[grant_port];
          read_meta <= next_meta[grant_port];
          read_prio <= cell_prio[grant_port];
        end
      end

      for (int p = 0; p < NumPorts; p++) begin
        if (granted && grant_port == 1'(p)) begin
          cursor_valid[p] <= 1'b0;
          if (begin_cell) begin
            cell_prio[p] <= choice_prio[p];
          end
        end else if (follow[p]) begin
          cursor_valid[p] <= 1'b1;
          cursor_unit[p]  <= lookup.next;
          cursor_meta[p]  <= lookup.next_meta;
        end
      end
    end
  end

endmodule
