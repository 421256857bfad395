// Assertions on the traffic manager register block, bound into kor_tm_apb_regs

module kor_tm_apb_checker
  import kor_tm_pkg::*;
#(
    parameter int unsigned NumCounters = 1,
    parameter int unsigned NumWideCounters = 1,
    parameter int unsigned NumReadSelects = 1
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic        [               11:0]                       paddr,
    input logic                                                    psel,
    input logic                                                    penable,
    input logic                                                    pwrite,
    input logic        [               31:0]                       pwdata,
    input logic        [               31:0]                       prdata,
    input logic                                                    pready,
    input logic                                                    pslverr,
    input logic                                                    irq,
    input logic                                                    read_mapped,
    input logic        [ NumReadSelects-1:0]                       read_select,
    input logic        [        NumIrqs-1:0]                       int_status,
    input logic        [        NumIrqs-1:0]                       int_enable,
    input logic        [        NumIrqs-1:0]                       int_events,
    input logic        [       NumPorts-1:0]                       flush_start,
    input logic        [       NumPorts-1:0]                       flush_busy,
    input logic        [    NumCounters-1:0]                       counter_clear,
    input logic        [    NumCounters-1:0][    CounterWidth-1:0] counter,
    input logic        [NumWideCounters-1:0]                       wide_counter_clear,
    input logic        [NumWideCounters-1:0][WideCounterWidth-1:0] wide_counter,
    input unit_count_t                                             free_units,
    input unit_count_t                                             free_low,
    input unit_count_t                                             pg_used           [   NumPgs],
    input unit_count_t                                             pg_watermark      [   NumPgs],
    input unit_count_t                                             queue_used        [NumQueues],
    input unit_count_t                                             queue_watermark   [NumQueues]
);

  localparam logic [11:0] AddrFlush = 12'h010;
  localparam logic [11:0] AddrIntStatus = 12'h038;
  localparam logic [11:0] LastGlobal = 12'h050;
  localparam logic [5:0] LastBlockOffset = 6'h30;

  logic access;
  logic mapped;
  unit_count_t [NumPgs-1:0] pg_used_packed;
  unit_count_t [NumQueues-1:0] queue_used_packed;
  logic flush_write;
  logic status_write;

  // The map decoded again, from the specification's address ranges
  assign access = psel && penable;
  assign mapped = paddr[1:0] == 2'b00 && (paddr <= LastGlobal ||
      ((paddr[11:10] == 2'd1 || paddr[11:10] == 2'd2) && paddr[5:0] <= LastBlockOffset));
  assign flush_write = access && pwrite && paddr == AddrFlush;
  assign status_write = access && pwrite && paddr == AddrIntStatus;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Bus protocol
  a_pready :
  assert property (disable iff (1'b0) pready == rst_n);

  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> prdata == '0 && !pslverr && !irq);

  a_prdata_outside_read :
  assert property (!(access && !pwrite) |-> prdata == '0);

  a_error_on_unmapped :
  assert property (access |-> pslverr == !mapped);

  a_error_only_in_access :
  assert property (pslverr |-> access);

  a_error_reads_zero :
  assert property (pslverr |-> prdata == '0);

  // The read selects come from the setup cycle, so they must match the address of the access
  a_read_mapped :
  assert property (access |-> read_mapped == mapped);

  a_one_read_select :
  assert property (access |-> $onehot0(read_select) && (read_select != '0) == mapped);

  m_setup_then_access :
  assume property (psel && !penable |=> psel && penable);

  m_stable_in_access :
  assume property (psel && !penable |=> $stable(paddr) && $stable(pwrite) && $stable(pwdata));

  // Interrupts
  a_irq_level :
  assert property (disable iff (1'b0) irq == (rst_n && |(int_status & int_enable)));

  a_event_sets_status :
  assert property (int_events != '0 |=> (int_status & $past(int_events)) == $past(int_events));

  a_status_only_cleared_by_write :
  assert property (!status_write |=> (int_status & $past(int_status)) == $past(int_status));

  a_status_cleared :
  assert property (status_write |=> (int_status & $past(pwdata[NumIrqs-1:0] & ~int_events)) == '0);

  // Flush command pulses
  for (genvar port = 0; port < NumPorts; port++) begin : g_flush
    a_start_from_write :
    assert property (flush_start[port] |-> $past(flush_write && pwdata[port] && !flush_busy[port]));

    a_start_on_write :
    assert property (flush_write && pwdata[port] && !flush_busy[port] && !flush_start[port] |=>
                     flush_start[port]);

    a_start_one_cycle :
    assert property (flush_start[port] |=> !flush_start[port]);
  end

  // Counters saturate, so without a clear they never fall
  for (genvar index = 0; index < NumCounters; index++) begin : g_counter
    a_no_wrap :
    assert property ($past(
        rst_n
    ) && !$past(
        counter_clear[index]
    ) |-> counter[index] >= $past(
        counter[index]
    ));
  end

  for (genvar index = 0; index < NumWideCounters; index++) begin : g_wide_counter
    a_no_wrap :
    assert property ($past(
        rst_n
    ) && !$past(
        wide_counter_clear[index]
    ) |-> wide_counter[index] >= $past(
        wide_counter[index]
    ));
  end

  // Watermarks lag their value by the one cycle of the update. The arrays are packed first
  // because $past of an unpacked array element fails in the linter.
  always_comb begin
    for (int index = 0; index < NumPgs; index++) pg_used_packed[index] = pg_used[index];
    for (int index = 0; index < NumQueues; index++) queue_used_packed[index] = queue_used[index];
  end

  a_free_low :
  assert property ($past(rst_n) |-> free_low <= $past(free_units));

  for (genvar index = 0; index < NumPgs; index++) begin : g_pg_watermark
    a_watermark :
    assert property ($past(rst_n) |-> pg_watermark[index] >= $past(pg_used_packed[index]));
  end

  for (genvar index = 0; index < NumQueues; index++) begin : g_queue_watermark
    a_watermark :
    assert property ($past(rst_n) |-> queue_watermark[index] >= $past(queue_used_packed[index]));
  end

  // Cover points
  for (genvar index = 0; index < NumIrqs; index++) begin : g_cover_irq
    cp_raised :
    cover property (!int_status[index] ##1 int_status[index]);

    cp_masked :
    cover property (int_status[index] && !int_enable[index]);

    cp_cleared :
    cover property (int_status[index] && status_write && pwdata[index] ##1 !int_status[index]);
  end

  cp_clear_meets_event :
  cover property (status_write && (pwdata[NumIrqs-1:0] & int_events) != '0);

  cp_counter_saturated :
  cover property (counter[0] == '1);

  cp_wide_counter_saturated :
  cover property (wide_counter[0] == '1);

  cp_flush_both_ports :
  cover property (flush_start == '1);

  cp_flush_ignored :
  cover property (flush_write && pwdata[0] && flush_busy[0]);

  cp_unmapped_access :
  cover property (access && !mapped);

endmodule

bind kor_tm_apb_regs kor_tm_apb_checker #(
    .NumCounters    (4 + 5 * kor_tm_pkg::NumPgs + 5 * kor_tm_pkg::NumQueues),
    .NumWideCounters(kor_tm_pkg::NumPgs + 2 * kor_tm_pkg::NumQueues),
    .NumReadSelects (NumGlobalWords + 2 * NumBlockWords)
) u_apb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .read_mapped(mapped_q),
    .read_select({global_select_q, pg_select_q, queue_select_q}),
    .int_status(int_status_q),
    .int_enable(int_enable_q),
    .int_events(int_events),
    .flush_start(flush_start_q),
    .flush_busy(flush.busy),
    .counter_clear({
      cut_cells_clear,
      flushed_cells_clear,
      exhaust_events_clear,
      dropped_cells_clear,
      pg_cells_clear,
      pg_dropped_clear,
      pg_cut_clear,
      pg_xoff_clear,
      pg_paused_clear,
      queue_cells_clear,
      queue_dropped_clear,
      queue_cut_clear,
      queue_flushed_clear,
      queue_sent_clear
    }),
    .counter({
      cut_cells,
      flushed_cells,
      exhaust_events,
      dropped_cells,
      pg_cells,
      pg_dropped,
      pg_cut,
      pg_xoff,
      pg_paused,
      queue_cells,
      queue_dropped,
      queue_cut,
      queue_flushed,
      queue_sent
    }),
    .wide_counter_clear({pg_bytes_clear, queue_bytes_clear, queue_sent_bytes_clear}),
    .wide_counter({pg_bytes, queue_bytes, queue_sent_bytes}),
    .free_units(acct.free_units),
    .free_low(free_low_q),
    .pg_used(acct.pg_used),
    .pg_watermark(pg_watermark_q),
    .queue_used(acct.queue_used),
    .queue_watermark(queue_watermark_q)
);
