// Assertions on the APB register block, bound into kor_apb_regs

module kor_apb_checker #(
    parameter int unsigned NumLanes = 18,
    parameter int unsigned IntBits = 9,
    parameter int unsigned NumCounters = 18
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
    input logic [    IntBits-1:0]       int_status_q,
    input logic [    IntBits-1:0]       int_enable_q,
    input logic [    IntBits-1:0]       int_events,
    input logic                         retrain_pulse_q,
    input logic                         mgmt_ack_pulse_q,
    input logic [NumCounters-1:0]       counter_clear,
    input logic [NumCounters-1:0][ 7:0] counter_inc,
    input logic [NumCounters-1:0][31:0] counter_q,
    input logic [   NumLanes-1:0]       lane_err_clear,
    input logic [   NumLanes-1:0][31:0] lane_err_q
);

  localparam logic [11:0] AddrCtrl = 12'h00C;
  localparam logic [11:0] AddrIntStatus = 12'h034;
  localparam logic [11:0] AddrMgmtAck = 12'h03C;

  logic access;

  assign access = psel && penable;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Bus protocol
  a_pready_high :
  assert property (pready == rst_n);

  a_error_only_in_access :
  assert property (pslverr |-> access);

  a_rdata_quiet :
  assert property (!(access && !pwrite) |-> prdata == '0);

  m_setup_then_access :
  assume property (psel && !penable |=> psel && penable);

  m_stable_in_access :
  assume property (psel && !penable |=> $stable(paddr) && $stable(pwrite) && $stable(pwdata));

  // Interrupts
  a_irq_level :
  assert property (irq == |(int_status_q & int_enable_q));

  a_event_sets_status :
  assert property (int_events != '0 |=> (int_status_q & $past(int_events)) == $past(int_events));

  a_clear_without_event :
  assert property (access && pwrite && paddr == AddrIntStatus && int_events == '0 |=>
                   (int_status_q & $past(
      pwdata[IntBits-1:0]
  )) == '0);

  a_status_holds :
  assert property (!(access && pwrite && paddr == AddrIntStatus) |=> (int_status_q & $past(
      int_status_q
  )) == $past(
      int_status_q
  ));

  // Command pulses
  a_retrain_pulse :
  assert property (access && pwrite && paddr == AddrCtrl && pwdata[1] |=> retrain_pulse_q);

  a_retrain_only_on_write :
  assert property (retrain_pulse_q |-> $past(access && pwrite && paddr == AddrCtrl && pwdata[1]));

  a_ack_pulse :
  assert property (access && pwrite && paddr == AddrMgmtAck && pwdata[0] |=> mgmt_ack_pulse_q);

  a_ack_only_on_write :
  assert property (mgmt_ack_pulse_q |-> $past(
      access && pwrite && paddr == AddrMgmtAck && pwdata[0]
  ));

  // Counters: a clear keeps the increment, and a count never falls otherwise
  for (genvar c = 0; c < NumCounters; c++) begin : g_counter
    a_clear_keeps_inc :
    assert property (counter_clear[c] |=> counter_q[c] == 32'($past(counter_inc[c])));

    a_monotonic :
    assert property (!counter_clear[c] |=> counter_q[c] >= $past(counter_q[c]));
  end

  for (genvar p = 0; p < NumLanes; p++) begin : g_lane
    a_lane_clear :
    assert property (lane_err_clear[p] |=> lane_err_q[p] <= 32'd1);

    a_lane_monotonic :
    assert property (!lane_err_clear[p] |=> lane_err_q[p] >= $past(lane_err_q[p]));
  end

  // Cover points
  localparam int unsigned IntPartnerCold = 7;
  localparam int unsigned CntDropped = 7;

  logic [IntBits-1:0] int_clear;

  assign int_clear = access && pwrite && paddr == AddrIntStatus ? pwdata[IntBits-1:0] : '0;

  property raised(logic [3:0] bit_index);
    !int_status_q[bit_index] ##1 int_status_q[bit_index];
  endproperty

  property masked(logic [3:0] bit_index);
    int_status_q[bit_index] && !int_enable_q[bit_index];
  endproperty

  property cleared(logic [3:0] bit_index);
    int_status_q[bit_index] && int_clear[bit_index] ##1 !int_status_q[bit_index];
  endproperty

  // Interrupt sources raised, held while masked and cleared
  cp_int_link_up_raised :
  cover property (raised(4'd0));

  cp_int_link_up_masked :
  cover property (masked(4'd0));

  cp_int_link_up_cleared :
  cover property (cleared(4'd0));

  cp_int_link_down_raised :
  cover property (raised(4'd1));

  cp_int_link_down_masked :
  cover property (masked(4'd1));

  cp_int_link_down_cleared :
  cover property (cleared(4'd1));

  cp_int_ack_needed_raised :
  cover property (raised(4'd2));

  cp_int_ack_needed_masked :
  cover property (masked(4'd2));

  cp_int_ack_needed_cleared :
  cover property (cleared(4'd2));

  cp_int_switched_raised :
  cover property (raised(4'd3));

  cp_int_switched_masked :
  cover property (masked(4'd3));

  cp_int_switched_cleared :
  cover property (cleared(4'd3));

  cp_int_retrain_raised :
  cover property (raised(4'd4));

  cp_int_retrain_masked :
  cover property (masked(4'd4));

  cp_int_retrain_cleared :
  cover property (cleared(4'd4));

  cp_int_threshold_raised :
  cover property (raised(4'd5));

  cp_int_threshold_masked :
  cover property (masked(4'd5));

  cp_int_threshold_cleared :
  cover property (cleared(4'd5));

  cp_int_ingress_error_raised :
  cover property (raised(4'd6));

  cp_int_ingress_error_masked :
  cover property (masked(4'd6));

  cp_int_ingress_error_cleared :
  cover property (cleared(4'd6));

  cp_int_partner_cold_raised :
  cover property (raised(4'd7));

  cp_int_partner_cold_masked :
  cover property (masked(4'd7));

  cp_int_partner_cold_cleared :
  cover property (cleared(4'd7));

  cp_int_proto_error_raised :
  cover property (raised(4'd8));

  cp_int_proto_error_masked :
  cover property (masked(4'd8));

  cp_int_proto_error_cleared :
  cover property (cleared(4'd8));

  // Partner cold restart that drops our unacknowledged flits
  cp_reset_during_replay :
  cover property (int_events[IntPartnerCold] && counter_inc[CntDropped] != '0);

endmodule

bind kor_apb_regs kor_apb_checker #(
    .NumLanes(NumLanes),
    .IntBits(IntBits),
    .NumCounters(NumCounters)
) u_apb_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .paddr           (paddr),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .pwdata          (pwdata),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .int_status_q    (int_status_q),
    .int_enable_q    (int_enable_q),
    .int_events      (int_events_q),
    .retrain_pulse_q (retrain_pulse_q),
    .mgmt_ack_pulse_q(mgmt_ack_pulse_q),
    .counter_clear   (counter_clear),
    .counter_inc     (counter_inc_q),
    .counter_q       (counter_q),
    .lane_err_clear  (lane_err_clear),
    .lane_err_q      (lane_err_q)
);
