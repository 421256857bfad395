// Unit ownership and pause_out timing across the traffic manager, bound to the top

module kor_tm_checker
  import kor_tm_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        alloc0_grant,
    input unit_t       alloc0_unit,
    input logic        alloc1_grant,
    input unit_t       alloc1_unit,
    input logic        write0_valid,
    input unit_t       write0_unit,
    input logic        write1_valid,
    input unit_t       write1_unit,
    input logic        link0_unit_valid,
    input unit_t       link0_unit,
    input logic        link0_link_valid,
    input unit_t       link0_link_unit,
    input logic        link0_cell_valid,
    input unit_t       link0_cell_first,
    input logic        link1_unit_valid,
    input unit_t       link1_unit,
    input logic        link1_link_valid,
    input unit_t       link1_link_unit,
    input logic        link1_cell_valid,
    input unit_t       link1_cell_first,
    input logic        start,
    input unit_t       start_head,
    input logic        read_valid,
    input unit_t       read_unit,
    input unit_t       lookup_unit,
    input logic        free_read_valid,
    input unit_t       free_read_unit,
    input logic        free_walk_valid,
    input unit_t       free_walk_unit,
    input unit_count_t free_units,

    // Pause timing
    input logic                         in0_accept,
    input logic                         in0_tlast,
    input logic         [BeatBytes-1:0] in0_tkeep,
    input prio_t                        in0_tuser,
    input logic                         in1_accept,
    input logic                         in1_tlast,
    input logic         [BeatBytes-1:0] in1_tkeep,
    input prio_t                        in1_tuser,
    input logic         [ NumPorts-1:0] decision_valid,
    input logic         [ NumPorts-1:0] decision_admit,
    input logic         [ NumPorts-1:0] charge,
    input owner_t                       charge_owner  [NumPorts],
    input cell_length_t                 max_length,
    input pg_cfg_t                      pg_cfg        [  NumPgs],
    input unit_count_t                  pg_shared     [  NumPgs],
    input unit_count_t                  shared_size,
    input unit_count_t                  shared_used,
    input logic         [ NumPrios-1:0] pause_out0,
    input logic         [ NumPrios-1:0] pause_out1,
    input logic         [ NumPorts-1:0] port_waiting
);

  // Simulation only: one bit per unit and the count of units in use
  logic        in_use     [BufferUnits];
  unit_count_t used_units;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < BufferUnits; u++) begin
        in_use[u] <= 1'b0;
      end
      used_units <= '0;
    end else begin
      if (free_read_valid) begin
        in_use[free_read_unit] <= 1'b0;
      end
      if (free_walk_valid) begin
        in_use[free_walk_unit] <= 1'b0;
      end
      if (alloc0_grant) begin
        in_use[alloc0_unit] <= 1'b1;
      end
      if (alloc1_grant) begin
        in_use[alloc1_unit] <= 1'b1;
      end
      used_units <= used_units + unit_count_t'(alloc0_grant) + unit_count_t'(alloc1_grant) -
          unit_count_t'(free_read_valid) - unit_count_t'(free_walk_valid);
    end
  end

  // Grants
  grant0_was_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc0_grant |-> !in_use[alloc0_unit])
  else $error("port 0 granted unit %0d, which is in use", alloc0_unit);

  grant1_was_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc1_grant |-> !in_use[alloc1_unit])
  else $error("port 1 granted unit %0d, which is in use", alloc1_unit);

  grants_apart :
  assert property (@(posedge clk) disable iff (!rst_n) alloc0_grant && alloc1_grant |->
      alloc0_unit != alloc1_unit && bank_of(
      alloc0_unit
  ) != bank_of(
      alloc1_unit
  ))
  else $error("both ports granted bank %0d", bank_of(alloc0_unit));

  grant0_off_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) alloc0_grant && read_valid |-> bank_of(
      alloc0_unit
  ) != bank_of(
      read_unit
  ))
  else $error("port 0 granted the bank being read");

  grant1_off_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) alloc1_grant && read_valid |-> bank_of(
      alloc1_unit
  ) != bank_of(
      read_unit
  ))
  else $error("port 1 granted the bank being read");

  // Writes and records follow the grants of the same cycle
  write0_is_grant :
  assert property (@(posedge clk) disable iff (!rst_n) write0_valid == alloc0_grant &&
      (!write0_valid || write0_unit == alloc0_unit) &&
      link0_unit_valid == write0_valid && (!link0_unit_valid || link0_unit == write0_unit))
  else $error("port 0 write, record and grant disagree");

  write1_is_grant :
  assert property (@(posedge clk) disable iff (!rst_n) write1_valid == alloc1_grant &&
      (!write1_valid || write1_unit == alloc1_unit) &&
      link1_unit_valid == write1_valid && (!link1_unit_valid || link1_unit == write1_unit))
  else $error("port 1 write, record and grant disagree");

  link0_into_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      link0_unit_valid && link0_link_valid |-> in_use[link0_link_unit])
  else $error("port 0 linked unit %0d, which is free", link0_link_unit);

  link1_into_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      link1_unit_valid && link1_link_valid |-> in_use[link1_link_unit])
  else $error("port 1 linked unit %0d, which is free", link1_link_unit);

  append0_of_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      link0_cell_valid |-> in_use[link0_cell_first])
  else $error("port 0 appended a cell at free unit %0d", link0_cell_first);

  append1_of_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      link1_cell_valid |-> in_use[link1_cell_first])
  else $error("port 1 appended a cell at free unit %0d", link1_cell_first);

  // Reads, starts and frees
  start_of_used :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> in_use[start_head])
  else $error("reader started a cell at free unit %0d", start_head);

  read_of_used :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> in_use[read_unit])
  else $error("read of free unit %0d", read_unit);

  // The reader looks a unit up in the cycle of its read and frees it in the next
  logic  read_valid_q;
  unit_t read_unit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_valid;
    end
    read_unit_q <= read_unit;
  end

  read_looks_up :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> lookup_unit == read_unit)
  else $error("reader looked up unit %0d, not the unit read", lookup_unit);

  read_frees_next :
  assert property (@(posedge clk) disable iff (!rst_n) free_read_valid == read_valid_q &&
      (!read_valid_q || free_read_unit == read_unit_q))
  else $error("reader free is not the unit read in the cycle before");

  read_free_of_used :
  assert property (@(posedge clk) disable iff (!rst_n) free_read_valid |-> in_use[free_read_unit])
  else $error("reader freed unit %0d, which is free", free_read_unit);

  walk_free_of_used :
  assert property (@(posedge clk) disable iff (!rst_n) free_walk_valid |-> in_use[free_walk_unit])
  else $error("walker freed unit %0d, which is free", free_walk_unit);

  frees_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_read_valid && free_walk_valid |-> free_read_unit != free_walk_unit)
  else $error("reader and walker both freed unit %0d", free_read_unit);

  // Units in use against the free count
  free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_units == unit_count_t'(BufferUnits) - free_units)
  else $error("%0d units in use, but the free count is %0d", used_units, free_units);

  // Pause timing. Each port's accepted beats are followed to the units they complete, and each
  // completed unit of a stored cell waits in a FIFO, stamped with the cycle of its completing
  // beat, until the port charges it. A charge that leaves a lossless PG at its XOFF threshold
  // must see pause_out rise within PauseBound cycles of that stamp, or of the end of the port's
  // last wait for room where that is later.
  localparam int PauseBound = 6;
  localparam int StampDepth = 4;
  localparam int UnchargedUnits = 2;

  typedef struct packed {
    longint stamp;
    prio_t  prio;
  } stamp_t;

  longint now;
  logic [NumPorts-1:0] beat_accept;
  logic [NumPorts-1:0] beat_last;
  int beat_bytes[NumPorts];
  prio_t beat_prio[NumPorts];
  logic [NumPgs-1:0] pause_shown;

  assign beat_accept = {in1_accept, in0_accept};
  assign beat_last = {in1_tlast, in0_tlast};
  assign beat_bytes[0] = in0_tlast ? $countones(in0_tkeep) : BeatBytes;
  assign beat_bytes[1] = in1_tlast ? $countones(in1_tkeep) : BeatBytes;
  assign beat_prio[0] = in0_tuser;
  assign beat_prio[1] = in1_tuser;
  assign pause_shown = {pause_out1, pause_out0};

  // Cell in progress on each port
  logic [NumPorts-1:0] in_cell;
  logic [NumPorts-1:0] discarding;
  logic [NumPorts-1:0] half_unit;
  int cell_room[NumPorts];
  prio_t cell_prio[NumPorts];

  // A unit completed by the first beat of a cell waits for the cell's verdict
  logic [NumPorts-1:0] undecided;
  stamp_t undecided_unit[NumPorts];

  // Completed units not yet charged
  stamp_t stamps[NumPorts][StampDepth];
  int stamp_count[NumPorts];

  // The unit that a charge in this cycle takes, and whether the port had one
  logic [NumPorts-1:0] stamp_ready;
  stamp_t stamp_head[NumPorts];

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      stamp_ready[p] = stamp_count[p] > 0 || (undecided[p] && decision_valid[p] &&
                                              decision_admit[p]);
      stamp_head[p] = stamp_count[p] > 0 ? stamps[p][0] : undecided_unit[p];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      in_cell <= '0;
      discarding <= '0;
      half_unit <= '0;
      undecided <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        stamp_count[p] <= 0;
        cell_room[p]   <= 0;
        cell_prio[p]   <= '0;
      end
    end else begin
      now <= now + 1;
      for (int p = 0; p < NumPorts; p++) begin
        stamp_t queued[StampDepth+2];
        int count;
        logic discard;
        int room;
        prio_t prio;
        logic half;
        logic waiting;
        count = 0;
        for (int k = 0; k < stamp_count[p] && k < StampDepth; k++) begin
          queued[count] = stamps[p][k];
          count += 1;
        end
        discard = discarding[p];
        room = cell_room[p];
        prio = cell_prio[p];
        half = half_unit[p];
        waiting = undecided[p];

        // Verdict on the cell that asked in the cycle before. A dropped cell's beats are
        // thrown away, the one of this cycle included.
        if (decision_valid[p] && !decision_admit[p]) begin
          waiting = 1'b0;
          if (in_cell[p]) begin
            discard = 1'b1;
          end
        end else if (decision_valid[p] && waiting) begin
          queued[count] = undecided_unit[p];
          count += 1;
          waiting = 1'b0;
        end

        // A charge takes the oldest completed unit
        if (charge[p] && count > 0) begin
          for (int k = 0; k + 1 < count; k++) begin
            queued[k] = queued[k+1];
          end
          count -= 1;
        end

        // Beat. A unit ends on its second beat, on tlast, or on the beat that passes the
        // length limit, after which the rest of the cell is thrown away.
        if (beat_accept[p]) begin
          if (!in_cell[p]) begin
            discard = 1'b0;
            half = 1'b0;
            room = (max_length == '0) ? 1 : int'(max_length);
            prio = beat_prio[p];
          end
          if (!discard) begin
            logic ends;
            logic cut;
            cut  = beat_bytes[p] > room;
            ends = half || beat_last[p] || cut;
            room -= beat_bytes[p];
            half = !ends;
            if (ends && !in_cell[p]) begin
              undecided_unit[p] <= '{stamp: now, prio: prio};
              waiting = 1'b1;
            end else if (ends) begin
              queued[count] = '{stamp: now, prio: prio};
              count += 1;
            end
            if (cut) begin
              discard = 1'b1;
            end
          end
        end

        for (int k = 0; k < StampDepth; k++) begin
          if (k < count) begin
            stamps[p][k] <= queued[k];
          end
        end
        stamp_count[p] <= count;
        undecided[p]   <= waiting;
        discarding[p]  <= discard;
        cell_room[p]   <= room;
        cell_prio[p]   <= prio;
        half_unit[p]   <= half;
        if (beat_accept[p]) begin
          in_cell[p] <= !beat_last[p];
        end
      end
    end
  end

  // XOFF condition on the counts of this cycle
  logic [NumPgs-1:0] at_threshold;

  always_comb begin
    int free_shared;
    free_shared = int'(shared_size) - int'(shared_used);
    if (free_shared < 0) begin
      free_shared = 0;
    end
    for (int g = 0; g < NumPgs; g++) begin
      int alpha;
      int threshold;
      alpha = int'(pg_cfg[g].alpha);
      threshold = (alpha >= 4) ? free_shared * (1 << (alpha - 4)) : free_shared / (1 << (4 - alpha));
      at_threshold[g] = pg_cfg[g].lossless && int'(pg_shared[g]) >= threshold && pg_shared[g] != '0;
    end
  end

  // End of each port's last wait for room. A unit held behind that wait is timed from it.
  longint wait_end[NumPorts];

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!rst_n) begin
        wait_end[p] <= 0;
      end else if (port_waiting[p]) begin
        wait_end[p] <= now + 1;
      end
    end
  end

  // Charges of the cycle before, by PG, with the oldest stamp
  logic [NumPgs-1:0] charged;
  longint charged_stamp[NumPgs];

  always_ff @(posedge clk) begin
    for (int g = 0; g < NumPgs; g++) begin
      charged[g] <= 1'b0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (rst_n && charge[p]) begin
        charged[NumPrios*p+int'(charge_owner[p].prio)] <= 1'b1;
        charged_stamp[NumPrios*p+int'(charge_owner[p].prio)] <=
            (wait_end[p] > stamp_head[p].stamp) ? wait_end[p] : stamp_head[p].stamp;
      end
    end
  end

  // Crossings that wait for pause_out, and the worst delay seen
  logic [NumPgs-1:0] watched;
  longint watched_stamp[NumPgs];
  logic [NumPgs-1:0] pause_due;
  longint due_stamp[NumPgs];
  longint worst_delay;
  int crossings;

  always_comb begin
    for (int g = 0; g < NumPgs; g++) begin
      pause_due[g] = pg_cfg[g].lossless && (watched[g] || (charged[g] && at_threshold[g] &&
                                                           !pause_shown[g]));
      due_stamp[g] = watched[g] ? watched_stamp[g] : charged_stamp[g];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched <= '0;
    end else begin
      for (int g = 0; g < NumPgs; g++) begin
        watched[g] <= pause_due[g] && !pause_shown[g];
        watched_stamp[g] <= due_stamp[g];
      end
    end
  end

  // The summary counts every run segment, so it starts from zero at time 0 rather than at
  // each reset, and is kept out of always_ff for that reason
  initial begin
    crossings   = 0;
    worst_delay = 0;
  end

  always @(posedge clk) begin : p_summary
    int risen;
    longint worst;
    risen = crossings;
    worst = worst_delay;
    for (int g = 0; g < NumPgs; g++) begin
      if (rst_n && pause_due[g] && pause_shown[g]) begin
        risen += 1;
        if (now - due_stamp[g] > worst) begin
          worst = now - due_stamp[g];
        end
      end
    end
    crossings   <= risen;
    worst_delay <= worst;
  end

  final begin
    $display("kor_tm_checker: %0d threshold crossings, pause_out at most %0d cycles after the beat or wait",
             crossings, worst_delay);
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_stamp
    charge_of_completed_unit :
    assert property (@(posedge clk) disable iff (!rst_n)
        charge[p] |-> stamp_ready[p] && stamp_head[p].prio == charge_owner[p].prio)
    else
      $error("port %0d charged priority %0d with no completed unit of it", p, charge_owner[p].prio);

    // The headroom formula counts on no more than two accepted units waiting for their charge
    completed_units_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        stamp_count[p] + int'(undecided[p]) <= UnchargedUnits)
    else $error("port %0d holds more than %0d completed units not charged", p, UnchargedUnits);
  end

  for (genvar g = 0; g < NumPgs; g++) begin : g_pause
    pause_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        pause_due[g] |-> pause_shown[g] || now - due_stamp[g] < longint'(PauseBound))
    else
      $error("PG %0d at its threshold and pause_out low %0d cycles after the beat or wait", g,
             PauseBound);
  end

endmodule

bind kor_tm kor_tm_checker u_tm_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .alloc0_grant    (alloc0_if.grant),
    .alloc0_unit     (alloc0_if.unit),
    .alloc1_grant    (alloc1_if.grant),
    .alloc1_unit     (alloc1_if.unit),
    .write0_valid    (write0_if.valid),
    .write0_unit     (write0_if.unit),
    .write1_valid    (write1_if.valid),
    .write1_unit     (write1_if.unit),
    .link0_unit_valid(link0_if.unit_valid),
    .link0_unit      (link0_if.unit),
    .link0_link_valid(link0_if.link_valid),
    .link0_link_unit (link0_if.link_unit),
    .link0_cell_valid(link0_if.cell_valid),
    .link0_cell_first(link0_if.cell_first),
    .link1_unit_valid(link1_if.unit_valid),
    .link1_unit      (link1_if.unit),
    .link1_link_valid(link1_if.link_valid),
    .link1_link_unit (link1_if.link_unit),
    .link1_cell_valid(link1_if.cell_valid),
    .link1_cell_first(link1_if.cell_first),
    .start           (queue_if.start),
    .start_head      (queue_if.head[queue_if.start_queue]),
    .read_valid      (read_if.valid),
    .read_unit       (read_if.unit),
    .lookup_unit     (lookup_if.unit),
    .free_read_valid (free_read_if.valid),
    .free_read_unit  (free_read_if.unit),
    .free_walk_valid (free_walk_if.valid),
    .free_walk_unit  (free_walk_if.unit),
    .free_units      (acct_if.free_units),
    .in0_accept      (s_in0_tvalid && s_in0_tready),
    .in0_tlast       (s_in0_tlast),
    .in0_tkeep       (s_in0_tkeep),
    .in0_tuser       (s_in0_tuser),
    .in1_accept      (s_in1_tvalid && s_in1_tready),
    .in1_tlast       (s_in1_tlast),
    .in1_tkeep       (s_in1_tkeep),
    .in1_tuser       (s_in1_tuser),
    .decision_valid  ({admit1_if.decision_valid, admit0_if.decision_valid}),
    .decision_admit  ({admit1_if.decision_admit, admit0_if.decision_admit}),
    .charge          ({admit1_if.charge, admit0_if.charge}),
    .charge_owner    ('{admit0_if.charge_owner, admit1_if.charge_owner}),
    .max_length      (cfg_if.max_length),
    .pg_cfg          (cfg_if.pg),
    .pg_shared       (u_admit.pg_shared),
    .shared_size     (acct_if.shared_size),
    .shared_used     (acct_if.shared_used),
    .pause_out0      (pause_out0),
    .pause_out1      (pause_out1),
    .port_waiting    ({u_ingress1.waiting, u_ingress0.waiting})
);
