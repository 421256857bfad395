// Free units of the shared buffer. Each bank keeps a free bitmap, a free count and one
// prefetched free row, and every grant hands out a prefetched row, so the grant needs no search.
// The banks are ranked by free count among those with a prefetched row and outside the read
// bank, port 0 takes the best and port 1 the next. A used prefetch is replaced at the same clock
// edge by the first free row of the bitmap other than itself, so a bank can be granted again
// in the next cycle.

module kor_tm_buf_mgr (
    input logic                   clk,
    input logic                   rst_n,
          kor_tm_alloc_if.buf_mgr alloc0,
          kor_tm_alloc_if.buf_mgr alloc1,
          kor_tm_free_if.sink     free_read,
          kor_tm_free_if.sink     free_walk,
          kor_tm_read_if.monitor  read,
          kor_tm_acct_if.buf_mgr  acct
);

  import kor_tm_pkg::*;

  localparam int unsigned GroupSize = 16;
  localparam int unsigned NumGroups = BankUnits / GroupSize;
  localparam int unsigned GroupIndexWidth = $clog2(GroupSize);

  typedef logic [BankUnits-1:0] bank_map_t;

  // First set bit of a 16-bit group, lowest index first
  function automatic logic [GroupIndexWidth-1:0] first_in_group(input logic [GroupSize-1:0] bits);
    logic [GroupIndexWidth-1:0] index;
    index = '0;
    for (int i = GroupSize - 1; i >= 0; i--) begin
      if (bits[i]) index = GroupIndexWidth'(i);
    end
    return index;
  endfunction

  bank_map_t                  free_map        [NumBanks];
  bank_count_t                free_count      [NumBanks];
  row_t                       prefetch_row    [NumBanks];
  logic        [NumBanks-1:0] prefetch_valid;
  unit_count_t                free_total;

  logic        [NumBanks-1:0] allowed;
  logic        [NumBanks-1:0] first_choice;
  logic        [NumBanks-1:0] second_choice;
  logic        [NumBanks-1:0] port1_choice;
  logic        [NumBanks-1:0] granted;
  row_t                       candidate_row   [NumBanks];
  logic        [NumBanks-1:0] candidate_valid;
  bank_t                      bank0;
  bank_t                      bank1;

  // Allowed banks
  for (genvar b = 0; b < NumBanks; b++) begin : g_allowed
    assign allowed[b] = prefetch_valid[b] && !(read.valid && bank_of(read.unit) == bank_t'(b));
  end

  // Bank ranking. A bank beats another with more free units, or with as many and a lower
  // index, so the order is total and each allowed bank gets its own rank.
  always_comb begin
    first_choice  = '0;
    second_choice = '0;
    for (int b = 0; b < NumBanks; b++) begin
      int unsigned rank;
      rank = 0;
      for (int c = 0; c < NumBanks; c++) begin
        if (c != b && allowed[c] &&
            (free_count[c] > free_count[b] || (free_count[c] == free_count[b] && c < b))) begin
          rank++;
        end
      end
      first_choice[b]  = allowed[b] && rank == 0;
      second_choice[b] = allowed[b] && rank == 1;
    end
  end

  // Grants
  assign port1_choice = alloc0.request ? second_choice : first_choice;

  always_comb begin
    bank0 = '0;
    bank1 = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (first_choice[b]) bank0 = bank_t'(b);
      if (port1_choice[b]) bank1 = bank_t'(b);
    end
  end

  assign alloc0.grant = alloc0.request && first_choice != '0;
  assign alloc1.grant = alloc1.request && port1_choice != '0;
  assign alloc0.unit  = {bank0, prefetch_row[bank0]};
  assign alloc1.unit  = {bank1, prefetch_row[bank1]};

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    bank_map_t                         search_map;
    logic        [      NumGroups-1:0] group_any;
    logic        [GroupIndexWidth-1:0] group;
    logic                              grant0_here;
    logic                              grant1_here;
    logic                              read_here;
    logic                              walk_here;
    bank_map_t                         set_bits;
    bank_map_t                         clear_bits;
    bank_count_t                       count_next;

    assign grant0_here = alloc0.grant && bank0 == bank_t'(b);
    assign grant1_here = alloc1.grant && bank1 == bank_t'(b);
    assign granted[b]  = grant0_here || grant1_here;
    assign read_here   = free_read.valid && bank_of(free_read.unit) == bank_t'(b);
    assign walk_here   = free_walk.valid && bank_of(free_walk.unit) == bank_t'(b);

    // Next prefetch, searched in two levels of 16
    always_comb begin
      search_map = free_map[b];
      if (prefetch_valid[b]) search_map[prefetch_row[b]] = 1'b0;
      for (int g = 0; g < NumGroups; g++) begin
        group_any[g] = |search_map[g*GroupSize+:GroupSize];
      end
      group = first_in_group(group_any);
      candidate_row[b] = {group, first_in_group(search_map[group*GroupSize+:GroupSize])};
      candidate_valid[b] = |group_any;
    end

    // Bitmap and count
    always_comb begin
      set_bits   = '0;
      clear_bits = '0;
      if (read_here) set_bits[row_of(free_read.unit)] = 1'b1;
      if (walk_here) set_bits[row_of(free_walk.unit)] = 1'b1;
      if (granted[b]) clear_bits[prefetch_row[b]] = 1'b1;
      count_next = free_count[b] + bank_count_t'(read_here) + bank_count_t'(walk_here) -
          bank_count_t'(granted[b]);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        free_map[b]       <= '1;
        free_count[b]     <= bank_count_t'(BankUnits);
        prefetch_row[b]   <= '0;
        prefetch_valid[b] <= 1'b1;
      end else begin
        free_map[b]   <= (free_map[b] & ~clear_bits) | set_bits;
        free_count[b] <= count_next;
        if (granted[b] || !prefetch_valid[b]) begin
          prefetch_row[b]   <= candidate_row[b];
          prefetch_valid[b] <= candidate_valid[b];
        end
      end
    end
  end

  // Total free units
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_total <= unit_count_t'(BufferUnits);
    end else begin
      free_total <= free_total + unit_count_t'(free_read.valid) + unit_count_t'(free_walk.valid) -
          unit_count_t'(alloc0.grant) - unit_count_t'(alloc1.grant);
    end
  end

  assign acct.free_units = free_total;

endmodule
