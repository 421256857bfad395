// Write side of the traffic manager with stand-ins for admission, the queue manager and the reader

module kor_tm_write_tb;

  import kor_tm_pkg::*;

  localparam int unsigned CycleLimit = 60000;
  localparam int unsigned MaxCells = 16384;
  localparam int unsigned RateCycles = 400;
  localparam int unsigned RandomCycles = 14000;
  localparam int unsigned StallStart = 3000;
  localparam int unsigned StallCycles = 3000;
  localparam int unsigned ResetAt = 9000;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned KeyShift = 10;

  typedef enum int {
    PhaseIdle,
    PhaseRate,
    PhaseRandom,
    PhaseDrain
  } phase_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  phase_e phase = PhaseIdle;
  int unsigned cycle = 0;
  int unsigned phase_cycle = 0;
  int unsigned monitor_errors = 0;
  int unsigned record_errors = 0;
  int unsigned event_errors = 0;
  int unsigned reset_errors = 0;
  logic reader_stop = 1'b0;

  always #1 clk = ~clk;

  // Design under test
  kor_tm_axis_if s_in[NumPorts] ();
  kor_tm_cfg_if cfg_if ();
  kor_tm_admit_if admit_if[NumPorts] ();
  kor_tm_alloc_if alloc_if[NumPorts] ();
  kor_tm_write_if write_if[NumPorts] ();
  kor_tm_link_if link_if[NumPorts] ();
  kor_tm_event_if event_if[NumPorts] ();
  kor_tm_read_if read_if ();
  kor_tm_free_if free_read_if ();
  kor_tm_free_if free_walk_if ();
  kor_tm_acct_if acct_if ();

  for (genvar p = 0; p < NumPorts; p++) begin : g_ingress
    kor_tm_ingress #(
        .Port(1'(p))
    ) u_ingress (
        .clk  (clk),
        .rst_n(rst_n),
        .s_in (s_in[p]),
        .cfg  (cfg_if),
        .admit(admit_if[p]),
        .alloc(alloc_if[p]),
        .write(write_if[p]),
        .link (link_if[p]),
        .cells(event_if[p])
    );
  end

  kor_tm_buf_mgr u_buf_mgr (
      .clk      (clk),
      .rst_n    (rst_n),
      .alloc0   (alloc_if[0]),
      .alloc1   (alloc_if[1]),
      .free_read(free_read_if),
      .free_walk(free_walk_if),
      .read     (read_if),
      .acct     (acct_if)
  );

  kor_tm_buffer u_buffer (
      .clk   (clk),
      .rst_n (rst_n),
      .write0(write_if[0]),
      .write1(write_if[1]),
      .read  (read_if)
  );

  // Plain copies of the port signals, so loops can index them
  logic                          tvalid         [NumPorts];
  logic                          tready         [NumPorts];
  logic                          tlast          [NumPorts];
  logic          [BeatWidth-1:0] tdata          [NumPorts];
  logic          [BeatBytes-1:0] tkeep          [NumPorts];
  logic                          tdest          [NumPorts];
  prio_t                         tuser          [NumPorts];
  logic                          request        [NumPorts];
  logic                          decision_valid [NumPorts];
  logic                          decision_admit [NumPorts];
  logic          [ NumPrios-1:0] unit_allowed   [NumPorts];
  logic                          unit_valid     [NumPorts];
  unit_t                         unit           [NumPorts];
  owner_t                        unit_owner     [NumPorts];
  unit_meta_t                    unit_meta      [NumPorts];
  logic                          link_valid     [NumPorts];
  unit_t                         link_unit      [NumPorts];
  logic                          cell_valid     [NumPorts];
  list_t                         cell_list      [NumPorts];
  unit_t                         cell_first     [NumPorts];
  unit_meta_t                    cell_first_meta[NumPorts];
  logic                          event_valid    [NumPorts];
  cell_outcome_e                 event_outcome  [NumPorts];
  cell_length_t                  event_bytes    [NumPorts];
  logic                          event_exhaust  [NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign s_in[p].tvalid = tvalid[p];
    assign s_in[p].tlast = tlast[p];
    assign s_in[p].tdata = tdata[p];
    assign s_in[p].tkeep = tkeep[p];
    assign s_in[p].tdest = tdest[p];
    assign s_in[p].tuser = tuser[p];
    assign tready[p] = rst_n && s_in[p].tready;

    assign request[p] = admit_if[p].request;
    assign admit_if[p].decision_valid = decision_valid[p];
    assign admit_if[p].decision_admit = decision_admit[p];
    assign admit_if[p].unit_allowed = unit_allowed[p];

    assign unit_valid[p] = link_if[p].unit_valid;
    assign unit[p] = link_if[p].unit;
    assign unit_owner[p] = link_if[p].unit_owner;
    assign unit_meta[p] = link_if[p].unit_meta;
    assign link_valid[p] = link_if[p].link_valid;
    assign link_unit[p] = link_if[p].link_unit;
    assign cell_valid[p] = link_if[p].cell_valid;
    assign cell_list[p] = link_if[p].cell_list;
    assign cell_first[p] = link_if[p].cell_first;
    assign cell_first_meta[p] = link_if[p].cell_first_meta;

    assign event_valid[p] = event_if[p].valid;
    assign event_outcome[p] = event_if[p].outcome;
    assign event_bytes[p] = event_if[p].bytes;
    assign event_exhaust[p] = event_if[p].exhaust;
  end

  // Configuration: priorities 6 and 7 lossless
  cell_length_t max_length = cell_length_t'(DefaultMaxLength);

  assign cfg_if.port_enable = '1;
  assign cfg_if.max_length = max_length;
  assign cfg_if.headroom_pool = unit_count_t'(224);
  assign cfg_if.reserve = unit_count_t'(144);
  for (genvar g = 0; g < NumPgs; g++) begin : g_pg
    assign cfg_if.pg[g] = '{
            lossless: (g % NumPrios) >= 6,
            alpha: alpha_t'(AlphaOne),
            min: unit_count_t'(8),
            headroom: unit_count_t'(112),
            hysteresis: unit_count_t'(8)
        };
  end
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    assign cfg_if.queue[q] = '{strict: 1'b0, alpha: alpha_t'(AlphaOne), weight: 8'd1, min: '0};
  end

  function automatic logic lossless(input prio_t prio);
    return prio >= prio_t'(6);
  endfunction

  // Stimulus
  int unsigned beats_left[NumPorts];
  int unsigned last_bytes[NumPorts];

  function automatic int unsigned pick_length();
    int unsigned kind;
    kind = $urandom_range(99);
    if (kind < 40) return $urandom_range(64, 1);
    if (kind < 55) return $urandom_range(128, 65);
    if (kind < 70) return $urandom_range(256, 129);
    if (kind < 92) return $urandom_range(1500, 257);
    if (kind < 97) return $urandom_range(9216, 1501);
    return $urandom_range(12000, 9217);
  endfunction

  function automatic logic want_beat(input int unsigned port);
    case (phase)
      PhaseRate: return 1'b1;
      PhaseRandom: return $urandom_range(99) < ((port == 0) ? 85 : 70);
      default: return 1'b0;
    endcase
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      logic taken;
      taken = tvalid[p] && tready[p];
      if (taken) begin
        beats_left[p] <= beats_left[p] - 1;
      end
      if (!tvalid[p] || taken) begin
        int unsigned left;
        left = taken ? beats_left[p] - 1 : beats_left[p];
        if (want_beat(p) || (phase == PhaseDrain && left != 0)) begin
          int unsigned bytes;
          bytes = last_bytes[p];
          if (left == 0) begin
            int unsigned length;
            length = pick_length();
            left   = (length + BeatBytes - 1) / BeatBytes;
            bytes  = length - (left - 1) * BeatBytes;
            last_bytes[p] <= bytes;
          end
          beats_left[p] <= left;
          tvalid[p] <= 1'b1;
          tlast[p] <= left == 1;
          tkeep[p] <= (left == 1) ? {BeatBytes{1'b1}} >> (BeatBytes - bytes) : '1;
          tdest[p] <= 1'($urandom());
          tuser[p] <= prio_t'($urandom());
          for (int w = 0; w < BeatWidth / 32; w++) begin
            tdata[p][w*32+:32] <= $urandom();
          end
        end else begin
          tvalid[p] <= 1'b0;
        end
      end
    end
  end

  initial begin
    for (int p = 0; p < NumPorts; p++) begin
      tvalid[p] = 1'b0;
      tlast[p] = 1'b0;
      tkeep[p] = '0;
      tdata[p] = '0;
      tdest[p] = 1'b0;
      tuser[p] = '0;
      beats_left[p] = 0;
      last_bytes[p] = 0;
    end
  end

  // Admission stand-in and the expected cells, built from the accepted beats
  logic        [BeatWidth-1:0] beat_store                  [longint];
  int unsigned                 next_id                     [NumPorts];
  logic                        mon_in_cell                 [NumPorts];
  int unsigned                 mon_id                      [NumPorts];
  int unsigned                 mon_beats                   [NumPorts];
  int unsigned                 mon_total                   [NumPorts];
  int unsigned                 mon_limit                   [NumPorts];
  logic                        exp_cut                     [NumPorts] [MaxCells];
  int unsigned                 exp_stored                  [NumPorts] [MaxCells];
  logic                        exp_dest                    [NumPorts] [MaxCells];
  prio_t                       exp_prio                    [NumPorts] [MaxCells];
  logic                        exp_admit                   [NumPorts] [MaxCells];
  logic                        exp_ended                   [NumPorts] [MaxCells];
  int unsigned                 admit_percent = 75;
  logic        [ NumPrios-1:0] blocked                     [NumPorts];
  int unsigned                 cells_in = 0;
  int unsigned                 cells_dropped = 0;
  int unsigned                 drops_since_reset = 0;
  int unsigned                 drop_events_since_reset = 0;

  function automatic longint beat_key(input int unsigned port, input int unsigned id,
                                      input int unsigned beat);
    return (longint'(port) << 40) | (longint'(id) << 16) | longint'(beat);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      drops_since_reset = 0;
      for (int p = 0; p < NumPorts; p++) begin
        mon_in_cell[p]    <= 1'b0;
        decision_valid[p] <= 1'b0;
        decision_admit[p] <= 1'b0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        logic first;
        int unsigned id;
        int unsigned bytes;
        int unsigned total;
        first = !mon_in_cell[p];
        id = first ? next_id[p] : mon_id[p];
        decision_valid[p] <= 1'b0;
        if (request[p] != (tvalid[p] && tready[p] && first)) begin
          $error("port %0d admission request %0b at a beat that is first %0b", p, request[p],
                 first);
          monitor_errors <= monitor_errors + 1;
        end
        if (tvalid[p] && tready[p]) begin
          bytes = tlast[p] ? $countones(tkeep[p]) : BeatBytes;
          total = (first ? 0 : mon_total[p]) + bytes;
          beat_store[beat_key(p, id, first?0 : mon_beats[p])] = tdata[p];
          mon_beats[p]   <= (first ? 0 : mon_beats[p]) + 1;
          mon_total[p]   <= total;
          mon_in_cell[p] <= !tlast[p];
          if (first) begin
            logic admit;
            int unsigned limit;
            admit = lossless(tuser[p]) || $urandom_range(99) < admit_percent;
            limit = (max_length == 0) ? 1 : max_length;
            mon_id[p] <= id;
            mon_limit[p] <= limit;
            next_id[p] <= id + 1;
            exp_dest[p][id] <= tdest[p];
            exp_prio[p][id] <= tuser[p];
            exp_admit[p][id] <= admit;
            exp_cut[p][id] <= total > limit;
            exp_stored[p][id] <= total;
            exp_ended[p][id] <= tlast[p];
            decision_valid[p] <= 1'b1;
            decision_admit[p] <= admit;
            cells_in++;
            if (!admit) begin
              cells_dropped++;
              drops_since_reset++;
            end
          end else if (!exp_cut[p][id]) begin
            exp_cut[p][id] <= total > mon_limit[p];
            exp_stored[p][id] <= total;
          end
          if (tlast[p]) exp_ended[p][id] <= 1'b1;
        end
      end
    end
  end

  // Headroom waits: now and then a priority may take no unit for a while
  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (phase != PhaseRandom) begin
        blocked[p] <= '0;
      end else if (cycle % 97 == 0) begin
        blocked[p] <= ($urandom_range(3) == 0) ? NumPrios'(1) << $urandom_range(7) : '0;
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_allowed
    assign unit_allowed[p] = ~blocked[p];
  end

  initial begin
    for (int p = 0; p < NumPorts; p++) begin
      next_id[p] = 0;
      mon_beats[p] = 0;
      mon_total[p] = 0;
      mon_limit[p] = 1;
      mon_id[p] = 0;
      blocked[p] = '0;
    end
  end

  // Queue manager stand-in: unit records, appends, and the lists the reader and walker take
  unit_t       record_next        [BufferUnits];
  unit_meta_t  record_meta        [BufferUnits];
  owner_t      record_owner       [BufferUnits];
  logic        record_busy        [BufferUnits];
  int unsigned next_append        [   NumPorts];
  int unsigned read_list          [          $];
  int unsigned walk_list          [          $];
  unit_t       list_first         [   NumPorts] [MaxCells];
  int unsigned cells_stored = 0;
  int unsigned cells_cut = 0;
  int unsigned units_read = 0;
  int unsigned units_walked = 0;
  int unsigned events_stored = 0;
  int unsigned events_cut = 0;
  int unsigned events_dropped = 0;
  int unsigned exhaust_events = 0;

  // Reader and walker
  logic        read_valid_q;
  unit_t       read_unit_q;
  logic        reading;
  unit_t       read_next;
  int unsigned read_cell;
  int unsigned read_index;
  int unsigned read_offset;
  logic        check_valid        [          2];
  int unsigned check_cell         [          2];
  int unsigned check_index        [          2];
  unit_meta_t  check_meta         [          2];
  logic        walk_valid_q;
  unit_t       walk_unit_q;
  int unsigned walk_cell;
  int unsigned walk_units;
  int unsigned walk_bytes;

  assign read_if.valid = read_valid_q;
  assign read_if.unit = read_unit_q;
  assign free_read_if.valid = read_valid_q;
  assign free_read_if.unit = read_unit_q;
  assign free_read_if.owner = record_owner[read_unit_q];
  assign free_walk_if.valid = walk_valid_q;
  assign free_walk_if.unit = walk_unit_q;
  assign free_walk_if.owner = record_owner[walk_unit_q];

  function automatic int unsigned cell_port(input int unsigned tag);
    return tag >> 16;
  endfunction

  function automatic int unsigned cell_id(input int unsigned tag);
    return tag & 16'hffff;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < BufferUnits; u++) record_busy[u] <= 1'b0;
      for (int p = 0; p < NumPorts; p++) next_append[p] <= next_id[p];
      read_list.delete();
      walk_list.delete();
      read_valid_q <= 1'b0;
      reading <= 1'b0;
      walk_valid_q <= 1'b0;
      check_valid[0] <= 1'b0;
      check_valid[1] <= 1'b0;
    end else begin
      // Unit writes and links
      for (int p = 0; p < NumPorts; p++) begin
        if (unit_valid[p]) begin
          if (record_busy[unit[p]]) begin
            $error("port %0d wrote unit %0d, which holds data", p, unit[p]);
            record_errors <= record_errors + 1;
          end
          record_busy[unit[p]]  <= 1'b1;
          record_meta[unit[p]]  <= unit_meta[p];
          record_owner[unit[p]] <= unit_owner[p];
        end
        if (link_valid[p]) begin
          if (!record_busy[link_unit[p]]) begin
            $error("port %0d linked into unit %0d, which holds no data", p, link_unit[p]);
            record_errors <= record_errors + 1;
          end
          record_next[link_unit[p]] <= unit[p];
        end
      end

      // Appends, in admission order per port
      for (int p = 0; p < NumPorts; p++) begin
        if (cell_valid[p]) begin
          int unsigned id;
          id = next_append[p];
          while (id < next_id[p] && exp_ended[p][id] && !exp_admit[p][id]) id++;
          if (id >= next_id[p] || !exp_admit[p][id]) begin
            $error("port %0d appended a cell that was not admitted", p);
            record_errors <= record_errors + 1;
          end else if (cell_list[p] != (exp_cut[p][id] ? list_t'(DiscardList) :
                       list_t'({exp_dest[p][id], exp_prio[p][id]}))) begin
            $error("port %0d cell %0d appended to list %0d", p, id, cell_list[p]);
            record_errors <= record_errors + 1;
          end else if (cell_first_meta[p] != record_meta[cell_first[p]]) begin
            $error("port %0d cell %0d first meta differs from the unit's", p, id);
            record_errors <= record_errors + 1;
          end
          next_append[p] <= id + 1;
          list_first[p][id] = cell_first[p];
          if (exp_cut[p][id]) begin
            walk_list.push_back((p << 16) | id);
            cells_cut++;
          end else begin
            read_list.push_back((p << 16) | id);
            cells_stored++;
          end
        end
      end

      // Read data, two cycles after the address was chosen
      check_valid[1] <= check_valid[0];
      check_cell[1]  <= check_cell[0];
      check_index[1] <= check_index[0];
      check_meta[1]  <= check_meta[0];
      if (check_valid[1]) begin
        int unsigned p;
        int unsigned id;
        p  = cell_port(check_cell[1]);
        id = cell_id(check_cell[1]);
        for (int half = 0; half < 2; half++) begin
          logic        [BeatWidth-1:0] expected;
          logic        [BeatWidth-1:0] seen;
          int unsigned                 bytes;
          bytes = int'(check_meta[1].fill) + 1 - half * BeatBytes;
          if (half * BeatBytes <= int'(check_meta[1].fill)) begin
            expected = beat_store[beat_key(p, id, check_index[1]*2+half)];
            seen = read_if.data[half*BeatWidth+:BeatWidth];
            if (bytes > BeatBytes) bytes = BeatBytes;
            for (int b = 0; b < BeatBytes; b++) begin
              if (b < bytes && seen[b*8+:8] !== expected[b*8+:8]) begin
                $error("port %0d cell %0d unit %0d byte %0d: read %02x, sent %02x", p, id,
                       check_index[1], half * BeatBytes + b, seen[b*8+:8], expected[b*8+:8]);
                record_errors <= record_errors + 1;
                break;
              end
            end
          end
        end
      end

      // Reader: one unit per cycle, following the links
      check_valid[0] <= 1'b0;
      read_valid_q   <= 1'b0;
      if (read_valid_q) begin
        if (!record_busy[read_unit_q]) begin
          $error("reader read unit %0d, which holds no data", read_unit_q);
          record_errors <= record_errors + 1;
        end
        record_busy[read_unit_q] <= 1'b0;
        units_read++;
      end
      if (!reader_stop && $urandom_range(9) != 0 && (reading || read_list.size() != 0)) begin
        unit_t       issue;
        int unsigned tag;
        int unsigned index;
        int unsigned offset;
        if (reading) begin
          issue  = read_next;
          tag    = read_cell;
          index  = read_index;
          offset = read_offset;
        end else begin
          tag    = read_list.pop_front();
          issue  = list_first[cell_port(tag)][cell_id(tag)];
          index  = 0;
          offset = 0;
        end
        read_valid_q <= 1'b1;
        read_unit_q <= issue;
        check_valid[0] <= 1'b1;
        check_cell[0] <= tag;
        check_index[0] <= index;
        check_meta[0] <= record_meta[issue];
        offset = offset + int'(record_meta[issue].fill) + 1;
        if (!record_meta[issue].last && record_meta[issue].fill != fill_t'(UnitBytes - 1)) begin
          $error("unit %0d of a cell is short but not its last", issue);
          record_errors <= record_errors + 1;
        end
        if (record_meta[issue].last) begin
          reading <= 1'b0;
          if (offset != exp_stored[cell_port(tag)][cell_id(tag)]) begin
            $error("port %0d cell %0d read back %0d bytes, sent %0d", cell_port(tag), cell_id(tag),
                   offset, exp_stored[cell_port(tag)][cell_id(tag)]);
            record_errors <= record_errors + 1;
          end
        end else begin
          reading <= 1'b1;
          read_next <= record_next[issue];
          read_cell <= tag;
          read_index <= index + 1;
          read_offset <= offset;
        end
      end

      // Walker: frees cut cells from the records alone and checks that each chain ends
      walk_valid_q <= 1'b0;
      if (walk_valid_q) begin
        int unsigned walked;
        int unsigned bytes;
        int unsigned stored;
        walked = walk_units + 1;
        bytes  = walk_bytes + int'(record_meta[walk_unit_q].fill) + 1;
        stored = exp_stored[cell_port(walk_cell)][cell_id(walk_cell)];
        if (!record_busy[walk_unit_q]) begin
          $error("walker freed unit %0d, which holds no data", walk_unit_q);
          record_errors <= record_errors + 1;
        end
        record_busy[walk_unit_q] <= 1'b0;
        units_walked++;
        if (record_meta[walk_unit_q].last) begin
          if (bytes != stored || walked != (stored + UnitBytes - 1) / UnitBytes) begin
            $error("cut cell %0d of port %0d holds %0d bytes in %0d units, expected %0d bytes",
                   cell_id(walk_cell), cell_port(walk_cell), bytes, walked, stored);
            record_errors <= record_errors + 1;
          end
        end else if (walked * UnitBytes >= stored) begin
          $error("cut cell %0d of port %0d runs on past its stored length", cell_id(walk_cell),
                 cell_port(walk_cell));
          record_errors <= record_errors + 1;
        end else begin
          walk_valid_q <= 1'b1;
          walk_unit_q  <= record_next[walk_unit_q];
          walk_units   <= walked;
          walk_bytes   <= bytes;
        end
      end else if (!reader_stop && walk_list.size() != 0) begin
        int unsigned tag;
        tag = walk_list.pop_front();
        walk_valid_q <= 1'b1;
        walk_unit_q <= list_first[cell_port(tag)][cell_id(tag)];
        walk_cell <= tag;
        walk_units <= 0;
        walk_bytes <= 0;
      end
    end
  end

  // Events
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_events_since_reset = 0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (event_valid[p]) begin
          case (event_outcome[p])
            CellStored: events_stored++;
            CellCut: events_cut++;
            CellDropped: begin
              events_dropped++;
              drop_events_since_reset++;
            end
            default: begin
              $error("port %0d raised a sent event", p);
              event_errors <= event_errors + 1;
            end
          endcase
        end
        if (event_exhaust[p]) exhaust_events++;
      end
    end
  end

  // Rate: with units free and everything admitted or dropped, both ports take a beat every cycle
  int unsigned rate_misses = 0;
  int unsigned after_reset = 0;
  int unsigned lowest_free = BufferUnits;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    phase_cycle <= phase_cycle + 1;
    if (phase == PhaseRate && phase_cycle > 2) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (!(tvalid[p] && tready[p])) begin
          $error("port %0d took no beat in rate cycle %0d", p, phase_cycle);
          rate_misses <= rate_misses + 1;
        end
      end
    end
    if (rst_n && after_reset == 0) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (!tready[p]) begin
          $error("port %0d not ready in the first cycle after reset", p);
          reset_errors <= reset_errors + 1;
        end
      end
    end
    after_reset <= rst_n ? after_reset + 1 : 0;
    if (rst_n && acct_if.free_units < lowest_free) lowest_free <= acct_if.free_units;
    if (cycle >= CycleLimit) begin
      $fatal(1, "kor_tm_write_tb: watchdog after %0d cycles", cycle);
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic start_phase(input phase_e next);
    @(negedge clk);
    phase = next;
    phase_cycle = 0;
  endtask

  initial begin
    int unsigned settle;
    int unsigned errors;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;

    // Full rate with short and long cells
    admit_percent = 75;
    start_phase(PhaseRate);
    wait_cycles(RateCycles);

    // Random traffic with headroom waits, length cuts, a stalled reader and a reset
    start_phase(PhaseRandom);
    for (int step = 0; step < RandomCycles; step += 500) begin
      @(negedge clk);
      case ($urandom_range(
          5
      ))
        0: max_length = 0;
        1: max_length = cell_length_t'($urandom_range(300, 1));
        2: max_length = cell_length_t'($urandom_range(3000, 301));
        default: max_length = cell_length_t'(DefaultMaxLength);
      endcase
      reader_stop = step >= StallStart && step < StallStart + StallCycles;
      if (reader_stop) max_length = cell_length_t'(DefaultMaxLength);
      if (step == ResetAt) begin
        rst_n = 1'b0;
        wait_cycles(ResetCycles);
        @(negedge clk);
        rst_n = 1'b1;
      end
      wait_cycles(499);
    end
    reader_stop = 1'b0;
    max_length  = cell_length_t'(DefaultMaxLength);

    // Drain
    start_phase(PhaseDrain);
    settle = 0;
    while (settle < 50) begin
      @(posedge clk);
      if (tvalid[0] || tvalid[1] || reading || walk_valid_q || read_list.size() != 0 ||
          walk_list.size() != 0 || read_valid_q) begin
        settle = 0;
      end else begin
        settle++;
      end
    end

    errors = monitor_errors + record_errors + event_errors + reset_errors + rate_misses;
    if (acct_if.free_units != unit_count_t'(BufferUnits)) begin
      $error("%0d units free after the drain", acct_if.free_units);
      errors++;
    end
    for (int u = 0; u < BufferUnits; u++) begin
      if (record_busy[u]) begin
        $error("unit %0d still holds data after the drain", u);
        errors++;
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int id = next_append[p]; id < next_id[p]; id++) begin
        if (exp_admit[p][id] && exp_ended[p][id]) begin
          $error("port %0d cell %0d admitted but never appended", p, id);
          errors++;
        end
      end
    end
    if (events_stored != cells_stored || events_cut != cells_cut) begin
      $error("events %0d stored and %0d cut, appends %0d and %0d", events_stored, events_cut,
             cells_stored, cells_cut);
      errors++;
    end
    if (drop_events_since_reset != drops_since_reset) begin
      $error("%0d cells dropped since the last reset, %0d dropped events", drops_since_reset,
             drop_events_since_reset);
      errors++;
    end
    if (cells_cut == 0 || cells_stored == 0 || cells_dropped == 0 || exhaust_events == 0 ||
        lowest_free > 8) begin
      $error(
          "traffic missed a case: %0d stored, %0d cut, %0d dropped, %0d exhaust waits, %0d units left at the fullest",
          cells_stored, cells_cut, cells_dropped, exhaust_events, lowest_free);
      errors++;
    end

    $display(
        "kor_tm_write_tb: %0d cells, %0d stored, %0d cut, %0d dropped (%0d events), %0d units read, %0d walked, %0d exhaust waits, %0d units left at the fullest, %0d rate misses, %0d errors",
        cells_in, cells_stored, cells_cut, cells_dropped, events_dropped, units_read, units_walked,
        exhaust_events, lowest_free, rate_misses, errors);
    if (errors != 0) begin
      $fatal(1, "kor_tm_write_tb: FAIL");
    end
    $display("kor_tm_write_tb: PASS");
    $finish;
  end

endmodule
