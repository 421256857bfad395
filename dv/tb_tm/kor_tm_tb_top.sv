// Traffic manager alone, driven from cocotb

module kor_tm_tb_top #(
    parameter int unsigned PAUSE_RESPONSE = 32
);

  localparam int unsigned Ports = 2;
  localparam int unsigned Priorities = 8;
  localparam int unsigned BeatBytes = 64;
  localparam longint unsigned DefaultCycleLimit = 64'd4_000_000;
  localparam logic [15:0] ResponseLimit = 16'(PAUSE_RESPONSE);

  logic clk;
  logic rst_n;
  logic [63:0] cycle;
  logic [63:0] cycle_limit;
  logic [31:0] protocol_violations;

  // Manager pins
  logic [511:0] s_in0_tdata;
  logic [63:0] s_in0_tkeep;
  logic s_in0_tlast;
  logic s_in0_tvalid;
  logic s_in0_tready;
  logic s_in0_tdest;
  logic [2:0] s_in0_tuser;
  logic [511:0] s_in1_tdata;
  logic [63:0] s_in1_tkeep;
  logic s_in1_tlast;
  logic s_in1_tvalid;
  logic s_in1_tready;
  logic s_in1_tdest;
  logic [2:0] s_in1_tuser;
  logic [511:0] m_out0_tdata;
  logic [63:0] m_out0_tkeep;
  logic m_out0_tlast;
  logic m_out0_tvalid;
  logic m_out0_tready;
  logic [2:0] m_out0_tuser;
  logic [511:0] m_out1_tdata;
  logic [63:0] m_out1_tkeep;
  logic m_out1_tlast;
  logic m_out1_tvalid;
  logic m_out1_tready;
  logic [2:0] m_out1_tuser;
  logic [7:0] pause_out0;
  logic [7:0] pause_out1;
  logic [7:0] pause_in0;
  logic [7:0] pause_in1;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Handshakes registered for the cocotb side
  logic s_in0_taken;
  logic [511:0] s_in0_taken_tdata;
  logic [63:0] s_in0_taken_tkeep;
  logic s_in0_taken_tlast;
  logic s_in0_taken_tdest;
  logic [2:0] s_in0_taken_tuser;
  logic s_in1_taken;
  logic [511:0] s_in1_taken_tdata;
  logic [63:0] s_in1_taken_tkeep;
  logic s_in1_taken_tlast;
  logic s_in1_taken_tdest;
  logic [2:0] s_in1_taken_tuser;
  logic m_out0_taken;
  logic [511:0] m_out0_taken_tdata;
  logic [63:0] m_out0_taken_tkeep;
  logic m_out0_taken_tlast;
  logic [2:0] m_out0_taken_tuser;
  logic m_out1_taken;
  logic [511:0] m_out1_taken_tdata;
  logic [63:0] m_out1_taken_tkeep;
  logic m_out1_taken_tlast;
  logic [2:0] m_out1_taken_tuser;
  logic [7:0] pause_out0_seen;
  logic [7:0] pause_out1_seen;
  logic irq_seen;
  logic rst_n_seen;
  logic pready_seen;
  logic [31:0] prdata_seen;
  logic pslverr_seen;
  logic [31:0] seen_flags;

  // Port counters
  logic [63:0] s_in0_beats;
  logic [63:0] s_in0_bytes;
  logic [63:0] s_in0_cells;
  logic [63:0] s_in0_hold_cycles;
  logic [63:0] s_in1_beats;
  logic [63:0] s_in1_bytes;
  logic [63:0] s_in1_cells;
  logic [63:0] s_in1_hold_cycles;
  logic [63:0] m_out0_beats;
  logic [63:0] m_out0_bytes;
  logic [63:0] m_out0_cells;
  logic [63:0] m_out1_beats;
  logic [63:0] m_out1_bytes;
  logic [63:0] m_out1_cells;
  logic [Priorities*64-1:0] m_out0_priority_bytes;
  logic [Priorities*64-1:0] m_out1_priority_bytes;
  logic [Priorities*64-1:0] m_out0_priority_cells;
  logic [Priorities*64-1:0] m_out1_priority_cells;
  logic [Priorities*64-1:0] pause_out0_cycles;
  logic [Priorities*64-1:0] pause_out1_cycles;

  // Port rules seen at the pins
  logic [31:0] reset_violations;
  logic [31:0] egress_violations;
  logic [31:0] apb_violations;

  // Clock and defaults
  initial begin
    longint unsigned limit;
    clk   = 1'b0;
    rst_n = 1'b0;
    if (!$value$plusargs("CYCLE_LIMIT=%d", limit)) limit = DefaultCycleLimit;
    cycle_limit = 64'(limit);
    s_in0_tdata = '0;
    s_in0_tkeep = '0;
    s_in0_tlast = 1'b0;
    s_in0_tvalid = 1'b0;
    s_in0_tdest = 1'b0;
    s_in0_tuser = '0;
    s_in1_tdata = '0;
    s_in1_tkeep = '0;
    s_in1_tlast = 1'b0;
    s_in1_tvalid = 1'b0;
    s_in1_tdest = 1'b0;
    s_in1_tuser = '0;
    m_out0_tready = 1'b0;
    m_out1_tready = 1'b0;
    pause_in0 = '0;
    pause_in1 = '0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
  end

  always #1.25 clk = ~clk;

  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  always @(posedge clk) begin
    if (cycle_limit != '0 && cycle >= cycle_limit) begin
      $error("watchdog: %0d cycles reached", cycle);
      $finish;
    end
  end

  kor_tm #(
      .PAUSE_RESPONSE(PAUSE_RESPONSE)
  ) u_tm (
      .clk(clk),
      .rst_n(rst_n),
      .s_in0_tdata(s_in0_tdata),
      .s_in0_tkeep(s_in0_tkeep),
      .s_in0_tlast(s_in0_tlast),
      .s_in0_tvalid(s_in0_tvalid),
      .s_in0_tready(s_in0_tready),
      .s_in0_tdest(s_in0_tdest),
      .s_in0_tuser(s_in0_tuser),
      .s_in1_tdata(s_in1_tdata),
      .s_in1_tkeep(s_in1_tkeep),
      .s_in1_tlast(s_in1_tlast),
      .s_in1_tvalid(s_in1_tvalid),
      .s_in1_tready(s_in1_tready),
      .s_in1_tdest(s_in1_tdest),
      .s_in1_tuser(s_in1_tuser),
      .m_out0_tdata(m_out0_tdata),
      .m_out0_tkeep(m_out0_tkeep),
      .m_out0_tlast(m_out0_tlast),
      .m_out0_tvalid(m_out0_tvalid),
      .m_out0_tready(m_out0_tready),
      .m_out0_tuser(m_out0_tuser),
      .m_out1_tdata(m_out1_tdata),
      .m_out1_tkeep(m_out1_tkeep),
      .m_out1_tlast(m_out1_tlast),
      .m_out1_tvalid(m_out1_tvalid),
      .m_out1_tready(m_out1_tready),
      .m_out1_tuser(m_out1_tuser),
      .pause_out0(pause_out0),
      .pause_out1(pause_out1),
      .pause_in0(pause_in0),
      .pause_in1(pause_in1),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // Python reads these on the falling edge, never the pins just after the rising edge,
  // where one simulator still shows the values from before the edge and another those
  // from after it.
  initial begin
    s_in0_taken = 1'b0;
    s_in1_taken = 1'b0;
    m_out0_taken = 1'b0;
    m_out1_taken = 1'b0;
    pause_out0_seen = '1;
    pause_out1_seen = '1;
    irq_seen = 1'b0;
    rst_n_seen = 1'b0;
    pready_seen = 1'b0;
    prdata_seen = '0;
    pslverr_seen = 1'b0;
  end

  always @(posedge clk) begin
    s_in0_taken <= s_in0_tvalid && s_in0_tready;
    s_in0_taken_tdata <= s_in0_tdata;
    s_in0_taken_tkeep <= s_in0_tkeep;
    s_in0_taken_tlast <= s_in0_tlast;
    s_in0_taken_tdest <= s_in0_tdest;
    s_in0_taken_tuser <= s_in0_tuser;
    s_in1_taken <= s_in1_tvalid && s_in1_tready;
    s_in1_taken_tdata <= s_in1_tdata;
    s_in1_taken_tkeep <= s_in1_tkeep;
    s_in1_taken_tlast <= s_in1_tlast;
    s_in1_taken_tdest <= s_in1_tdest;
    s_in1_taken_tuser <= s_in1_tuser;
    m_out0_taken <= m_out0_tvalid && m_out0_tready;
    m_out0_taken_tdata <= m_out0_tdata;
    m_out0_taken_tkeep <= m_out0_tkeep;
    m_out0_taken_tlast <= m_out0_tlast;
    m_out0_taken_tuser <= m_out0_tuser;
    m_out1_taken <= m_out1_tvalid && m_out1_tready;
    m_out1_taken_tdata <= m_out1_tdata;
    m_out1_taken_tkeep <= m_out1_tkeep;
    m_out1_taken_tlast <= m_out1_tlast;
    m_out1_taken_tuser <= m_out1_tuser;
    pause_out0_seen <= pause_out0;
    pause_out1_seen <= pause_out1;
    irq_seen <= irq;
    rst_n_seen <= rst_n;
    pready_seen <= pready;
    prdata_seen <= prdata;
    pslverr_seen <= pslverr;
  end

  // One read per cycle gives Python every flag it polls
  assign seen_flags = {
    8'd0,
    pause_out1_seen,
    pause_out0_seen,
    1'b0,
    rst_n_seen,
    pready_seen,
    irq_seen,
    m_out1_taken,
    m_out0_taken,
    s_in1_taken,
    s_in0_taken
  };

  // Beats, bytes, cells and held cycles per port
  initial begin
    s_in0_beats = '0;
    s_in0_bytes = '0;
    s_in0_cells = '0;
    s_in0_hold_cycles = '0;
    s_in1_beats = '0;
    s_in1_bytes = '0;
    s_in1_cells = '0;
    s_in1_hold_cycles = '0;
    m_out0_beats = '0;
    m_out0_bytes = '0;
    m_out0_cells = '0;
    m_out1_beats = '0;
    m_out1_bytes = '0;
    m_out1_cells = '0;
    m_out0_priority_bytes = '0;
    m_out1_priority_bytes = '0;
    m_out0_priority_cells = '0;
    m_out1_priority_cells = '0;
    pause_out0_cycles = '0;
    pause_out1_cycles = '0;
  end

  logic [63:0] s_in0_beat_bytes;
  logic [63:0] s_in1_beat_bytes;
  logic [63:0] m_out0_beat_bytes;
  logic [63:0] m_out1_beat_bytes;

  assign s_in0_beat_bytes  = 64'($countones(s_in0_tkeep));
  assign s_in1_beat_bytes  = 64'($countones(s_in1_tkeep));
  assign m_out0_beat_bytes = 64'($countones(m_out0_tkeep));
  assign m_out1_beat_bytes = 64'($countones(m_out1_tkeep));

  always @(posedge clk) begin
    if (s_in0_tvalid && s_in0_tready) begin
      s_in0_beats <= s_in0_beats + 1;
      s_in0_bytes <= s_in0_bytes + s_in0_beat_bytes;
      if (s_in0_tlast) s_in0_cells <= s_in0_cells + 1;
    end
    if (rst_n && s_in0_tvalid && !s_in0_tready) s_in0_hold_cycles <= s_in0_hold_cycles + 1;
    if (s_in1_tvalid && s_in1_tready) begin
      s_in1_beats <= s_in1_beats + 1;
      s_in1_bytes <= s_in1_bytes + s_in1_beat_bytes;
      if (s_in1_tlast) s_in1_cells <= s_in1_cells + 1;
    end
    if (rst_n && s_in1_tvalid && !s_in1_tready) s_in1_hold_cycles <= s_in1_hold_cycles + 1;
    if (m_out0_tvalid && m_out0_tready) begin
      m_out0_beats <= m_out0_beats + 1;
      m_out0_bytes <= m_out0_bytes + m_out0_beat_bytes;
      m_out0_priority_bytes[64*m_out0_tuser+:64] <=
          m_out0_priority_bytes[64*m_out0_tuser+:64] + m_out0_beat_bytes;
      if (m_out0_tlast) begin
        m_out0_cells <= m_out0_cells + 1;
        m_out0_priority_cells[64*m_out0_tuser+:64] <= m_out0_priority_cells[64*m_out0_tuser+:64] + 1;
      end
    end
    if (m_out1_tvalid && m_out1_tready) begin
      m_out1_beats <= m_out1_beats + 1;
      m_out1_bytes <= m_out1_bytes + m_out1_beat_bytes;
      m_out1_priority_bytes[64*m_out1_tuser+:64] <=
          m_out1_priority_bytes[64*m_out1_tuser+:64] + m_out1_beat_bytes;
      if (m_out1_tlast) begin
        m_out1_cells <= m_out1_cells + 1;
        m_out1_priority_cells[64*m_out1_tuser+:64] <= m_out1_priority_cells[64*m_out1_tuser+:64] + 1;
      end
    end
    for (int i = 0; i < Priorities; i++) begin
      if (rst_n && pause_out0[i]) pause_out0_cycles[64*i+:64] <= pause_out0_cycles[64*i+:64] + 1;
      if (rst_n && pause_out1[i]) pause_out1_cycles[64*i+:64] <= pause_out1_cycles[64*i+:64] + 1;
    end
  end

  // Reset values at the pins
  initial reset_violations = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (s_in0_tready || s_in1_tready) begin
        reset_violations <= reset_violations + 1;
        $error("tready high in reset");
      end
      if (m_out0_tvalid || m_out1_tvalid) begin
        reset_violations <= reset_violations + 1;
        $error("egress tvalid high in reset");
      end
      if (pause_out0 != '1 || pause_out1 != '1) begin
        reset_violations <= reset_violations + 1;
        $error("pause_out not all ones in reset: %h %h", pause_out0, pause_out1);
      end
      if (pready || prdata != '0 || pslverr || irq) begin
        reset_violations <= reset_violations + 1;
        $error("APB outputs or irq not idle in reset");
      end
    end
  end

  // Egress stream rules: a beat held until taken, tkeep a run of ones from bit 0, full
  // beats before the last, and one priority per cell
  logic [Ports-1:0] out_waiting;
  logic [Ports-1:0] out_in_cell;
  logic [Ports-1:0][511:0] out_held_tdata;
  logic [Ports-1:0][63:0] out_held_tkeep;
  logic [Ports-1:0] out_held_tlast;
  logic [Ports-1:0][2:0] out_held_tuser;
  logic [Ports-1:0][2:0] out_cell_tuser;
  logic [Ports-1:0] out_tvalid;
  logic [Ports-1:0] out_tready;
  logic [Ports-1:0][511:0] out_tdata;
  logic [Ports-1:0][63:0] out_tkeep;
  logic [Ports-1:0] out_tlast;
  logic [Ports-1:0][2:0] out_tuser;

  assign out_tvalid = {m_out1_tvalid, m_out0_tvalid};
  assign out_tready = {m_out1_tready, m_out0_tready};
  assign out_tdata  = {m_out1_tdata, m_out0_tdata};
  assign out_tkeep  = {m_out1_tkeep, m_out0_tkeep};
  assign out_tlast  = {m_out1_tlast, m_out0_tlast};
  assign out_tuser  = {m_out1_tuser, m_out0_tuser};

  function automatic bit keep_contiguous(input logic [BeatBytes-1:0] keep);
    logic [BeatBytes:0] plus_one;
    plus_one = {1'b0, keep} + 1'b1;
    return keep != '0 && (plus_one & {1'b0, keep}) == '0;
  endfunction

  initial begin
    egress_violations = '0;
    out_waiting = '0;
    out_in_cell = '0;
  end

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!rst_n) begin
        out_waiting[p] <= 1'b0;
        out_in_cell[p] <= 1'b0;
      end else begin
        if (out_waiting[p] && (!out_tvalid[p] || out_tdata[p] != out_held_tdata[p] ||
            out_tkeep[p] != out_held_tkeep[p] || out_tlast[p] != out_held_tlast[p] ||
            out_tuser[p] != out_held_tuser[p])) begin
          egress_violations <= egress_violations + 1;
          $error("m_out%0d: beat changed or withdrawn before tready", p);
        end
        if (out_tvalid[p] && !keep_contiguous(out_tkeep[p])) begin
          egress_violations <= egress_violations + 1;
          $error("m_out%0d: tkeep %h not a run of ones from bit 0", p, out_tkeep[p]);
        end
        if (out_tvalid[p] && !out_tlast[p] && !(&out_tkeep[p])) begin
          egress_violations <= egress_violations + 1;
          $error("m_out%0d: partial beat without tlast", p);
        end
        if (out_tvalid[p] && out_in_cell[p] && out_tuser[p] != out_cell_tuser[p]) begin
          egress_violations <= egress_violations + 1;
          $error("m_out%0d: tuser changed inside a cell", p);
        end
        out_waiting[p] <= out_tvalid[p] && !out_tready[p];
        out_held_tdata[p] <= out_tdata[p];
        out_held_tkeep[p] <= out_tkeep[p];
        out_held_tlast[p] <= out_tlast[p];
        out_held_tuser[p] <= out_tuser[p];
        if (out_tvalid[p] && out_tready[p]) begin
          out_in_cell[p] <= !out_tlast[p];
          out_cell_tuser[p] <= out_tuser[p];
        end
      end
    end
  end

  // APB outputs: no wait states outside reset, and prdata zero outside a read access
  initial apb_violations = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!pready) begin
        apb_violations <= apb_violations + 1;
        $error("pready low outside reset");
      end
      if (!(psel && penable && !pwrite) && prdata != '0) begin
        apb_violations <= apb_violations + 1;
        $error("prdata %h outside a read access", prdata);
      end
    end
  end

  // Pause window of each pipeline, per ingress port and priority. Python reads it at the
  // falling edge, when the pins already show this cycle's pause_out, so that a pipeline can
  // answer a rise with the beat it drives for the very next edge.
  logic [Ports-1:0][Priorities-1:0] pause_pins;
  logic [Ports-1:0][Priorities-1:0] pause_pins_before;
  logic [Ports-1:0][Priorities-1:0][15:0] start_offset;
  logic [Ports-1:0][Priorities-1:0][15:0] start_offset_before;
  logic [Ports-1:0][Priorities-1:0] pause_rising;
  logic [Ports-1:0][Priorities-1:0] start_allowed;
  logic [Ports-1:0][Priorities-1:0] start_at_limit;
  logic [31:0] pause_window;

  assign pause_pins   = {pause_out1, pause_out0};
  assign pause_rising = pause_pins & ~pause_pins_before;

  initial begin
    pause_pins_before   = '1;
    start_offset_before = '0;
  end

  // Edges from the rise to the next edge, zero while the bit is low
  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      for (int i = 0; i < Priorities; i++) begin
        if (!pause_pins[p][i]) start_offset[p][i] = '0;
        else if (pause_rising[p][i]) start_offset[p][i] = 16'd1;
        else if (&start_offset_before[p][i]) start_offset[p][i] = start_offset_before[p][i];
        else start_offset[p][i] = start_offset_before[p][i] + 16'd1;
        start_allowed[p][i]  = !pause_pins[p][i] || start_offset[p][i] <= ResponseLimit;
        start_at_limit[p][i] = pause_pins[p][i] && start_offset[p][i] == ResponseLimit;
      end
    end
  end

  always @(posedge clk) begin
    pause_pins_before   <= pause_pins;
    start_offset_before <= start_offset;
  end

  assign pause_window = {start_at_limit[1], start_allowed[1], start_at_limit[0], start_allowed[0]};

  // Cell starts of paused priorities at the ingress pins, since the last reset
  logic [Ports-1:0] in_tvalid;
  logic [Ports-1:0] in_tready;
  logic [Ports-1:0] in_tlast;
  logic [Ports-1:0][2:0] in_tuser;
  logic [Ports-1:0] in_cell_next;
  logic [Ports*32-1:0] pause_rises;
  logic [Ports*32-1:0] paused_starts;
  logic [Ports*32-1:0] limit_starts;
  logic [Ports*32-1:0] late_starts;
  logic [Ports*16-1:0] paused_start_worst;

  assign in_tvalid = {s_in1_tvalid, s_in0_tvalid};
  assign in_tready = {s_in1_tready, s_in0_tready};
  assign in_tlast  = {s_in1_tlast, s_in0_tlast};
  assign in_tuser  = {s_in1_tuser, s_in0_tuser};

  initial begin
    in_cell_next = '1;
    pause_rises = '0;
    paused_starts = '0;
    limit_starts = '0;
    late_starts = '0;
    paused_start_worst = '0;
  end

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!rst_n) begin
        in_cell_next[p] <= 1'b1;
        pause_rises[32*p+:32] <= '0;
        paused_starts[32*p+:32] <= '0;
        limit_starts[32*p+:32] <= '0;
        late_starts[32*p+:32] <= '0;
        paused_start_worst[16*p+:16] <= '0;
      end else begin
        pause_rises[32*p+:32] <= pause_rises[32*p+:32] + 32'($countones(pause_rising[p]));
        if (in_tvalid[p] && in_tready[p]) begin
          in_cell_next[p] <= in_tlast[p];
          if (in_cell_next[p] && pause_pins[p][in_tuser[p]]) begin
            paused_starts[32*p+:32] <= paused_starts[32*p+:32] + 1;
            if (start_offset[p][in_tuser[p]] == ResponseLimit)
              limit_starts[32*p+:32] <= limit_starts[32*p+:32] + 1;
            if (start_offset[p][in_tuser[p]] > ResponseLimit)
              late_starts[32*p+:32] <= late_starts[32*p+:32] + 1;
            if (start_offset[p][in_tuser[p]] > paused_start_worst[16*p+:16])
              paused_start_worst[16*p+:16] <= start_offset[p][in_tuser[p]];
          end
        end
      end
    end
  end

  assign protocol_violations = reset_violations + egress_violations + apb_violations;

