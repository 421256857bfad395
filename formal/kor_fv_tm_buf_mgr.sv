// Formal wrapper: unit ownership, grants, free counts and progress of the buffer manager

module kor_fv_tm_buf_mgr
  import kor_tm_pkg::*;
(
    input logic  clk,
    input logic  request0,
    input logic  request1,
    input logic  read_valid,
    input unit_t read_unit,
    input logic  free_read_valid,
    input unit_t free_read_unit,
    input logic  free_walk_valid,
    input unit_t free_walk_unit,
    input unit_t watch
);

  logic rst_n;

  initial rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  kor_tm_alloc_if alloc0 ();
  kor_tm_alloc_if alloc1 ();
  kor_tm_free_if free_read ();
  kor_tm_free_if free_walk ();
  kor_tm_read_if read ();
  kor_tm_acct_if acct ();

  assign alloc0.request = request0;
  assign alloc1.request = request1;
  assign read.valid = read_valid;
  assign read.unit = read_unit;
  assign read.data = '0;
  assign free_read.valid = free_read_valid;
  assign free_read.unit = free_read_unit;
  assign free_read.owner = '0;
  assign free_walk.valid = free_walk_valid;
  assign free_walk.unit = free_walk_unit;
  assign free_walk.owner = '0;

  kor_tm_buf_mgr u_buf_mgr (
      .clk      (clk),
      .rst_n    (rst_n),
      .alloc0   (alloc0),
      .alloc1   (alloc1),
      .free_read(free_read),
      .free_walk(free_walk),
      .read     (read),
      .acct     (acct)
  );

  // One freely chosen unit, fixed from reset, and whether a port holds it
  unit_t watched;
  logic  watched_held;
  logic  watched_free;

  assign watched_free = u_buf_mgr.free_map[bank_of(watched)][row_of(watched)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched      <= watch;
      watched_held <= 1'b0;
    end else if ((alloc0.grant && alloc0.unit == watched) ||
                 (alloc1.grant && alloc1.unit == watched)) begin
      watched_held <= 1'b1;
    end else if ((free_read_valid && free_read_unit == watched) ||
                 (free_walk_valid && free_walk_unit == watched)) begin
      watched_held <= 1'b0;
    end
  end

  // The reader and the walker free only units they hold, and never the same unit in one
  // cycle. The watched unit is held when the reference says so. For any other unit we take
  // the bitmap's word, which the proof checks for every unit in its turn as the watched one.
  function automatic logic holds(input unit_t unit);
    if (unit == watched) return watched_held;
    return !u_buf_mgr.free_map[bank_of(unit)][row_of(unit)];
  endfunction

  always_comb begin
    if (rst_n) begin
      assume (!free_read_valid || holds(free_read_unit));
      assume (!free_walk_valid || holds(free_walk_unit));
      assume (!(free_read_valid && free_walk_valid && free_read_unit == free_walk_unit));
    end
  end

  // Reference view of the banks
  logic        [NumBanks-1:0] landed;
  logic        [NumBanks-1:0] landed_before;
  logic        [NumBanks-1:0] outside_read;
  logic        [NumBanks-1:0] placeable;
  int unsigned                placeable_count;
  int unsigned                allowed_count;
  logic        [NumBanks-1:0] starved_before;

  always_comb begin
    placeable_count = 0;
    allowed_count   = 0;
    for (int b = 0; b < NumBanks; b++) begin
      landed[b] = (free_read_valid && bank_of(free_read_unit) == bank_t'(b)) ||
          (free_walk_valid && bank_of(free_walk_unit) == bank_t'(b));
      outside_read[b] = !(read_valid && bank_of(read_unit) == bank_t'(b));
      placeable[b] = outside_read[b] && u_buf_mgr.free_map[b] != '0 && !landed_before[b];
      if (placeable[b]) placeable_count++;
      if (outside_read[b] && u_buf_mgr.prefetch_valid[b]) allowed_count++;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      landed_before  <= '0;
      starved_before <= '0;
    end else begin
      landed_before <= landed;
      for (int b = 0; b < NumBanks; b++) begin
        starved_before[b] <= u_buf_mgr.free_map[b] != '0 && !u_buf_mgr.prefetch_valid[b];
      end
    end
  end

  // Free counts. The prover cannot manage the population count of a 256-bit bank, so we
  // check the counts against the grants and frees instead. Since every grant takes a free unit
  // and every free returns a held one, that is the population of the bitmap.
  bank_count_t held_count [NumBanks];
  unit_count_t held_total;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (!rst_n) begin
        held_count[b] <= '0;
      end else begin
        held_count[b] <=
            held_count[b] + bank_count_t'(alloc0.grant && bank_of(alloc0.unit) == bank_t'(b)) +
            bank_count_t'(alloc1.grant && bank_of(alloc1.unit) == bank_t'(b)) -
            bank_count_t'(free_read_valid && bank_of(free_read_unit) == bank_t'(b)) -
            bank_count_t'(free_walk_valid && bank_of(free_walk_unit) == bank_t'(b));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_total <= '0;
    end else begin
      held_total <= held_total + unit_count_t'(alloc0.grant) + unit_count_t'(alloc1.grant) -
          unit_count_t'(free_read_valid) - unit_count_t'(free_walk_valid);
    end
  end

  // The last unit freed by the reader, to see it granted again
  logic  freed_valid;
  unit_t freed_unit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed_valid <= 1'b0;
      freed_unit  <= '0;
    end else if (free_read_valid) begin
      freed_valid <= 1'b1;
      freed_unit  <= free_read_unit;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Grants
      grant_needs_request : assert ((!alloc0.grant || request0) && (!alloc1.grant || request1));
      grants_in_two_banks :
      assert (!(alloc0.grant && alloc1.grant) || bank_of(alloc0.unit) != bank_of(alloc1.unit));
      grant_outside_read_bank :
      assert ((!alloc0.grant || outside_read[bank_of(
          alloc0.unit
      )]) && (!alloc1.grant || outside_read[bank_of(
          alloc1.unit
      )]));

      // Ownership of the watched unit. The bitmap bit is exactly the complement of the
      // reference, so the unit is granted only while free and freed only while held.
      map_matches_held : assert (watched_free == !watched_held);
      granted_unit_free :
      assert (!((alloc0.grant && alloc0.unit == watched) ||
                (alloc1.grant && alloc1.unit == watched)) || !watched_held);
      freed_unit_was_taken :
      assert (!((free_read_valid && free_read_unit == watched) ||
                (free_walk_valid && free_walk_unit == watched)) || !watched_free);
      prefetch_is_free :
      assert (!(u_buf_mgr.prefetch_valid[bank_of(
          watched
      )] && u_buf_mgr.prefetch_row[bank_of(
          watched
      )] == row_of(
          watched
      )) || watched_free);

      // Counts and progress
      total_follows_units : assert (acct.free_units + held_total == unit_count_t'(BufferUnits));
      grant_while_placeable :
      assert ((!request0 || placeable_count < 1 || alloc0.grant) &&
              (!request1 || placeable_count < (request0 ? 2 : 1) || alloc1.grant));
      grant_while_allowed :
      assert ((!request0 || allowed_count < 1 || alloc0.grant) &&
              (!request1 || allowed_count < (request0 ? 2 : 1) || alloc1.grant));

      both_granted : cover (alloc0.grant && alloc1.grant);
      both_freed : cover (free_read_valid && free_walk_valid);
      freed_unit_granted_again : cover (freed_valid && alloc0.grant && alloc0.unit == freed_unit);
      granted_beside_read : cover (read_valid && alloc0.grant && alloc1.grant);
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    always_ff @(posedge clk) begin
      if (rst_n) begin
        bank_count_follows_units :
        assert (u_buf_mgr.free_count[b] + held_count[b] == bank_count_t'(BankUnits));
        prefetch_free_in_bank :
        assert (!u_buf_mgr.prefetch_valid[b] || u_buf_mgr.free_map[b][u_buf_mgr.prefetch_row[b]]);
        prefetch_refilled : assert (!starved_before[b] || u_buf_mgr.prefetch_valid[b]);
        prefetch_lags_free :
        assert (u_buf_mgr.prefetch_valid[b] || u_buf_mgr.free_map[b] == '0 || landed_before[b]);
      end
    end
  end

endmodule
