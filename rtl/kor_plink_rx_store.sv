// One class buffer of the package link. A slot is written to entry (index + base) mod Depth and
// its valid bit is set, so slots may arrive in any order, and the reader takes entries in order
// until it meets one that is not valid. A flush keeps the valid run at the reader, drops the
// rest, restarts the placement base after the kept run and closes the cell left incomplete.

module kor_plink_rx_store
  import kor_pkg::*;
  import kor_plink_pkg::*;
#(
    parameter int unsigned Depth = 512,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           place,
    // Only the index bits below the depth pick the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  pl_slot_index_t                 place_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [SlotWidth-1:0] place_data,
    input  logic           [          5:0] place_count_m1,
    input  logic                           place_has_end,
    input  logic           [          5:0] place_end_pos,
    output logic                           place_error,
    input  logic                           fetch_ready,
    output logic                           fetch_valid,
    output logic           [SlotWidth-1:0] fetch_data,
    output logic           [          5:0] fetch_count_m1,
    output logic                           fetch_has_end,
    output logic           [          5:0] fetch_end_pos,
    output logic                           fetch_cut,
    output logic                           late_cut,
    output credit_t                        return_count
);

  // The return count starts at the depth, so a depth of 4,096 would read as no credit at all
  if (Depth < 2 || Depth > 2048 || Depth != (1 << AddrWidth)) begin : g_depth_check
    $error("Depth must be a power of two from 2 to 2048");
  end

  typedef logic [AddrWidth-1:0] entry_t;
  typedef logic [AddrWidth:0] run_t;

  typedef struct packed {
    logic       cut;
    logic       open;
    logic       has_end;
    logic [5:0] end_pos;
    logic [5:0] count_m1;
  } desc_t;

  localparam int unsigned DescWidth = $bits(desc_t);
  localparam logic [Depth-1:0] AllEntries = '1;

  // Lowest set bit as {found, entry}, by a tree of pairs
  function automatic run_t first_set(input logic [Depth-1:0] bits);
    logic   [Depth-1:0] found;
    entry_t             where [Depth];
    found = bits;
    for (int n = 0; n < Depth; n++) begin
      where[n] = '0;
    end
    for (int level = 0; level < AddrWidth; level++) begin
      for (int n = 0; n < (Depth >> (level + 1)); n++) begin
        if (found[2*n]) begin
          found[n] = 1'b1;
          where[n] = where[2*n];
        end else begin
          found[n] = found[2*n+1];
          where[n] = where[2*n+1] | entry_t'(1 << level);
        end
      end
    end
    return {found[0], where[0]};
  endfunction

  logic [Depth-1:0] valid;
  entry_t read_ptr;
  entry_t base;
  logic flush_apply;
  logic flush_close;
  logic busy;

  // Placement
  entry_t write_entry;
  logic write_hit;
  logic place_write;
  logic collision;
  desc_t place_desc;

  // A slot placed in the flush cycle or while the flush is applied is dropped. The retry RX
  // restarts on the same pulse, and the far end sends nothing new before it has retrained.
  assign busy = flush || flush_apply || flush_close;
  assign write_entry = entry_t'(place_index) + base;
  assign write_hit = valid[write_entry];
  assign place_write = place && !busy && !write_hit;
  assign collision = place && !busy && write_hit;

  assign place_desc = '{
          cut: 1'b0,
          open: !place_has_end || place_end_pos != place_count_m1,
          has_end: place_has_end,
          end_pos: place_end_pos,
          count_m1: place_count_m1
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place_error <= 1'b0;
    end else begin
      place_error <= collision;
    end
  end

  // Reader
  logic  fetch;
  desc_t fetched;

  assign fetch = fetch_ready && !busy && valid[read_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
    end else begin
      fetch_valid <= fetch;
    end
  end

  assign fetch_count_m1 = fetched.count_m1;
  assign fetch_has_end = fetched.has_end;
  assign fetch_end_pos = fetched.end_pos;
  assign fetch_cut = fetched.cut;

  // Flush, first cycle: find the first gap at or after the reader
  logic [Depth-1:0] gaps;
  run_t first_ahead;
  run_t first_any;
  logic gap_found;
  entry_t gap_entry;

  assign gaps = ~valid;
  assign first_ahead = first_set(gaps & (AllEntries << read_ptr));
  assign first_any = first_set(gaps);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_apply <= 1'b0;
      flush_close <= 1'b0;
      gap_found   <= 1'b0;
      gap_entry   <= '0;
    end else begin
      flush_apply <= flush;
      flush_close <= flush_apply;
      if (flush) begin
        gap_found <= first_any[AddrWidth];
        gap_entry <= first_ahead[AddrWidth] ? first_ahead[AddrWidth-1:0] : first_any[AddrWidth-1:0];
      end
    end
  end

  // Flush, second cycle: keep the run up to the gap and read the descriptor of its last slot
  run_t kept;
  logic [Depth-1:0] from_reader;
  logic [Depth-1:0] from_gap;
  logic [Depth-1:0] keep;
  entry_t base_next;
  entry_t last_kept;
  logic close_kept;
  entry_t close_entry;

  assign kept = gap_found ? run_t'(entry_t'(gap_entry - read_ptr)) : run_t'(Depth);
  assign from_reader = AllEntries << read_ptr;
  assign from_gap = AllEntries << gap_entry;
  assign base_next = gap_found ? gap_entry : read_ptr;
  assign last_kept = base_next - 1'b1;

  always_comb begin
    if (!gap_found) begin
      keep = AllEntries;
    end else if (gap_entry >= read_ptr) begin
      keep = from_reader & ~from_gap;
    end else begin
      keep = from_reader | ~from_gap;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_kept  <= 1'b0;
      close_entry <= '0;
    end else if (flush_apply) begin
      close_kept  <= kept != '0;
      close_entry <= last_kept;
    end
  end

  // Flush, third cycle: mark the last kept slot cut if its cell is open, or hand the egress a
  // late cut when nothing is kept and the last slot read left a cell open
  logic cut_write;
  logic last_open;

  assign cut_write = flush_close && close_kept && fetched.open && !fetched.cut;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_open <= 1'b0;
      late_cut  <= 1'b0;
    end else begin
      late_cut <= flush_close && !close_kept && last_open;
      if (fetch_valid) begin
        last_open <= fetched.open && !fetched.cut;
      end else if (flush_close && !close_kept) begin
        last_open <= 1'b0;
      end
    end
  end

  // Valid bits, reader and base
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid    <= '0;
      read_ptr <= '0;
      base     <= '0;
    end else if (flush_apply) begin
      valid <= valid & keep;
      base  <= base_next;
    end else begin
      if (place_write) begin
        valid[write_entry] <= 1'b1;
      end
      if (fetch) begin
        valid[read_ptr] <= 1'b0;
        read_ptr <= read_ptr + 1'b1;
      end
    end
  end

  // Credit return count, slots read since link-up plus the free space left by the last flush
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_count <= credit_t'(Depth);
    end else if (flush_apply) begin
      return_count <= credit_t'(Depth) - credit_t'(kept);
    end else if (fetch) begin
      return_count <= return_count + 1'b1;
    end
  end

  // Slot data
  kor_ram_1r1w #(
      .Depth(Depth),
      .Width(SlotWidth)
  ) u_data_ram (
      .clk  (clk),
      .we   (place_write),
      .waddr(write_entry),
      .wdata(place_data),
      .re   (fetch),
      .raddr(read_ptr),
      .rdata(fetch_data)
  );

  // Descriptors. The flush borrows both ports, which are idle while it runs.
  logic   desc_we;
  entry_t desc_waddr;
  desc_t  desc_wdata;
  logic   desc_re;
  entry_t desc_raddr;

  assign desc_we = place_write || cut_write;
  assign desc_waddr = cut_write ? close_entry : write_entry;
  assign desc_wdata = cut_write ?
      '{
          cut: 1'b1,
          open: fetched.open,
          has_end: fetched.has_end,
          end_pos: fetched.end_pos,
          count_m1: fetched.count_m1
      }
      : place_desc;
  assign desc_re = fetch || flush_apply;
  assign desc_raddr = flush_apply ? last_kept : read_ptr;

  kor_ram_1r1w #(
      .Depth(Depth),
      .Width(DescWidth)
  ) u_desc_ram (
      .clk  (clk),
      .we   (desc_we),
      .waddr(desc_waddr),
      .wdata(desc_wdata),
      .re   (desc_re),
      .raddr(desc_raddr),
      .rdata(fetched)
  );

endmodule