endmodule

// Cover points read the units' own signals, so they are bound into the manager
bind kor_tm kor_tm_tb_cover u_tb_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .start_hit         (u_qmgr.start_hit),
    .relink_hit        (u_qmgr.relink_hit),
    .append0_hit       (u_qmgr.append0_hit),
    .append1_hit       (u_qmgr.append1_hit),
    .moved_any         (u_qmgr.moved_any),
    .walk_start        (u_qmgr.walk_start),
    .walk_busy         (u_qmgr.walk_state == 1'b1),
    .flush_state0      (u_qmgr.flush_state[0]),
    .flush_state1      (u_qmgr.flush_state[1]),
    .flush_start       (flush_if.start),
    .append0           (link0_if.cell_valid),
    .append0_list      (link0_if.cell_list),
    .append1           (link1_if.cell_valid),
    .append1_list      (link1_if.cell_list),
    .lossless          (u_admit.lossless),
    .xoff              (u_admit.xoff),
    .xoff_next         (u_admit.xoff_next),
    .read_hit          (u_admit.read_hit),
    .walk_hit          (u_admit.walk_hit),
    .charge_hit        (u_admit.charge_hit),
    .read_from_shared  (u_admit.read_from_shared),
    .read_from_headroom(u_admit.read_from_headroom),
    .walk_from_shared  (u_admit.walk_from_shared),
    .walk_from_headroom(u_admit.walk_from_headroom),
    .request           (u_admit.request),
    .request_dest      (u_admit.request_dest),
    .request_prio0     (admit0_if.request_prio),
    .request_prio1     (admit1_if.request_prio),
    .pool_open         (u_admit.pool_open),
    .min_open          (u_admit.min_open),
    .pg_under          (u_admit.pg_under),
    .queue_under       (u_admit.queue_under),
    .cut_now           ({u_ingress1.cut_now, u_ingress0.cut_now}),
    .second_half       ({u_ingress1.half_q, u_ingress0.half_q}),
    .unit_waiting      ({u_ingress1.waiting, u_ingress0.waiting}),
    .in_tready         ({u_ingress1.tready_q, u_ingress0.tready_q}),
    .strict_any        ({u_sched1.strict_any, u_sched0.strict_any}),
    .new_round         ({u_sched1.new_round, u_sched0.new_round}),
    .round_shift0      (u_sched0.round_shift),
    .round_shift1      (u_sched1.round_shift),
    .read_request      (u_read_arb.request),
    .out0_count        (u_egress0.count),
    .out1_count        (u_egress1.count),
    .alloc_grant       ({alloc1_if.grant, alloc0_if.grant}),
    .read_valid        (read_if.valid),
    .read_unit         (read_if.unit),
    .prefetch_valid    (u_buf_mgr.prefetch_valid),
    .free_count        (u_buf_mgr.free_count)
);
