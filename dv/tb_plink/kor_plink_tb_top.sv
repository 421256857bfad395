// Two package links, A and B, joined through a channel model in each direction

module kor_plink_tb_top
  import kor_plink_tb_pkg::*;
#(
    parameter bit CTRL_EN = 1'b1,
    parameter int unsigned RX_CELL_SLOTS = 512,
    parameter int unsigned RX_CTRL_SLOTS = 128,
    parameter int unsigned DESKEW_MAX = 8,
    parameter longint unsigned DefaultCycleLimit = 2000000
);

  logic clk;
  logic rst_a_n;
  logic rst_b_n;
  logic [63:0] cycle;
  logic [63:0] cycle_limit;
  logic [31:0] protocol_violations;

  // Side A pins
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
  logic a_m_cell0_tready;
  logic [511:0] a_m_cell1_tdata;
  logic [63:0] a_m_cell1_tkeep;
  logic a_m_cell1_tlast;
  logic a_m_cell1_tuser;
  logic a_m_cell1_tvalid;
  logic a_m_cell1_tready;
  logic [63:0] a_m_ctrl_tdata;
  logic [7:0] a_m_ctrl_tkeep;
  logic a_m_ctrl_tlast;
  logic a_m_ctrl_tuser;
  logic a_m_ctrl_tvalid;
  logic a_m_ctrl_tready;
  logic [TbPhyBits-1:0] a_phy_tx_data;
  logic [TbPhyBits-1:0] a_phy_rx_data;
  logic [TbLanes-1:0] a_phy_rx_lock;
  logic [11:0] a_paddr;
  logic a_psel;
  logic a_penable;
  logic a_pwrite;
  logic [31:0] a_pwdata;
  logic [31:0] a_prdata;
  logic a_pready;
  logic a_pslverr;
  logic a_irq;

  // Side B pins
  logic [511:0] b_s_cell0_tdata;
  logic [63:0] b_s_cell0_tkeep;
  logic b_s_cell0_tlast;
  logic b_s_cell0_tvalid;
  logic b_s_cell0_tready;
  logic [511:0] b_s_cell1_tdata;
  logic [63:0] b_s_cell1_tkeep;
  logic b_s_cell1_tlast;
  logic b_s_cell1_tvalid;
  logic b_s_cell1_tready;
  logic [63:0] b_s_ctrl_tdata;
  logic [7:0] b_s_ctrl_tkeep;
  logic b_s_ctrl_tlast;
  logic b_s_ctrl_tvalid;
  logic b_s_ctrl_tready;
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
  logic [63:0] b_m_ctrl_tdata;
  logic [7:0] b_m_ctrl_tkeep;
  logic b_m_ctrl_tlast;
  logic b_m_ctrl_tuser;
  logic b_m_ctrl_tvalid;
  logic b_m_ctrl_tready;
  logic [TbPhyBits-1:0] b_phy_tx_data;
  logic [TbPhyBits-1:0] b_phy_rx_data;
  logic [TbLanes-1:0] b_phy_rx_lock;
  logic [11:0] b_paddr;
  logic b_psel;
  logic b_penable;
  logic b_pwrite;
  logic [31:0] b_pwdata;
  logic [31:0] b_prdata;
  logic b_pready;
  logic b_pslverr;
  logic b_irq;

  // Channel A to B controls and counts
  logic [9:0] ab_delay;
  logic [TbLanes*6-1:0] ab_skew;
  logic ab_reversed;
  logic [63:0] ab_seed;
  logic [TbLanes*32-1:0] ab_ber;
  logic [31:0] ab_loss_rate;
  logic [TbLanes-1:0] ab_dead_mask;
  logic [TbLanes-1:0] ab_freeze_mask;
  logic [TbLanes-1:0] ab_lock_low;
  logic [TbLanes-1:0] ab_lock_drop_mask;
  logic [15:0] ab_lock_drop_cycles;
  logic ab_lock_drop_go;
  logic [TbRules*TbRuleBits-1:0] ab_rules;
  logic [TbRules-1:0] ab_rule_go;
  logic [TbRules*16-1:0] ab_rule_hits;
  logic [TbRules*64-1:0] ab_rule_cycle;
  logic ab_flit_mode;
  logic [15:0] ab_mode_entries;
  logic [63:0] ab_mode_cycle;
  logic [31:0] ab_flit_index;
  logic [63:0] ab_flits;
  logic [63:0] ab_data_flits;
  logic [63:0] ab_replay_flits;
  logic [63:0] ab_nop_flits;
  logic [63:0] ab_lost_flits;
  logic [63:0] ab_hit_flits;
  logic [9:0] ab_last_seq;
  logic [TbLanes*32-1:0] ab_error_bits;
  logic ab_latency_clear;
  logic [31:0] ab_latency_count;
  logic [31:0] ab_latency_max;
  logic [63:0] ab_latency_total;

  // Channel B to A controls and counts
  logic [9:0] ba_delay;
  logic [TbLanes*6-1:0] ba_skew;
  logic ba_reversed;
  logic [63:0] ba_seed;
  logic [TbLanes*32-1:0] ba_ber;
  logic [31:0] ba_loss_rate;
  logic [TbLanes-1:0] ba_dead_mask;
  logic [TbLanes-1:0] ba_freeze_mask;
  logic [TbLanes-1:0] ba_lock_low;
  logic [TbLanes-1:0] ba_lock_drop_mask;
  logic [15:0] ba_lock_drop_cycles;
  logic ba_lock_drop_go;
  logic [TbRules*TbRuleBits-1:0] ba_rules;
  logic [TbRules-1:0] ba_rule_go;
  logic [TbRules*16-1:0] ba_rule_hits;
  logic [TbRules*64-1:0] ba_rule_cycle;
  logic ba_flit_mode;
  logic [15:0] ba_mode_entries;
  logic [63:0] ba_mode_cycle;
  logic [31:0] ba_flit_index;
  logic [63:0] ba_flits;
  logic [63:0] ba_data_flits;
  logic [63:0] ba_replay_flits;
  logic [63:0] ba_nop_flits;
  logic [63:0] ba_lost_flits;
  logic [63:0] ba_hit_flits;
  logic [9:0] ba_last_seq;
  logic [TbLanes*32-1:0] ba_error_bits;
  logic ba_latency_clear;
  logic [31:0] ba_latency_count;
  logic [31:0] ba_latency_max;
  logic [63:0] ba_latency_total;

  // Port counts, rule checks and the handshakes registered for the cocotb drivers
  logic [63:0] a_s_cell0_bytes;
  logic [63:0] a_s_cell0_beats;
  logic [31:0] a_s_cell0_violations;
  logic a_s_cell0_taken;
  logic [511:0] a_s_cell0_taken_tdata;
  logic [63:0] a_s_cell0_taken_tkeep;
  logic a_s_cell0_taken_tlast;
  logic a_s_cell0_taken_tuser;
  logic [63:0] a_s_cell1_bytes;
  logic [63:0] a_s_cell1_beats;
  logic [31:0] a_s_cell1_violations;
  logic a_s_cell1_taken;
  logic [511:0] a_s_cell1_taken_tdata;
  logic [63:0] a_s_cell1_taken_tkeep;
  logic a_s_cell1_taken_tlast;
  logic a_s_cell1_taken_tuser;
  logic [63:0] a_s_ctrl_bytes;
  logic [63:0] a_s_ctrl_beats;
  logic [31:0] a_s_ctrl_violations;
  logic a_s_ctrl_taken;
  logic [63:0] a_s_ctrl_taken_tdata;
  logic [7:0] a_s_ctrl_taken_tkeep;
  logic a_s_ctrl_taken_tlast;
  logic a_s_ctrl_taken_tuser;
  logic [63:0] a_m_cell0_bytes;
  logic [63:0] a_m_cell0_beats;
  logic [31:0] a_m_cell0_violations;
  logic a_m_cell0_taken;
  logic [511:0] a_m_cell0_taken_tdata;
  logic [63:0] a_m_cell0_taken_tkeep;
  logic a_m_cell0_taken_tlast;
  logic a_m_cell0_taken_tuser;
  logic [63:0] a_m_cell1_bytes;
  logic [63:0] a_m_cell1_beats;
  logic [31:0] a_m_cell1_violations;
  logic a_m_cell1_taken;
  logic [511:0] a_m_cell1_taken_tdata;
  logic [63:0] a_m_cell1_taken_tkeep;
  logic a_m_cell1_taken_tlast;
  logic a_m_cell1_taken_tuser;
  logic [63:0] a_m_ctrl_bytes;
  logic [63:0] a_m_ctrl_beats;
  logic [31:0] a_m_ctrl_violations;
  logic a_m_ctrl_taken;
  logic [63:0] a_m_ctrl_taken_tdata;
  logic [7:0] a_m_ctrl_taken_tkeep;
  logic a_m_ctrl_taken_tlast;
  logic a_m_ctrl_taken_tuser;
  logic [31:0] a_reset_violations;
  logic [63:0] b_s_cell0_bytes;
  logic [63:0] b_s_cell0_beats;
  logic [31:0] b_s_cell0_violations;
  logic b_s_cell0_taken;
  logic [511:0] b_s_cell0_taken_tdata;
  logic [63:0] b_s_cell0_taken_tkeep;
  logic b_s_cell0_taken_tlast;
  logic b_s_cell0_taken_tuser;
  logic [63:0] b_s_cell1_bytes;
  logic [63:0] b_s_cell1_beats;
  logic [31:0] b_s_cell1_violations;
  logic b_s_cell1_taken;
  logic [511:0] b_s_cell1_taken_tdata;
  logic [63:0] b_s_cell1_taken_tkeep;
  logic b_s_cell1_taken_tlast;
  logic b_s_cell1_taken_tuser;
  logic [63:0] b_s_ctrl_bytes;
  logic [63:0] b_s_ctrl_beats;
  logic [31:0] b_s_ctrl_violations;
  logic b_s_ctrl_taken;
  logic [63:0] b_s_ctrl_taken_tdata;
  logic [7:0] b_s_ctrl_taken_tkeep;
  logic b_s_ctrl_taken_tlast;
  logic b_s_ctrl_taken_tuser;
  logic [63:0] b_m_cell0_bytes;
  logic [63:0] b_m_cell0_beats;
  logic [31:0] b_m_cell0_violations;
  logic b_m_cell0_taken;
  logic [511:0] b_m_cell0_taken_tdata;
  logic [63:0] b_m_cell0_taken_tkeep;
  logic b_m_cell0_taken_tlast;
  logic b_m_cell0_taken_tuser;
  logic [63:0] b_m_cell1_bytes;
  logic [63:0] b_m_cell1_beats;
  logic [31:0] b_m_cell1_violations;
  logic b_m_cell1_taken;
  logic [511:0] b_m_cell1_taken_tdata;
  logic [63:0] b_m_cell1_taken_tkeep;
  logic b_m_cell1_taken_tlast;
  logic b_m_cell1_taken_tuser;
  logic [63:0] b_m_ctrl_bytes;
  logic [63:0] b_m_ctrl_beats;
  logic [31:0] b_m_ctrl_violations;
  logic b_m_ctrl_taken;
  logic [63:0] b_m_ctrl_taken_tdata;
  logic [7:0] b_m_ctrl_taken_tkeep;
  logic b_m_ctrl_taken_tlast;
  logic b_m_ctrl_taken_tuser;
  logic [31:0] b_reset_violations;

  // Clock and defaults
  initial begin
    longint unsigned limit;
    int unsigned channel_delay;
    clk = 1'b0;
    rst_a_n = 1'b0;
    rst_b_n = 1'b0;
    if (!$value$plusargs("CYCLE_LIMIT=%d", limit)) limit = DefaultCycleLimit;
    if (!$value$plusargs("CHANNEL_DELAY=%d", channel_delay)) channel_delay = 16;
    cycle_limit = 64'(limit);
    ab_delay = 10'(channel_delay);
    ab_skew = '0;
    ab_reversed = '0;
    ab_seed = 64'h1234_5678_9ABC_DEF0;
    ab_ber = '0;
    ab_loss_rate = '0;
    ab_dead_mask = '0;
    ab_freeze_mask = '0;
    ab_lock_low = '0;
    ab_lock_drop_mask = '0;
    ab_lock_drop_cycles = '0;
    ab_lock_drop_go = '0;
    ab_rules = '0;
    ab_rule_go = '0;
    ab_latency_clear = 1'b0;
    ba_delay = 10'(channel_delay);
    ba_skew = '0;
    ba_reversed = '0;
    ba_seed = 64'h0FED_CBA9_8765_4321;
    ba_ber = '0;
    ba_loss_rate = '0;
    ba_dead_mask = '0;
    ba_freeze_mask = '0;
    ba_lock_low = '0;
    ba_lock_drop_mask = '0;
    ba_lock_drop_cycles = '0;
    ba_lock_drop_go = '0;
    ba_rules = '0;
    ba_rule_go = '0;
    ba_latency_clear = 1'b0;
    a_s_cell0_tdata = '0;
    a_s_cell0_tkeep = '0;
    a_s_cell0_tlast = 1'b0;
    a_s_cell0_tvalid = 1'b0;
    a_s_cell1_tdata = '0;
    a_s_cell1_tkeep = '0;
    a_s_cell1_tlast = 1'b0;
    a_s_cell1_tvalid = 1'b0;
    a_s_ctrl_tdata = '0;
    a_s_ctrl_tkeep = '0;
    a_s_ctrl_tlast = 1'b0;
    a_s_ctrl_tvalid = 1'b0;
    a_m_cell0_tready = 1'b0;
    a_m_cell1_tready = 1'b0;
    a_m_ctrl_tready = 1'b0;
    a_paddr = '0;
    a_psel = '0;
    a_penable = '0;
    a_pwrite = '0;
    a_pwdata = '0;
    b_s_cell0_tdata = '0;
    b_s_cell0_tkeep = '0;
    b_s_cell0_tlast = 1'b0;
    b_s_cell0_tvalid = 1'b0;
    b_s_cell1_tdata = '0;
    b_s_cell1_tkeep = '0;
    b_s_cell1_tlast = 1'b0;
    b_s_cell1_tvalid = 1'b0;
    b_s_ctrl_tdata = '0;
    b_s_ctrl_tkeep = '0;
    b_s_ctrl_tlast = 1'b0;
    b_s_ctrl_tvalid = 1'b0;
    b_m_cell0_tready = 1'b0;
    b_m_cell1_tready = 1'b0;
    b_m_ctrl_tready = 1'b0;
    b_paddr = '0;
    b_psel = '0;
    b_penable = '0;
    b_pwrite = '0;
    b_pwdata = '0;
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

  // Side A
  kor_plink #(
      .CTRL_EN(CTRL_EN),
      .RX_CELL_SLOTS(RX_CELL_SLOTS),
      .RX_CTRL_SLOTS(RX_CTRL_SLOTS),
      .DESKEW_MAX(DESKEW_MAX)
  ) u_plink_a (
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
      .m_cell0_tready(a_m_cell0_tready),
      .m_cell1_tdata(a_m_cell1_tdata),
      .m_cell1_tkeep(a_m_cell1_tkeep),
      .m_cell1_tlast(a_m_cell1_tlast),
      .m_cell1_tuser(a_m_cell1_tuser),
      .m_cell1_tvalid(a_m_cell1_tvalid),
      .m_cell1_tready(a_m_cell1_tready),
      .m_ctrl_tdata(a_m_ctrl_tdata),
      .m_ctrl_tkeep(a_m_ctrl_tkeep),
      .m_ctrl_tlast(a_m_ctrl_tlast),
      .m_ctrl_tuser(a_m_ctrl_tuser),
      .m_ctrl_tvalid(a_m_ctrl_tvalid),
      .m_ctrl_tready(a_m_ctrl_tready),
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

  // Side B
  kor_plink #(
      .CTRL_EN(CTRL_EN),
      .RX_CELL_SLOTS(RX_CELL_SLOTS),
      .RX_CTRL_SLOTS(RX_CTRL_SLOTS),
      .DESKEW_MAX(DESKEW_MAX)
  ) u_plink_b (
      .clk(clk),
      .rst_n(rst_b_n),
      .s_cell0_tdata(b_s_cell0_tdata),
      .s_cell0_tkeep(b_s_cell0_tkeep),
      .s_cell0_tlast(b_s_cell0_tlast),
      .s_cell0_tvalid(b_s_cell0_tvalid),
      .s_cell0_tready(b_s_cell0_tready),
      .s_cell1_tdata(b_s_cell1_tdata),
      .s_cell1_tkeep(b_s_cell1_tkeep),
      .s_cell1_tlast(b_s_cell1_tlast),
      .s_cell1_tvalid(b_s_cell1_tvalid),
      .s_cell1_tready(b_s_cell1_tready),
      .s_ctrl_tdata(b_s_ctrl_tdata),
      .s_ctrl_tkeep(b_s_ctrl_tkeep),
      .s_ctrl_tlast(b_s_ctrl_tlast),
      .s_ctrl_tvalid(b_s_ctrl_tvalid),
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
      .m_ctrl_tready(b_m_ctrl_tready),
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

  // Channel A to B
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
      .delay(ab_delay),
      .skew(ab_skew),
      .reversed(ab_reversed),
      .seed(ab_seed),
      .ber(ab_ber),
      .loss_rate(ab_loss_rate),
      .dead_mask(ab_dead_mask),
      .freeze_mask(ab_freeze_mask),
      .lock_low(ab_lock_low),
      .lock_drop_mask(ab_lock_drop_mask),
      .lock_drop_cycles(ab_lock_drop_cycles),
      .lock_drop_go(ab_lock_drop_go),
      .rules(ab_rules),
      .rule_go(ab_rule_go),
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

  kor_tb_latency u_latency_ab (
      .clk(clk),
      .clear(ab_latency_clear),
      .in_valid(a_s_ctrl_tvalid),
      .in_ready(a_s_ctrl_tready),
      .in_last(a_s_ctrl_tlast),
      .out_valid(b_m_ctrl_tvalid),
      .out_ready(b_m_ctrl_tready),
      .out_last(b_m_ctrl_tlast),
      .count(ab_latency_count),
      .maximum(ab_latency_max),
      .total(ab_latency_total)
  );

  // Channel B to A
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
      .delay(ba_delay),
      .skew(ba_skew),
      .reversed(ba_reversed),
      .seed(ba_seed),
      .ber(ba_ber),
      .loss_rate(ba_loss_rate),
      .dead_mask(ba_dead_mask),
      .freeze_mask(ba_freeze_mask),
      .lock_low(ba_lock_low),
      .lock_drop_mask(ba_lock_drop_mask),
      .lock_drop_cycles(ba_lock_drop_cycles),
      .lock_drop_go(ba_lock_drop_go),
      .rules(ba_rules),
      .rule_go(ba_rule_go),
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

  kor_tb_latency u_latency_ba (
      .clk(clk),
      .clear(ba_latency_clear),
      .in_valid(b_s_ctrl_tvalid),
      .in_ready(b_s_ctrl_tready),
      .in_last(b_s_ctrl_tlast),
      .out_valid(a_m_ctrl_tvalid),
      .out_ready(a_m_ctrl_tready),
      .out_last(a_m_ctrl_tlast),
      .count(ba_latency_count),
      .maximum(ba_latency_max),
      .total(ba_latency_total)
  );

  // Side A port counters, checkers and samplers
  kor_tb_port_counter #(
      .Bytes(64)
  ) u_counter_a_s_cell0 (
      .clk(clk),
      .tkeep(a_s_cell0_tkeep),
      .tvalid(a_s_cell0_tvalid),
      .tready(a_s_cell0_tready),
      .byte_count(a_s_cell0_bytes),
      .beat_count(a_s_cell0_beats)
  );

  kor_tb_axis_checker #(
      .Bytes  (64),
      .Egress (1'b0),
      .TiedOff(1'b0)
  ) u_checker_a_s_cell0 (
      .clk(clk),
      .rst_n(rst_a_n),
      .tdata(a_s_cell0_tdata),
      .tkeep(a_s_cell0_tkeep),
      .tlast(a_s_cell0_tlast),
      .tuser(1'b0),
      .tvalid(a_s_cell0_tvalid),
      .tready(a_s_cell0_tready),
      .violations(a_s_cell0_violations)
  );

  kor_tb_beat_sampler #(
      .Bytes(64)
  ) u_sampler_a_s_cell0 (
      .clk(clk),
      .tdata(a_s_cell0_tdata),
      .tkeep(a_s_cell0_tkeep),
      .tlast(a_s_cell0_tlast),
      .tuser(1'b0),
      .tvalid(a_s_cell0_tvalid),
      .tready(a_s_cell0_tready),
      .taken(a_s_cell0_taken),
      .taken_tdata(a_s_cell0_taken_tdata),
      .taken_tkeep(a_s_cell0_taken_tkeep),
      .taken_tlast(a_s_cell0_taken_tlast),
      .taken_tuser(a_s_cell0_taken_tuser)
  );

  kor_tb_port_counter #(
      .Bytes(64)
  ) u_counter_a_s_cell1 (
      .clk(clk),
      .tkeep(a_s_cell1_tkeep),
      .tvalid(a_s_cell1_tvalid),
      .tready(a_s_cell1_tready),
      .byte_count(a_s_cell1_bytes),
      .beat_count(a_s_cell1_beats)
  );

  kor_tb_axis_checker #(
      .Bytes  (64),
      .Egress (1'b0),
      .TiedOff(1'b0)
  ) u_checker_a_s_cell1 (
      .clk(clk),
      .rst_n(rst_a_n),
      .tdata(a_s_cell1_tdata),
      .tkeep(a_s_cell1_tkeep),
      .tlast(a_s_cell1_tlast),
      .tuser(1'b0),
      .tvalid(a_s_cell1_tvalid),
      .tready(a_s_cell1_tready),
      .violations(a_s_cell1_violations)
  );

  kor_tb_beat_sampler #(
      .Bytes(64)
  ) u_sampler_a_s_cell1 (
      .clk(clk),
      .tdata(a_s_cell1_tdata),
      .tkeep(a_s_cell1_tkeep),
      .tlast(a_s_cell1_tlast),
      .tuser(1'b0),
      .tvalid(a_s_cell1_tvalid),
      .tready(a_s_cell1_tready),
      .taken(a_s_cell1_taken),
      .taken_tdata(a_s_cell1_taken_tdata),
      .taken_tkeep(a_s_cell1_taken_tkeep),
      .taken_tlast(a_s_cell1_taken_tlast),
      .taken_tuser(a_s_cell1_taken_tuser)
  );

  kor_tb_port_counter #(
      .Bytes(8)
  ) u_counter_a_s_ctrl (
      .clk(clk),
      .tkeep(a_s_ctrl_tkeep),
      .tvalid(a_s_ctrl_tvalid),
      .tready(a_s_ctrl_tready),
      .byte_count(a_s_ctrl_bytes),
      .beat_count(a_s_ctrl_beats)
  );

  kor_tb_axis_checker #(
      .Bytes  (8),
      .Egress (1'b0),
      .TiedOff(CTRL_EN == 0)
  ) u_checker_a_s_ctrl (
      .clk(clk),
      .rst_n(rst_a_n),
      .tdata(a_s_ctrl_tdata),
      .tkeep(a_s_ctrl_tkeep),
      .tlast(a_s_ctrl_tlast),
      .tuser(1'b0),
      .tvalid(a_s_ctrl_tvalid),
      .tready(a_s_ctrl_tready),
      .violations(a_s_ctrl_violations)
  );

  kor_tb_beat_sampler #(
      .Bytes(8)
  ) u_sampler_a_s_ctrl (
      .clk(clk),
      .tdata(a_s_ctrl_tdata),
      .tkeep(a_s_ctrl_tkeep),
      .tlast(a_s_ctrl_tlast),
      .tuser(1'b0),
      .tvalid(a_s_ctrl_tvalid),
      .tready(a_s_ctrl_tready),
      .taken(a_s_ctrl_taken),
      .taken_tdata(a_s_ctrl_taken_tdata),
      .taken_tkeep(a_s_ctrl_taken_tkeep),
      .taken_tlast(a_s_ctrl_taken_tlast),
      .taken_tuser(a_s_ctrl_taken_tuser)
  );

  kor_tb_port_counter #(
      .Bytes(64)
  ) u_counter_a_m_cell0 (
      .clk(clk),
      .tkeep(a_m_cell0_tkeep),
      .tvalid(a_m_cell0_tvalid),
      .tready(a_m_cell0_tready),
      .byte_count(a_m_cell0_bytes),
      .beat_count(a_m_cell0_beats)
  );

  kor_tb_axis_checker #(
      .Bytes  (64),
      .Egress (1'b1),
      .TiedOff(1'b0)
  ) u_checker_a_m_cell0 (
      .clk(clk),
      .rst_n(rst_a_n),
      .tdata(a_m_cell0_tdata),
      .tkeep(a_m_cell0_tkeep),
      .tlast(a_m_cell0_tlast),
      .tuser(a_m_cell0_tuser),
      .tvalid(a_m_cell0_tvalid),
      .tready(a_m_cell0_tready),
      .violations(a_m_cell0_violations)
  );

  kor_tb_beat_sampler #(
      .Bytes(64)
  ) u_sampler_a_m_cell0 (
      .clk(clk),
      .tdata(a_m_cell0_tdata),
      .tkeep(a_m_cell0_tkeep),
      .tlast(a_m_cell0_tlast),
      .tuser(a_m_cell0_tuser),
      .tvalid(a_m_cell0_tvalid),
      .tready(a_m_cell0_tready),
      .taken(a_m_cell0_taken),
      .taken_tdata(a_m_cell0_taken_tdata),
      .taken_tkeep(a_m_cell0_taken_tkeep),
      .taken_tlast(a_m_cell0_taken_tlast),
      .taken_tuser(a_m_cell0_taken_tuser)
  );

  kor_tb_port_counter #(
      .Bytes(64)
  ) u_counter_a_m_cell1 (
      .clk(clk),
      .tkeep(a_m_cell1_tkeep),
      .tvalid(a_m_cell1_tvalid),
      .tready(a_m_cell1_tready),
      .byte_count(a_m_cell1_bytes),
      .beat_count(a_m_cell1_beats)
  );

  kor_tb_axis_checker #(
      .Bytes  (64),
      .Egress (1'b1),
      .TiedOff(1'b0)
  ) u_checker_a_m_cell1 (
      .clk(clk),
      .rst_n(rst_a_n),
      .tdata(a_m_cell1_tdata),
      .tkeep(a_m_cell1_tkeep),
      .tlast(a_m_cell1_tlast),
      .tuser(a_m_cell1_tuser),
      .tvalid(a_m_cell1_tvalid),
      .tready(a_m_cell1_tready),
      .violations(a_m_cell1_violations)
  );

  kor_tb_beat_sampler #(
      .Bytes(64)
  ) u_sampler_a_m_cell1 (
      .clk(clk),
      .tdata(a_m_cell1_tdata),
      .tkeep(a_m_cell1_tkeep),
      .tlast(a_m_cell1_tlast),
      .tuser(a_m_cell1_tuser),
      .tvalid(a_m_cell1_tvalid),
      .tready(a_m_cell1_tready),
      .taken(a_m_cell1_taken),
      .taken_tdata(a_m_cell1_taken_tdata),
      .taken_tkeep(a_m_cell1_taken_tkeep),
      .taken_tlast(a_m_cell1_taken_tlast),
      .taken_tuser(a_m_cell1_taken_tuser)
  );

  kor_tb_port_counter #(
      .Bytes(8)
  ) u_counter_a_m_ctrl (
      .clk(clk),
      .tkeep(a_m_ctrl_tkeep),
      .tvalid(a_m_ctrl_tvalid),
      .tready(a_m_ctrl_tready),
      .byte_count(a_m_ctrl_bytes),
      .beat_count(a_m_ctrl_beats)
  );

  kor_tb_axis_checker #(
      .Bytes  (8),
      .Egress (1'b1),
      .TiedOff(CTRL_EN == 0)
  ) u_checker_a_m_ctrl (
      .clk(clk),
      .rst_n(rst_a_n),
      .tdata(a_m_ctrl_tdata),
      .tkeep(a_m_ctrl_tkeep),
      .tlast(a_m_ctrl_tlast),
      .tuser(a_m_ctrl_tuser),
      .tvalid(a_m_ctrl_tvalid),
      .tready(a_m_ctrl_tready),
      .violations(a_m_ctrl_violations)
  );

  kor_tb_beat_sampler #(
      .Bytes(8)
  ) u_sampler_a_m_ctrl (
      .clk(clk),
      .tdata(a_m_ctrl_tdata),
      .tkeep(a_m_ctrl_tkeep),
      .tlast(a_m_ctrl_tlast),
      .tuser(a_m_ctrl_tuser),
      .tvalid(a_m_ctrl_tvalid),
      .tready(a_m_ctrl_tready),
      .taken(a_m_ctrl_taken),
      .taken_tdata(a_m_ctrl_taken_tdata),
      .taken_tkeep(a_m_ctrl_taken_tkeep),
      .taken_tlast(a_m_ctrl_taken_tlast),
      .taken_tuser(a_m_ctrl_taken_tuser)
  );

  kor_plink_tb_reset_checker #(
      .PhyBits(TbPhyBits)
  ) u_reset_checker_a (
      .clk(clk),
      .rst_n(rst_a_n),
      .phy_tx_data(a_phy_tx_data),
      .pready(a_pready),
      .pslverr(a_pslverr),
      .irq(a_irq),
      .violations(a_reset_violations)
  );

  // Side B port counters, checkers and samplers
  kor_tb_port_counter #(
      .Bytes(64)
  ) u_counter_b_s_cell0 (
      .clk(clk),
      .tkeep(b_s_cell0_tkeep),
      .tvalid(b_s_cell0_tvalid),
      .tready(b_s_cell0_tready),
      .byte_count(b_s_cell0_bytes),
      .beat_count(b_s_cell0_beats)
  );

  kor_tb_axis_checker #(
      .Bytes  (64),
      .Egress (1'b0),
      .TiedOff(1'b0)
  ) u_checker_b_s_cell0 (
      .clk(clk),
      .rst_n(rst_b_n),
      .tdata(b_s_cell0_tdata),
      .tkeep(b_s_cell0_tkeep),
      .tlast(b_s_cell0_tlast),
      .tuser(1'b0),
      .tvalid(b_s_cell0_tvalid),
      .tready(b_s_cell0_tready),
      .violations(b_s_cell0_violations)
  );

  kor_tb_beat_sampler #(
      .Bytes(64)
  ) u_sampler_b_s_cell0 (
      .clk(clk),
      .tdata(b_s_cell0_tdata),
      .tkeep(b_s_cell0_tkeep),
      .tlast(b_s_cell0_tlast),
      .tuser(1'b0),
      .tvalid(b_s_cell0_tvalid),
      .tready(b_s_cell0_tready),
      .taken(b_s_cell0_taken),
      .taken_tdata(b_s_cell0_taken_tdata),
      .taken_tkeep(b_s_cell0_taken_tkeep),
      .taken_tlast(b_s_cell0_taken_tlast),
      .taken_tuser(b_s_cell0_taken_tuser)
  );

  kor_tb_port_counter #(
      .Bytes(64)
  ) u_counter_b_s_cell1 (
      .clk(clk),
      .tkeep(b_s_cell1_tkeep),
      .tvalid(b_s_cell1_tvalid),
      .tready(b_s_cell1_tready),
      .byte_count(b_s_cell1_bytes),
      .beat_count(b_s_cell1_beats)
  );

  kor_tb_axis_checker #(
      .Bytes  (64),
      .Egress (1'b0),
      .TiedOff(1'b0)
  ) u_checker_b_s_cell1 (
      .clk(clk),
      .rst_n(rst_b_n),
      .tdata(b_s_cell1_tdata),
      .tkeep(b_s_cell1_tkeep),
      .tlast(b_s_cell1_tlast),
      .tuser(1'b0),
      .tvalid(b_s_cell1_tvalid),
      .tready(b_s_cell1_tready),
      .violations(b_s_cell1_violations)
  );

  kor_tb_beat_sampler #(
      .Bytes(64)
  ) u_sampler_b_s_cell1 (
      .clk(clk),
      .tdata(b_s_cell1_tdata),
      .tkeep(b_s_cell1_tkeep),
      .tlast(b_s_cell1_tlast),
      .tuser(1'b0),
      .tvalid(b_s_cell1_tvalid),
      .tready(b_s_cell1_tready),
      .taken(b_s_cell1_taken),
      .taken_tdata(b_s_cell1_taken_tdata),
      .taken_tkeep(b_s_cell1_taken_tkeep),
      .taken_tlast(b_s_cell1_taken_tlast),
      .taken_tuser(b_s_cell1_taken_tuser)
  );

  kor_tb_port_counter #(
      .Bytes(8)
  ) u_counter_b_s_ctrl (
      .clk(clk),
      .tkeep(b_s_ctrl_tkeep),
      .tvalid(b_s_ctrl_tvalid),
      .tready(b_s_ctrl_tready),
      .byte_count(b_s_ctrl_bytes),
      .beat_count(b_s_ctrl_beats)
  );

  kor_tb_axis_checker #(
      .Bytes  (8),
      .Egress (1'b0),
      .TiedOff(CTRL_EN == 0)
  ) u_checker_b_s_ctrl (
      .clk(clk),
      .rst_n(rst_b_n),
      .tdata(b_s_ctrl_tdata),
      .tkeep(b_s_ctrl_tkeep),
      .tlast(b_s_ctrl_tlast),
      .tuser(1'b0),
      .tvalid(b_s_ctrl_tvalid),
      .tready(b_s_ctrl_tready),
      .violations(b_s_ctrl_violations)
  );

  kor_tb_beat_sampler #(
      .Bytes(8)
  ) u_sampler_b_s_ctrl (
      .clk(clk),
      .tdata(b_s_ctrl_tdata),
      .tkeep(b_s_ctrl_tkeep),
      .tlast(b_s_ctrl_tlast),
      .tuser(1'b0),
      .tvalid(b_s_ctrl_tvalid),
      .tready(b_s_ctrl_tready),
      .taken(b_s_ctrl_taken),
      .taken_tdata(b_s_ctrl_taken_tdata),
      .taken_tkeep(b_s_ctrl_taken_tkeep),
      .taken_tlast(b_s_ctrl_taken_tlast),
      .taken_tuser(b_s_ctrl_taken_tuser)
  );

  kor_tb_port_counter #(
      .Bytes(64)
  ) u_counter_b_m_cell0 (
      .clk(clk),
      .tkeep(b_m_cell0_tkeep),
      .tvalid(b_m_cell0_tvalid),
      .tready(b_m_cell0_tready),
      .byte_count(b_m_cell0_bytes),
      .beat_count(b_m_cell0_beats)
  );

  kor_tb_axis_checker #(
      .Bytes  (64),
      .Egress (1'b1),
      .TiedOff(1'b0)
  ) u_checker_b_m_cell0 (
      .clk(clk),
      .rst_n(rst_b_n),
      .tdata(b_m_cell0_tdata),
      .tkeep(b_m_cell0_tkeep),
      .tlast(b_m_cell0_tlast),
      .tuser(b_m_cell0_tuser),
      .tvalid(b_m_cell0_tvalid),
      .tready(b_m_cell0_tready),
      .violations(b_m_cell0_violations)
  );

  kor_tb_beat_sampler #(
      .Bytes(64)
  ) u_sampler_b_m_cell0 (
      .clk(clk),
      .tdata(b_m_cell0_tdata),
      .tkeep(b_m_cell0_tkeep),
      .tlast(b_m_cell0_tlast),
      .tuser(b_m_cell0_tuser),
      .tvalid(b_m_cell0_tvalid),
      .tready(b_m_cell0_tready),
      .taken(b_m_cell0_taken),
      .taken_tdata(b_m_cell0_taken_tdata),
      .taken_tkeep(b_m_cell0_taken_tkeep),
      .taken_tlast(b_m_cell0_taken_tlast),
      .taken_tuser(b_m_cell0_taken_tuser)
  );

  kor_tb_port_counter #(
      .Bytes(64)
  ) u_counter_b_m_cell1 (
      .clk(clk),
      .tkeep(b_m_cell1_tkeep),
      .tvalid(b_m_cell1_tvalid),
      .tready(b_m_cell1_tready),
      .byte_count(b_m_cell1_bytes),
      .beat_count(b_m_cell1_beats)
  );

  kor_tb_axis_checker #(
      .Bytes  (64),
      .Egress (1'b1),
      .TiedOff(1'b0)
  ) u_checker_b_m_cell1 (
      .clk(clk),
      .rst_n(rst_b_n),
      .tdata(b_m_cell1_tdata),
      .tkeep(b_m_cell1_tkeep),
      .tlast(b_m_cell1_tlast),
      .tuser(b_m_cell1_tuser),
      .tvalid(b_m_cell1_tvalid),
      .tready(b_m_cell1_tready),
      .violations(b_m_cell1_violations)
  );

  kor_tb_beat_sampler #(
      .Bytes(64)
  ) u_sampler_b_m_cell1 (
      .clk(clk),
      .tdata(b_m_cell1_tdata),
      .tkeep(b_m_cell1_tkeep),
      .tlast(b_m_cell1_tlast),
      .tuser(b_m_cell1_tuser),
      .tvalid(b_m_cell1_tvalid),
      .tready(b_m_cell1_tready),
      .taken(b_m_cell1_taken),
      .taken_tdata(b_m_cell1_taken_tdata),
      .taken_tkeep(b_m_cell1_taken_tkeep),
      .taken_tlast(b_m_cell1_taken_tlast),
      .taken_tuser(b_m_cell1_taken_tuser)
  );

  kor_tb_port_counter #(
      .Bytes(8)
  ) u_counter_b_m_ctrl (
      .clk(clk),
      .tkeep(b_m_ctrl_tkeep),
      .tvalid(b_m_ctrl_tvalid),
      .tready(b_m_ctrl_tready),
      .byte_count(b_m_ctrl_bytes),
      .beat_count(b_m_ctrl_beats)
  );

  kor_tb_axis_checker #(
      .Bytes  (8),
      .Egress (1'b1),
      .TiedOff(CTRL_EN == 0)
  ) u_checker_b_m_ctrl (
      .clk(clk),
      .rst_n(rst_b_n),
      .tdata(b_m_ctrl_tdata),
      .tkeep(b_m_ctrl_tkeep),
      .tlast(b_m_ctrl_tlast),
      .tuser(b_m_ctrl_tuser),
      .tvalid(b_m_ctrl_tvalid),
      .tready(b_m_ctrl_tready),
      .violations(b_m_ctrl_violations)
  );

  kor_tb_beat_sampler #(
      .Bytes(8)
  ) u_sampler_b_m_ctrl (
      .clk(clk),
      .tdata(b_m_ctrl_tdata),
      .tkeep(b_m_ctrl_tkeep),
      .tlast(b_m_ctrl_tlast),
      .tuser(b_m_ctrl_tuser),
      .tvalid(b_m_ctrl_tvalid),
      .tready(b_m_ctrl_tready),
      .taken(b_m_ctrl_taken),
      .taken_tdata(b_m_ctrl_taken_tdata),
      .taken_tkeep(b_m_ctrl_taken_tkeep),
      .taken_tlast(b_m_ctrl_taken_tlast),
      .taken_tuser(b_m_ctrl_taken_tuser)
  );

  kor_plink_tb_reset_checker #(
      .PhyBits(TbPhyBits)
  ) u_reset_checker_b (
      .clk(clk),
      .rst_n(rst_b_n),
      .phy_tx_data(b_phy_tx_data),
      .pready(b_pready),
      .pslverr(b_pslverr),
      .irq(b_irq),
      .violations(b_reset_violations)
  );

  assign protocol_violations = a_s_cell0_violations + a_s_cell1_violations + a_s_ctrl_violations + a_m_cell0_violations + a_m_cell1_violations + a_m_ctrl_violations + b_s_cell0_violations + b_s_cell1_violations + b_s_ctrl_violations + b_m_cell0_violations + b_m_cell1_violations + b_m_ctrl_violations + a_reset_violations + b_reset_violations;

endmodule
