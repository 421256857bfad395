// Traffic manager in front of package link A, with package link B across the channel model

module kor_plink_tm_pair_tb
  import kor_plink_tb_pkg::*;
#(
    parameter int unsigned PAUSE_RESPONSE = 32
);

  localparam int unsigned NumLanes = TbLanes;
  localparam int unsigned PhyBits = TbPhyBits;
  localparam int unsigned Ports = 2;
  localparam longint unsigned DefaultCycleLimit = 64'd2_000_000;

  logic clk;
  logic rst_n;
  logic rst_a_n;
  logic rst_b_n;
  logic [63:0] cycle;
  logic [63:0] cycle_limit;

  // Manager pins. Its egress ports are link A's cell ingress.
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
  logic [511:0] a_s_cell0_tdata;
  logic [63:0] a_s_cell0_tkeep;
  logic a_s_cell0_tlast;
  logic a_s_cell0_tvalid;
  logic a_s_cell0_tready;
  logic [511:0] a_s_cell1_tdata;
  logic [63:0] a_s_cell1_tkeep;
  logic a_s_cell1_tlast;
  logic a_s_cell1_tvalid;
  logic a_s_cell1_tready;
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

  // Link A: cell ingress from the manager, everything else idle
  logic [63:0] a_s_ctrl_tdata;
  logic [7:0] a_s_ctrl_tkeep;
  logic a_s_ctrl_tlast;
  logic a_s_ctrl_tvalid;
  logic a_s_ctrl_tready;
  logic [511:0] a_m_cell0_tdata;
  logic [63:0] a_m_cell0_tkeep;
  logic a_m_cell0_tlast;
  logic a_m_cell0_tuser;
  logic a_m_cell0_tvalid;
  logic [511:0] a_m_cell1_tdata;
  logic [63:0] a_m_cell1_tkeep;
  logic a_m_cell1_tlast;
  logic a_m_cell1_tuser;
  logic a_m_cell1_tvalid;
  logic [63:0] a_m_ctrl_tdata;
  logic [7:0] a_m_ctrl_tkeep;
  logic a_m_ctrl_tlast;
  logic a_m_ctrl_tuser;
  logic a_m_ctrl_tvalid;
  logic [PhyBits-1:0] a_phy_tx_data;
  logic [PhyBits-1:0] a_phy_rx_data;
  logic [NumLanes-1:0] a_phy_rx_lock;
  logic [11:0] a_paddr;
  logic a_psel;
  logic a_penable;
  logic a_pwrite;
  logic [31:0] a_pwdata;
  logic [31:0] a_prdata;
  logic a_pready;
  logic a_pslverr;
  logic a_irq;

  // Link B: cell egress to the test, everything else idle
  logic [511:0] b_m_cell0_tdata;
  logic [63:0] b_m_cell0_tkeep;
  logic b_m_cell0_tlast;
  logic b_m_cell0_tuser;
  logic b_m_cell0_tvalid;
  logic b_m_cell0_tready;
  logic [511:0] b_m_cell1_tdata;
  logic [63:0] b_m_cell1_tkeep;
  logic b_m_cell1_tlast;
  logic b_m_cell1_tuser;
  logic b_m_cell1_tvalid;
  logic b_m_cell1_tready;
  logic b_s_cell0_tready;
  logic b_s_cell1_tready;
  logic b_s_ctrl_tready;
  logic [63:0] b_m_ctrl_tdata;
  logic [7:0] b_m_ctrl_tkeep;
  logic b_m_ctrl_tlast;
  logic b_m_ctrl_tuser;
  logic b_m_ctrl_tvalid;
  logic [PhyBits-1:0] b_phy_tx_data;
  logic [PhyBits-1:0] b_phy_rx_data;
  logic [NumLanes-1:0] b_phy_rx_lock;
  logic [11:0] b_paddr;
  logic b_psel;
  logic b_penable;
  logic b_pwrite;
  logic [31:0] b_pwdata;
  logic [31:0] b_prdata;
  logic b_pready;
  logic b_pslverr;
  logic b_irq;

  // Channel settings, the same both ways
  logic [9:0] channel_delay;
  logic [63:0] ab_seed;
  logic [63:0] ba_seed;
  logic [TbRules*16-1:0] ab_rule_hits;
  logic [TbRules*16-1:0] ba_rule_hits;
  logic [TbRules*64-1:0] ab_rule_cycle;
  logic [TbRules*64-1:0] ba_rule_cycle;
  logic ab_flit_mode;
  logic ba_flit_mode;
  logic [15:0] ab_mode_entries;
  logic [15:0] ba_mode_entries;
  logic [63:0] ab_mode_cycle;
  logic [63:0] ba_mode_cycle;
  logic [31:0] ab_flit_index;
  logic [31:0] ba_flit_index;
  logic [63:0] ab_flits;
  logic [63:0] ba_flits;
  logic [63:0] ab_data_flits;
  logic [63:0] ba_data_flits;
  logic [63:0] ab_replay_flits;
  logic [63:0] ba_replay_flits;
  logic [63:0] ab_nop_flits;
  logic [63:0] ba_nop_flits;
  logic [63:0] ab_lost_flits;
  logic [63:0] ba_lost_flits;
  logic [63:0] ab_hit_flits;
  logic [63:0] ba_hit_flits;
  logic [9:0] ab_last_seq;
  logic [9:0] ba_last_seq;
  logic [NumLanes*32-1:0] ab_error_bits;
  logic [NumLanes*32-1:0] ba_error_bits;

  // Handshakes and flags registered for the cocotb side, laid out as in the manager's own
  // bench. The egress bits stay 0 because cells are collected at link B. The manager's
  // egress handshakes are kept for the cycles in which each cell left it.
  logic s_in0_taken;
  logic s_in1_taken;
  logic [7:0] pause_out0_seen;
  logic [7:0] pause_out1_seen;
  logic irq_seen;
  logic rst_n_seen;
  logic pready_seen;
  logic [31:0] seen_flags;
  logic a_s_cell0_taken;
  logic [63:0] a_s_cell0_taken_tkeep;
  logic a_s_cell0_taken_tlast;
  logic a_s_cell1_taken;
  logic [63:0] a_s_cell1_taken_tkeep;
  logic a_s_cell1_taken_tlast;
  logic b_m_cell0_taken;
  logic [511:0] b_m_cell0_taken_tdata;
  logic [63:0] b_m_cell0_taken_tkeep;
  logic b_m_cell0_taken_tlast;
  logic b_m_cell0_taken_tuser;
  logic b_m_cell1_taken;
  logic [511:0] b_m_cell1_taken_tdata;
  logic [63:0] b_m_cell1_taken_tkeep;
  logic b_m_cell1_taken_tlast;
  logic b_m_cell1_taken_tuser;

  // Counters and rule checks
  logic [63:0] m_out0_beats;
  logic [63:0] m_out0_bytes;
  logic [63:0] m_out1_beats;
  logic [63:0] m_out1_bytes;
  logic [63:0] b_m_cell0_bytes;
  logic [63:0] b_m_cell1_bytes;
  logic [63:0] s_in0_hold_cycles;
  logic [63:0] s_in1_hold_cycles;
  logic [31:0] protocol_violations;

  initial begin
    longint unsigned limit;
    int unsigned delay;
    clk = 1'b0;
    rst_n = 1'b0;
    rst_a_n = 1'b0;
    rst_b_n = 1'b0;
    if (!$value$plusargs("CYCLE_LIMIT=%d", limit)) limit = DefaultCycleLimit;
    if (!$value$plusargs("CHANNEL_DELAY=%d", delay)) delay = 16;
    cycle_limit = 64'(limit);
    channel_delay = 10'(delay);
    ab_seed = 64'h1234_5678_9ABC_DEF0;
    ba_seed = 64'h0FED_CBA9_8765_4321;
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
    pause_in0 = '0;
    pause_in1 = '0;
    b_m_cell0_tready = 1'b0;
    b_m_cell1_tready = 1'b0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    a_paddr = '0;
    a_psel = 1'b0;
    a_penable = 1'b0;
    a_pwrite = 1'b0;
    a_pwdata = '0;
    b_paddr = '0;
    b_psel = 1'b0;
    b_penable = 1'b0;
    b_pwrite = 1'b0;
    b_pwdata = '0;
  end

  always #1.25 clk = ~clk;

  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle_limit != '0 && cycle >= cycle_limit) begin
      $error("watchdog: %0d cycles reached", cycle);
      $finish;
    end
  end

  // Unused client ports
  assign a_s_ctrl_tdata  = '0;
  assign a_s_ctrl_tkeep  = '0;
  assign a_s_ctrl_tlast  = 1'b0;
  assign a_s_ctrl_tvalid = 1'b0;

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
      .m_out0_tdata(a_s_cell0_tdata),
      .m_out0_tkeep(a_s_cell0_tkeep),
      .m_out0_tlast(a_s_cell0_tlast),
      .m_out0_tvalid(a_s_cell0_tvalid),
      .m_out0_tready(a_s_cell0_tready),
      .m_out0_tuser(),
      .m_out1_tdata(a_s_cell1_tdata),
      .m_out1_tkeep(a_s_cell1_tkeep),
      .m_out1_tlast(a_s_cell1_tlast),
      .m_out1_tvalid(a_s_cell1_tvalid),
      .m_out1_tready(a_s_cell1_tready),
      .m_out1_tuser(),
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

  kor_plink u_plink_a (
      .clk(clk),
      .rst_n(rst_a_n),
      .s_cell0_tdata(a_s_cell0_tdata),
      .s_cell0_tkeep(a_s_cell0_tkeep),
      .s_cell0_tlast(a_s_cell0_tlast),
      .s_cell0_tvalid(a_s_cell0_tvalid),
      .s_cell0_tready(a_s_cell0_tready),
      .s_cell1_tdata(a_s_cell1_tdata),
      .s_cell1_tkeep(a_s_cell1_tkeep),
      .s_cell1_tlast(a_s_cell1_tlast),
      .s_cell1_tvalid(a_s_cell1_tvalid),
      .s_cell1_tready(a_s_cell1_tready),
      .s_ctrl_tdata(a_s_ctrl_tdata),
      .s_ctrl_tkeep(a_s_ctrl_tkeep),
      .s_ctrl_tlast(a_s_ctrl_tlast),
      .s_ctrl_tvalid(a_s_ctrl_tvalid),
      .s_ctrl_tready(a_s_ctrl_tready),
      .m_cell0_tdata(a_m_cell0_tdata),
      .m_cell0_tkeep(a_m_cell0_tkeep),
      .m_cell0_tlast(a_m_cell0_tlast),
      .m_cell0_tuser(a_m_cell0_tuser),
      .m_cell0_tvalid(a_m_cell0_tvalid),
      .m_cell0_tready(1'b1),
      .m_cell1_tdata(a_m_cell1_tdata),
      .m_cell1_tkeep(a_m_cell1_tkeep),
      .m_cell1_tlast(a_m_cell1_tlast),
      .m_cell1_tuser(a_m_cell1_tuser),
      .m_cell1_tvalid(a_m_cell1_tvalid),
      .m_cell1_tready(1'b1),
      .m_ctrl_tdata(a_m_ctrl_tdata),
      .m_ctrl_tkeep(a_m_ctrl_tkeep),
      .m_ctrl_tlast(a_m_ctrl_tlast),
      .m_ctrl_tuser(a_m_ctrl_tuser),
      .m_ctrl_tvalid(a_m_ctrl_tvalid),
      .m_ctrl_tready(1'b1),
      .phy_tx_data(a_phy_tx_data),
      .phy_rx_data(a_phy_rx_data),
      .phy_rx_lock(a_phy_rx_lock),
      .paddr(a_paddr),
      .psel(a_psel),
      .penable(a_penable),
      .pwrite(a_pwrite),
      .pwdata(a_pwdata),
      .prdata(a_prdata),
      .pready(a_pready),
      .pslverr(a_pslverr),
      .irq(a_irq)
  );

  kor_plink u_plink_b (
      .clk(clk),
      .rst_n(rst_b_n),
      .s_cell0_tdata('0),
      .s_cell0_tkeep('0),
      .s_cell0_tlast(1'b0),
      .s_cell0_tvalid(1'b0),
      .s_cell0_tready(b_s_cell0_tready),
      .s_cell1_tdata('0),
      .s_cell1_tkeep('0),
      .s_cell1_tlast(1'b0),
      .s_cell1_tvalid(1'b0),
      .s_cell1_tready(b_s_cell1_tready),
      .s_ctrl_tdata('0),
      .s_ctrl_tkeep('0),
      .s_ctrl_tlast(1'b0),
      .s_ctrl_tvalid(1'b0),
      .s_ctrl_tready(b_s_ctrl_tready),
      .m_cell0_tdata(b_m_cell0_tdata),
      .m_cell0_tkeep(b_m_cell0_tkeep),
      .m_cell0_tlast(b_m_cell0_tlast),
      .m_cell0_tuser(b_m_cell0_tuser),
      .m_cell0_tvalid(b_m_cell0_tvalid),
      .m_cell0_tready(b_m_cell0_tready),
      .m_cell1_tdata(b_m_cell1_tdata),
      .m_cell1_tkeep(b_m_cell1_tkeep),
      .m_cell1_tlast(b_m_cell1_tlast),
      .m_cell1_tuser(b_m_cell1_tuser),
      .m_cell1_tvalid(b_m_cell1_tvalid),
      .m_cell1_tready(b_m_cell1_tready),
      .m_ctrl_tdata(b_m_ctrl_tdata),
      .m_ctrl_tkeep(b_m_ctrl_tkeep),
      .m_ctrl_tlast(b_m_ctrl_tlast),
      .m_ctrl_tuser(b_m_ctrl_tuser),
      .m_ctrl_tvalid(b_m_ctrl_tvalid),
      .m_ctrl_tready(1'b1),
      .phy_tx_data(b_phy_tx_data),
      .phy_rx_data(b_phy_rx_data),
      .phy_rx_lock(b_phy_rx_lock),
      .paddr(b_paddr),
      .psel(b_psel),
      .penable(b_penable),
      .pwrite(b_pwrite),
      .pwdata(b_pwdata),
      .prdata(b_prdata),
      .pready(b_pready),
      .pslverr(b_pslverr),
      .irq(b_irq)
  );

  kor_plink_tb_channel #(
      .Name("ab"),
      .Side("A")
  ) u_channel_ab (
      .clk(clk),
      .tx_rst_n(rst_a_n),
      .cycle(cycle),
      .tx_data(a_phy_tx_data),
      .rx_data(b_phy_rx_data),
      .rx_lock(b_phy_rx_lock),
      .delay(channel_delay),
      .skew('0),
      .reversed(1'b0),
      .seed(ab_seed),
      .ber('0),
      .loss_rate('0),
      .dead_mask('0),
      .freeze_mask('0),
      .lock_low('0),
      .lock_drop_mask('0),
      .lock_drop_cycles('0),
      .lock_drop_go(1'b0),
      .rules('0),
      .rule_go('0),
      .rule_hits(ab_rule_hits),
      .rule_cycle(ab_rule_cycle),
      .flit_mode(ab_flit_mode),
      .mode_entries(ab_mode_entries),
      .mode_cycle(ab_mode_cycle),
      .flit_index(ab_flit_index),
      .flits(ab_flits),
      .data_flits(ab_data_flits),
      .replay_flits(ab_replay_flits),
      .nop_flits(ab_nop_flits),
      .lost_flits(ab_lost_flits),
      .hit_flits(ab_hit_flits),
      .last_seq(ab_last_seq),
      .error_bits(ab_error_bits)
  );

  kor_plink_tb_channel #(
      .Name("ba"),
      .Side("B")
  ) u_channel_ba (
      .clk(clk),
      .tx_rst_n(rst_b_n),
      .cycle(cycle),
      .tx_data(b_phy_tx_data),
      .rx_data(a_phy_rx_data),
      .rx_lock(a_phy_rx_lock),
      .delay(channel_delay),
      .skew('0),
      .reversed(1'b0),
      .seed(ba_seed),
      .ber('0),
      .loss_rate('0),
      .dead_mask('0),
      .freeze_mask('0),
      .lock_low('0),
      .lock_drop_mask('0),
      .lock_drop_cycles('0),
      .lock_drop_go(1'b0),
      .rules('0),
      .rule_go('0),
      .rule_hits(ba_rule_hits),
      .rule_cycle(ba_rule_cycle),
      .flit_mode(ba_flit_mode),
      .mode_entries(ba_mode_entries),
      .mode_cycle(ba_mode_cycle),
      .flit_index(ba_flit_index),
      .flits(ba_flits),
      .data_flits(ba_data_flits),
      .replay_flits(ba_replay_flits),
      .nop_flits(ba_nop_flits),
      .lost_flits(ba_lost_flits),
      .hit_flits(ba_hit_flits),
      .last_seq(ba_last_seq),
      .error_bits(ba_error_bits)
  );

  initial begin
    s_in0_taken = 1'b0;
    s_in1_taken = 1'b0;
    pause_out0_seen = '1;
    pause_out1_seen = '1;
    irq_seen = 1'b0;
    rst_n_seen = 1'b0;
    pready_seen = 1'b0;
    a_s_cell0_taken = 1'b0;
    a_s_cell1_taken = 1'b0;
    b_m_cell0_taken = 1'b0;
    b_m_cell1_taken = 1'b0;
  end

  always @(posedge clk) begin
    s_in0_taken <= s_in0_tvalid && s_in0_tready;
    s_in1_taken <= s_in1_tvalid && s_in1_tready;
    pause_out0_seen <= pause_out0;
    pause_out1_seen <= pause_out1;
    irq_seen <= irq;
    rst_n_seen <= rst_n;
    pready_seen <= pready;
    a_s_cell0_taken <= a_s_cell0_tvalid && a_s_cell0_tready;
    a_s_cell0_taken_tkeep <= a_s_cell0_tkeep;
    a_s_cell0_taken_tlast <= a_s_cell0_tlast;
    a_s_cell1_taken <= a_s_cell1_tvalid && a_s_cell1_tready;
    a_s_cell1_taken_tkeep <= a_s_cell1_tkeep;
    a_s_cell1_taken_tlast <= a_s_cell1_tlast;
    b_m_cell0_taken <= b_m_cell0_tvalid && b_m_cell0_tready;
    b_m_cell0_taken_tdata <= b_m_cell0_tdata;
    b_m_cell0_taken_tkeep <= b_m_cell0_tkeep;
    b_m_cell0_taken_tlast <= b_m_cell0_tlast;
    b_m_cell0_taken_tuser <= b_m_cell0_tuser;
    b_m_cell1_taken <= b_m_cell1_tvalid && b_m_cell1_tready;
    b_m_cell1_taken_tdata <= b_m_cell1_tdata;
    b_m_cell1_taken_tkeep <= b_m_cell1_tkeep;
    b_m_cell1_taken_tlast <= b_m_cell1_tlast;
    b_m_cell1_taken_tuser <= b_m_cell1_tuser;
  end

  assign seen_flags = {
    8'd0,
    pause_out1_seen,
    pause_out0_seen,
    1'b0,
    rst_n_seen,
    pready_seen,
    irq_seen,
    2'b00,
    s_in1_taken,
    s_in0_taken
  };

  // Byte counters
  initial begin
    m_out0_beats = '0;
    m_out0_bytes = '0;
    m_out1_beats = '0;
    m_out1_bytes = '0;
    b_m_cell0_bytes = '0;
    b_m_cell1_bytes = '0;
    s_in0_hold_cycles = '0;
    s_in1_hold_cycles = '0;
  end

  always @(posedge clk) begin
    if (a_s_cell0_tvalid && a_s_cell0_tready) begin
      m_out0_beats <= m_out0_beats + 1;
      m_out0_bytes <= m_out0_bytes + 64'($countones(a_s_cell0_tkeep));
    end
    if (a_s_cell1_tvalid && a_s_cell1_tready) begin
      m_out1_beats <= m_out1_beats + 1;
      m_out1_bytes <= m_out1_bytes + 64'($countones(a_s_cell1_tkeep));
    end
    if (b_m_cell0_tvalid && b_m_cell0_tready) begin
      b_m_cell0_bytes <= b_m_cell0_bytes + 64'($countones(b_m_cell0_tkeep));
    end
    if (b_m_cell1_tvalid && b_m_cell1_tready) begin
      b_m_cell1_bytes <= b_m_cell1_bytes + 64'($countones(b_m_cell1_tkeep));
    end
    if (rst_n && s_in0_tvalid && !s_in0_tready) s_in0_hold_cycles <= s_in0_hold_cycles + 1;
    if (rst_n && s_in1_tvalid && !s_in1_tready) s_in1_hold_cycles <= s_in1_hold_cycles + 1;
  end

  // Stream rules at the manager's egress and at B's cell egress. A truncated cell at B can
  // only come from a cold restart of the link, which this bench never makes.
  logic [Ports-1:0] out_waiting;
  logic [Ports-1:0][511:0] out_held_tdata;
  logic [Ports-1:0][63:0] out_held_tkeep;
  logic [Ports-1:0] out_held_tlast;
  logic [Ports-1:0] out_tvalid;
  logic [Ports-1:0] out_tready;
  logic [Ports-1:0][511:0] out_tdata;
  logic [Ports-1:0][63:0] out_tkeep;
  logic [Ports-1:0] out_tlast;

  assign out_tvalid = {a_s_cell1_tvalid, a_s_cell0_tvalid};
  assign out_tready = {a_s_cell1_tready, a_s_cell0_tready};
  assign out_tdata  = {a_s_cell1_tdata, a_s_cell0_tdata};
  assign out_tkeep  = {a_s_cell1_tkeep, a_s_cell0_tkeep};
  assign out_tlast  = {a_s_cell1_tlast, a_s_cell0_tlast};

  function automatic bit keep_contiguous(input logic [63:0] keep);
    logic [64:0] plus_one;
    plus_one = {1'b0, keep} + 1'b1;
    return keep != '0 && (plus_one & {1'b0, keep}) == '0;
  endfunction

  initial begin
    protocol_violations = '0;
    out_waiting = '0;
  end

  always @(posedge clk) begin
    if (!rst_n && (s_in0_tready || s_in1_tready || a_s_cell0_tvalid || a_s_cell1_tvalid)) begin
      protocol_violations <= protocol_violations + 1;
      $error("manager port active in reset");
    end
    for (int p = 0; p < Ports; p++) begin
      if (!rst_n) begin
        out_waiting[p] <= 1'b0;
      end else begin
        if (out_waiting[p] && (!out_tvalid[p] || out_tdata[p] != out_held_tdata[p] ||
            out_tkeep[p] != out_held_tkeep[p] || out_tlast[p] != out_held_tlast[p])) begin
          protocol_violations <= protocol_violations + 1;
          $error("m_out%0d: beat changed or withdrawn before tready", p);
        end
        if (out_tvalid[p] && !keep_contiguous(out_tkeep[p])) begin
          protocol_violations <= protocol_violations + 1;
          $error("m_out%0d: tkeep %h not a run of ones from bit 0", p, out_tkeep[p]);
        end
        if (out_tvalid[p] && !out_tlast[p] && !(&out_tkeep[p])) begin
          protocol_violations <= protocol_violations + 1;
          $error("m_out%0d: partial beat without tlast", p);
        end
        out_waiting[p] <= out_tvalid[p] && !out_tready[p];
        out_held_tdata[p] <= out_tdata[p];
        out_held_tkeep[p] <= out_tkeep[p];
        out_held_tlast[p] <= out_tlast[p];
      end
    end
    if (rst_b_n && ((b_m_cell0_tvalid && b_m_cell0_tuser) || (b_m_cell1_tvalid && b_m_cell1_tuser))) begin
      protocol_violations <= protocol_violations + 1;
      $error("truncated cell at link B");
    end
  end

endmodule
