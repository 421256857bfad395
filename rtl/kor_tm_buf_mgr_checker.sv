// Grants, frees and free counts of the buffer manager

module kor_tm_buf_mgr_checker (
    input logic clk,
    input logic rst_n,
    input logic request0,
    input logic request1,
    input logic grant0,
    input logic grant1,
    input kor_tm_pkg::unit_t unit0,
    input kor_tm_pkg::unit_t unit1,
    input logic read_valid,
    input kor_tm_pkg::unit_t read_unit,
    input logic free_read_valid,
    input kor_tm_pkg::unit_t free_read_unit,
    input logic free_walk_valid,
    input kor_tm_pkg::unit_t free_walk_unit,
    input logic [kor_tm_pkg::BankUnits-1:0] free_map[kor_tm_pkg::NumBanks],
    input kor_tm_pkg::bank_count_t free_count[kor_tm_pkg::NumBanks],
    input kor_tm_pkg::row_t prefetch_row[kor_tm_pkg::NumBanks],
    input logic [kor_tm_pkg::NumBanks-1:0] prefetch_valid,
    input kor_tm_pkg::unit_count_t free_units
);

  import kor_tm_pkg::*;

  logic        [NumBanks-1:0] allowed;
  int unsigned                allowed_count;
  unit_count_t                map_total;

  logic                       unit0_free;
  logic                       unit1_free;
  logic                       free_read_taken;
  logic                       free_walk_taken;

  assign unit0_free = free_map[bank_of(unit0)][row_of(unit0)];
  assign unit1_free = free_map[bank_of(unit1)][row_of(unit1)];
  assign free_read_taken = !free_map[bank_of(free_read_unit)][row_of(free_read_unit)];
  assign free_walk_taken = !free_map[bank_of(free_walk_unit)][row_of(free_walk_unit)];

  // Units held outside the manager, and the banks a free reached in the previous cycle
  logic        [BankUnits-1:0] held            [NumBanks];
  logic        [ NumBanks-1:0] landed;
  logic        [ NumBanks-1:0] landed_before;
  logic        [ NumBanks-1:0] placeable;
  int unsigned                 placeable_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NumBanks; b++) begin
        held[b] <= '0;
      end
      landed_before <= '0;
    end else begin
      if (free_read_valid) held[bank_of(free_read_unit)][row_of(free_read_unit)] <= 1'b0;
      if (free_walk_valid) held[bank_of(free_walk_unit)][row_of(free_walk_unit)] <= 1'b0;
      if (grant0) held[bank_of(unit0)][row_of(unit0)] <= 1'b1;
      if (grant1) held[bank_of(unit1)][row_of(unit1)] <= 1'b1;
      landed_before <= landed;
    end
  end

  always_comb begin
    placeable_count = 0;
    for (int b = 0; b < NumBanks; b++) begin
      landed[b] = (free_read_valid && bank_of(free_read_unit) == bank_t'(b)) ||
          (free_walk_valid && bank_of(free_walk_unit) == bank_t'(b));
      placeable[b] = !(read_valid && bank_of(read_unit) == bank_t'(b)) && free_map[b] != '0 &&
          !landed_before[b];
      if (placeable[b]) placeable_count++;
    end
  end

  always_comb begin
    allowed_count = 0;
    map_total = '0;
    for (int b = 0; b < NumBanks; b++) begin
      allowed[b] = prefetch_valid[b] && !(read_valid && bank_of(read_unit) == bank_t'(b));
      if (allowed[b]) allowed_count++;
      map_total = map_total + unit_count_t'($countones(free_map[b]));
    end
  end

  // Grants
  grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) (grant0 |-> request0) and (grant1 |-> request1))
  else $error("unit granted without a request");

  grants_in_two_banks :
  assert property (@(posedge clk) disable iff (!rst_n) grant0 && grant1 |-> bank_of(
      unit0
  ) != bank_of(
      unit1
  ))
  else $error("both ports granted units in one bank");

  grant_outside_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> (!grant0 || bank_of(
      unit0
  ) != bank_of(
      read_unit
  )) && (!grant1 || bank_of(
      unit1
  ) != bank_of(
      read_unit
  )))
  else $error("unit granted in the bank being read");

  granted_unit_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant0 |-> unit0_free) and (grant1 |-> unit1_free))
  else $error("granted unit is not free");

  grant_while_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (request0 && allowed_count >= 1 |-> grant0) and
      (request1 && allowed_count >= (request0 ? 2 : 1) |-> grant1))
  else $error("request refused while a bank was free");

  // A bank with free units has a prefetched row, except in the cycle after a free reached it
  // while it had none to prefetch
  grant_while_placeable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (request0 && placeable_count >= 1 |-> grant0) and
      (request1 && placeable_count >= (request0 ? 2 : 1) |-> grant1))
  else $error("request refused while a bank outside the read bank had free units");

  grant_most_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant0 |-> allowed[bank_of(
      unit0
  )] && (free_count[0] <= free_count[bank_of(
      unit0
  )] || !allowed[0]) && (free_count[1] <= free_count[bank_of(
      unit0
  )] || !allowed[1]) && (free_count[2] <= free_count[bank_of(
      unit0
  )] || !allowed[2]) && (free_count[3] <= free_count[bank_of(
      unit0
  )] || !allowed[3]))
  else $error("port 0 not given the allowed bank with most free units");

  // Frees
  freed_unit_was_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (free_read_valid |-> free_read_taken) and (free_walk_valid |-> free_walk_taken))
  else $error("free of a unit that is already free");

  frees_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_read_valid && free_walk_valid |-> free_read_unit != free_walk_unit)
  else $error("one unit freed twice in a cycle");

  // Counts and prefetch
  total_matches_map :
  assert property (@(posedge clk) disable iff (!rst_n) free_units == map_total)
  else $error("free count %0d differs from the bitmap's %0d", free_units, map_total);

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    bank_count_matches_map :
    assert property (@(posedge clk) disable iff (!rst_n) free_count[b] == bank_count_t'($countones(
        free_map[b]
    )))
    else $error("free count of bank %0d differs from its bitmap", b);

    prefetch_is_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        prefetch_valid[b] |-> free_map[b][prefetch_row[b]])
    else $error("prefetched row of bank %0d is not free", b);

    map_matches_held :
    assert property (@(posedge clk) disable iff (!rst_n) free_map[b] == ~held[b])
    else $error("bitmap of bank %0d differs from the units granted and not freed", b);

    prefetch_lags_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        !prefetch_valid[b] && free_map[b] != '0 |-> landed_before[b])
    else $error("bank %0d has free units and no prefetched row without a recent free", b);

    prefetch_refilled :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_count[b] != '0 && !prefetch_valid[b] |=> prefetch_valid[b])
    else $error("bank %0d has free units and no prefetched row", b);
  end

endmodule

bind kor_tm_buf_mgr kor_tm_buf_mgr_checker u_buf_mgr_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .request0       (alloc0.request),
    .request1       (alloc1.request),
    .grant0         (alloc0.grant),
    .grant1         (alloc1.grant),
    .unit0          (alloc0.unit),
    .unit1          (alloc1.unit),
    .read_valid     (read.valid),
    .read_unit      (read.unit),
    .free_read_valid(free_read.valid),
    .free_read_unit (free_read.unit),
    .free_walk_valid(free_walk.valid),
    .free_walk_unit (free_walk.unit),
    .free_map       (free_map),
    .free_count     (free_count),
    .prefetch_row   (prefetch_row),
    .prefetch_valid (prefetch_valid),
    .free_units     (acct.free_units)
);
