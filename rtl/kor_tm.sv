// Shared-buffer traffic manager in front of the adapter's two cell ports. Cells from two
// ingress ports are stored in 128-byte units of one 128 KB buffer, kept in a queue per egress
// port and priority, and sent by a strict-priority and deficit round robin scheduler per
// egress port. Lossy priorities are dropped by dynamic thresholds, and lossless ones are
// paused through pause_out and never dropped.

module kor_tm #(
    parameter int unsigned PAUSE_RESPONSE = 32
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [511:0] s_in0_tdata,
    input  logic [ 63:0] s_in0_tkeep,
    input  logic         s_in0_tlast,
    input  logic         s_in0_tvalid,
    output logic         s_in0_tready,
    input  logic         s_in0_tdest,
    input  logic [  2:0] s_in0_tuser,
    input  logic [511:0] s_in1_tdata,
    input  logic [ 63:0] s_in1_tkeep,
    input  logic         s_in1_tlast,
    input  logic         s_in1_tvalid,
    output logic         s_in1_tready,
    input  logic         s_in1_tdest,
    input  logic [  2:0] s_in1_tuser,
    output logic [511:0] m_out0_tdata,
    output logic [ 63:0] m_out0_tkeep,
    output logic         m_out0_tlast,
    output logic         m_out0_tvalid,
    input  logic         m_out0_tready,
    output logic [  2:0] m_out0_tuser,
    output logic [511:0] m_out1_tdata,
    output logic [ 63:0] m_out1_tkeep,
    output logic         m_out1_tlast,
    output logic         m_out1_tvalid,
    input  logic         m_out1_tready,
    output logic [  2:0] m_out1_tuser,
    output logic [  7:0] pause_out0,
    output logic [  7:0] pause_out1,
    input  logic [  7:0] pause_in0,
    input  logic [  7:0] pause_in1,
    input  logic [ 11:0] paddr,
    input  logic         psel,
    input  logic         penable,
    input  logic         pwrite,
    input  logic [ 31:0] pwdata,
    output logic [ 31:0] prdata,
    output logic         pready,
    output logic         pslverr,
    output logic         irq
);

  import kor_tm_pkg::*;

  kor_tm_axis_if s_in0_if ();
  kor_tm_axis_if s_in1_if ();
  kor_tm_axis_if m_out0_if ();
  kor_tm_axis_if m_out1_if ();
  kor_tm_cfg_if cfg_if ();
  kor_tm_admit_if admit0_if ();
  kor_tm_admit_if admit1_if ();
  kor_tm_alloc_if alloc0_if ();
  kor_tm_alloc_if alloc1_if ();
  kor_tm_write_if write0_if ();
  kor_tm_write_if write1_if ();
  kor_tm_link_if link0_if ();
  kor_tm_link_if link1_if ();
  kor_tm_read_if read_if ();
  kor_tm_queue_if queue_if ();
  kor_tm_lookup_if lookup_if ();
  kor_tm_free_if free_read_if ();
  kor_tm_free_if free_walk_if ();
  kor_tm_sched_if sched0_if ();
  kor_tm_sched_if sched1_if ();
  kor_tm_unit_if unit0_if ();
  kor_tm_unit_if unit1_if ();
  kor_tm_flush_if flush_if ();
  kor_tm_acct_if acct_if ();
  kor_tm_event_if in0_event_if ();
  kor_tm_event_if in1_event_if ();
  kor_tm_event_if out0_event_if ();
  kor_tm_event_if out1_event_if ();

  // Ingress pins
  assign s_in0_if.tdata   = s_in0_tdata;
  assign s_in0_if.tkeep   = s_in0_tkeep;
  assign s_in0_if.tlast   = s_in0_tlast;
  assign s_in0_if.tdest   = s_in0_tdest;
  assign s_in0_if.tuser   = s_in0_tuser;
  assign s_in0_if.tvalid  = s_in0_tvalid;
  assign s_in0_tready     = rst_n && s_in0_if.tready;

  assign s_in1_if.tdata   = s_in1_tdata;
  assign s_in1_if.tkeep   = s_in1_tkeep;
  assign s_in1_if.tlast   = s_in1_tlast;
  assign s_in1_if.tdest   = s_in1_tdest;
  assign s_in1_if.tuser   = s_in1_tuser;
  assign s_in1_if.tvalid  = s_in1_tvalid;
  assign s_in1_tready     = rst_n && s_in1_if.tready;

  // Egress pins. tdest of the egress interfaces is the port itself and is not a pin.
  assign m_out0_tdata     = m_out0_if.tdata;
  assign m_out0_tkeep     = m_out0_if.tkeep;
  assign m_out0_tlast     = m_out0_if.tlast;
  assign m_out0_tuser     = m_out0_if.tuser;
  assign m_out0_tvalid    = rst_n && m_out0_if.tvalid;
  assign m_out0_if.tready = m_out0_tready;

  assign m_out1_tdata     = m_out1_if.tdata;
  assign m_out1_tkeep     = m_out1_if.tkeep;
  assign m_out1_tlast     = m_out1_if.tlast;
  assign m_out1_tuser     = m_out1_if.tuser;
  assign m_out1_tvalid    = rst_n && m_out1_if.tvalid;
  assign m_out1_if.tready = m_out1_tready;

  // Pause is all ones in reset
  assign pause_out0       = rst_n ? acct_if.xoff[NumPrios-1:0] : '1;
  assign pause_out1       = rst_n ? acct_if.xoff[NumPgs-1:NumPrios] : '1;

  // Write side
  kor_tm_ingress #(
      .Port(1'b0)
  ) u_ingress0 (
      .clk  (clk),
      .rst_n(rst_n),
      .s_in (s_in0_if),
      .cfg  (cfg_if),
      .admit(admit0_if),
      .alloc(alloc0_if),
      .write(write0_if),
      .link (link0_if),
      .cells(in0_event_if)
  );

  kor_tm_ingress #(
      .Port(1'b1)
  ) u_ingress1 (
      .clk  (clk),
      .rst_n(rst_n),
      .s_in (s_in1_if),
      .cfg  (cfg_if),
      .admit(admit1_if),
      .alloc(alloc1_if),
      .write(write1_if),
      .link (link1_if),
      .cells(in1_event_if)
  );

  kor_tm_admit u_admit (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg_if),
      .admit0   (admit0_if),
      .admit1   (admit1_if),
      .free_read(free_read_if),
      .free_walk(free_walk_if),
      .acct     (acct_if)
  );

  kor_tm_buf_mgr u_buf_mgr (
      .clk      (clk),
      .rst_n    (rst_n),
      .alloc0   (alloc0_if),
      .alloc1   (alloc1_if),
      .free_read(free_read_if),
      .free_walk(free_walk_if),
      .read     (read_if),
      .acct     (acct_if)
  );

  kor_tm_buffer u_buffer (
      .clk   (clk),
      .rst_n (rst_n),
      .write0(write0_if),
      .write1(write1_if),
      .read  (read_if)
  );

  kor_tm_qmgr u_qmgr (
      .clk      (clk),
      .rst_n    (rst_n),
      .link0    (link0_if),
      .link1    (link1_if),
      .queue    (queue_if),
      .lookup   (lookup_if),
      .free_walk(free_walk_if),
      .flush    (flush_if)
  );

  // Read side
  kor_tm_sched #(
      .Port(1'b0)
  ) u_sched0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_if),
      .queue   (queue_if),
      .flush   (flush_if),
      .pause_in(pause_in0),
      .sched   (sched0_if)
  );

  kor_tm_sched #(
      .Port(1'b1)
  ) u_sched1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_if),
      .queue   (queue_if),
      .flush   (flush_if),
      .pause_in(pause_in1),
      .sched   (sched1_if)
  );

  kor_tm_read_arb u_read_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .sched0   (sched0_if),
      .sched1   (sched1_if),
      .queue    (queue_if),
      .lookup   (lookup_if),
      .read     (read_if),
      .free_read(free_read_if),
      .unit0    (unit0_if),
      .unit1    (unit1_if)
  );

  kor_tm_egress #(
      .Port(1'b0)
  ) u_egress0 (
      .clk  (clk),
      .rst_n(rst_n),
      .unit (unit0_if),
      .m_out(m_out0_if),
      .cells(out0_event_if)
  );

  kor_tm_egress #(
      .Port(1'b1)
  ) u_egress1 (
      .clk  (clk),
      .rst_n(rst_n),
      .unit (unit1_if),
      .m_out(m_out1_if),
      .cells(out1_event_if)
  );

  kor_tm_apb_regs #(
      .PAUSE_RESPONSE(PAUSE_RESPONSE)
  ) u_apb_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg_if),
      .acct   (acct_if),
      .flush  (flush_if),
      .queue  (queue_if),
      .in0    (in0_event_if),
      .in1    (in1_event_if),
      .out0   (out0_event_if),
      .out1   (out1_event_if)
  );

endmodule
