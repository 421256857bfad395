// Assertions on the package link register block, bound into kor_plink_apb_regs

module kor_plink_apb_checker #(
    parameter int unsigned IntBits     = 10,
    parameter int unsigned NumCounters = 21,
    parameter int unsigned NumLanes    = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [           11:0]       paddr,
    input logic                         psel,
    input logic                         penable,
    input logic                         pwrite,
    input logic [           31:0]       pwdata,
    input logic [           31:0]       prdata,
    input logic                         pready,
    input logic                         pslverr,
    input logic                         irq,
    input logic [    IntBits-1:0]       int_status,
    input logic [    IntBits-1:0]       int_enable,
    input logic [    IntBits-1:0]       int_set,
    input logic [   NumLanes-1:0]       lane_status,
    input logic                         retrain_cmd,
    input logic [           15:0]       request_timeout,
    input logic [           15:0]       replay_timeout,
    input logic [           15:0]       retrain_limit,
    input logic [NumCounters-1:0]       counter_clear,
    input logic [NumCounters-1:0][ 7:0] counter_inc,
    input logic [NumCounters-1:0][31:0] counter,
    input logic [   NumLanes-1:0]       lane_clear,
    input logic [   NumLanes-1:0][31:0] lane_corrected,
    input logic [   NumLanes-1:0][15:0] lane_window,
    input logic [   NumLanes-1:0]       threshold_event,
    input logic                         window_end
);

  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrIntStatus = 12'h010;
  localparam logic [11:0] AddrLaneStatus = 12'h018;
  localparam logic [11:0] LastConfig = 12'h038;
  localparam logic [11:0] LaneCorrected = 12'h080;
  localparam logic [11:0] LaneWindow = 12'h090;
  localparam logic [11:0] Counters = 12'h100;
  localparam int unsigned IntThreshold = 7;

  logic access;
  logic mapped;
  logic int_write;
  logic lane_write;
  logic ctrl_write;
  logic [NumLanes-1:0] raised_q;

  // The map decoded again from the specification's address ranges
  assign access = psel && penable;
  assign mapped = paddr[1:0] == 2'b00 && (paddr <= LastConfig ||
      (paddr >= LaneCorrected && paddr < LaneWindow + 12'(4 * NumLanes)) ||
      (paddr >= Counters && paddr < Counters + 12'(4 * NumCounters)));
  assign int_write = access && pwrite && paddr == AddrIntStatus;
  assign lane_write = access && pwrite && paddr == AddrLaneStatus;
  assign ctrl_write = access && pwrite && paddr == AddrCtrl;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Bus protocol
  m_setup_then_access :
  assume property (psel && !penable |=> psel && penable);

  m_stable_in_access :
  assume property (psel && !penable |=> $stable(paddr) && $stable(pwrite) && $stable(pwdata));

  a_pready :
  assert property (disable iff (1'b0) pready == rst_n);

  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> prdata == '0 && !pslverr && !irq);

  a_prdata_outside_read :
  assert property (!(access && !pwrite) |-> prdata == '0);

  a_error_on_unmapped :
  assert property (access |-> pslverr == !mapped);

  a_error_reads_zero :
  assert property (pslverr |-> prdata == '0);

  // Interrupt and lane status
  a_irq_level :
  assert property (disable iff (1'b0) irq == (rst_n && |(int_status & int_enable)));

  a_set_wins :
  assert property (int_set != '0 |=> (int_status & $past(int_set)) == $past(int_set));

  a_status_holds :
  assert property (!int_write |=> (int_status & $past(int_status)) == $past(int_status));

  a_status_cleared :
  assert property (int_write |=> (int_status & $past(pwdata[IntBits-1:0] & ~int_set)) == '0);

  a_lane_status_set :
  assert property (threshold_event != '0 |=> (lane_status & $past(
      threshold_event
  )) == $past(
      threshold_event
  ));

  a_lane_status_holds :
  assert property (!lane_write |=> (lane_status & $past(lane_status)) == $past(lane_status));

  a_lane_status_cleared :
  assert property (lane_write |=> (lane_status & $past(
      pwdata[NumLanes-1:0] & ~threshold_event
  )) == '0);

  a_threshold_interrupt :
  assert property (threshold_event != '0 |=> int_status[IntThreshold]);

  // Retrain command and used values
  a_retrain_on_write :
  assert property (ctrl_write && pwdata[1] |=> retrain_cmd);

  a_retrain_only_on_write :
  assert property (retrain_cmd |-> $past(ctrl_write && pwdata[1]));

  a_timeouts_nonzero :
  assert property (request_timeout != '0 && replay_timeout != '0 && retrain_limit != '0);

  // Counters: a clear keeps the increment, and a count never falls otherwise
  for (genvar index = 0; index < NumCounters; index++) begin : g_counter
    a_clear_keeps_inc :
    assert property (counter_clear[index] |=> counter[index] == 32'($past(counter_inc[index])));

    a_monotonic :
    assert property (!counter_clear[index] |=> counter[index] >= $past(counter[index]));
  end

  // Lanes: one threshold event per lane and window, and counts restart at the window end
  always_ff @(posedge clk) begin
    if (!rst_n || window_end) begin
      raised_q <= '0;
    end else begin
      raised_q <= raised_q | threshold_event;
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    a_lifetime_clear :
    assert property (lane_clear[lane] |=> lane_corrected[lane] <= 32'd8);

    a_lifetime_monotonic :
    assert property (!lane_clear[lane] |=> lane_corrected[lane] >= $past(lane_corrected[lane]));

    a_once_per_window :
    assert property (threshold_event[lane] |-> !raised_q[lane]);

    a_window_restart :
    assert property (window_end |=> lane_window[lane] == '0);

    a_window_monotonic :
    assert property (!window_end |=> lane_window[lane] >= $past(lane_window[lane]));
  end

  // The same properties in the one-expression form that the formal tools take
  f_pready :
  assert property (@(posedge clk) pready == rst_n);

  f_irq_level :
  assert property (@(posedge clk) irq == (rst_n && |(int_status & int_enable)));

  f_error_in_access :
  assert property (@(posedge clk) !pslverr || (rst_n && access && !mapped));

  f_prdata_quiet :
  assert property (@(posedge clk) prdata == '0 || (rst_n && access && !pwrite && mapped));

  f_once_per_window :
  assert property (@(posedge clk) !rst_n || (threshold_event & raised_q) == '0);

  // Cover points
  for (genvar index = 0; index < IntBits; index++) begin : g_cover_int
    cp_raised :
    cover property (!int_status[index] ##1 int_status[index]);

    cp_masked :
    cover property (int_status[index] && !int_enable[index]);

    cp_cleared :
    cover property (int_status[index] && int_write && pwdata[index] ##1 !int_status[index]);
  end

  cp_clear_meets_event :
  cover property (int_write && (pwdata[IntBits-1:0] & int_set) != '0);

  cp_counter_clear_meets_inc :
  cover property (counter_clear[0] && counter_inc[0] != '0);

  cp_counter_saturated :
  cover property (counter[0] == '1);

  cp_threshold_at_window_end :
  cover property (window_end && threshold_event != '0);

  cp_two_lanes_in_one_flit :
  cover property ($countones(threshold_event) >= 2);

  cp_unmapped_access :
  cover property (access && !mapped);

endmodule

bind kor_plink_apb_regs kor_plink_apb_checker #(
    .IntBits    (IntBits),
    .NumCounters(NumCounters),
    .NumLanes   (kor_plink_pkg::PlLanes)
) u_apb_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .paddr          (paddr),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .pwdata         (pwdata),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .irq            (irq),
    .int_status     (int_status_q),
    .int_enable     (int_enable_q),
    .int_set        (int_set),
    .lane_status    (lane_status_q),
    .retrain_cmd    (regs.retrain_cmd),
    .request_timeout(regs.request_timeout),
    .replay_timeout (regs.replay_timeout),
    .retrain_limit  (regs.retrain_limit),
    .counter_clear  (counter_clear),
    .counter_inc    (counter_inc_q),
    .counter        (counter_q),
    .lane_clear     (lane_clear),
    .lane_corrected (lane_corrected),
    .lane_window    (lane_window),
    .threshold_event(threshold_event),
    .window_end     (window_end)
);
