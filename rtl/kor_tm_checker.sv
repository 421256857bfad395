// Ownership of every buffer unit across the traffic manager, bound to the top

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
    input unit_count_t free_units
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
    .free_units      (acct_if.free_units)
);
