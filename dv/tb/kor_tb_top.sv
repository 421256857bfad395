// Two adapters joined back to back through the channel model

module kor_tb_top #(
    parameter bit SPARE_EN = 1'b1,
    parameter bit CTRL_EN = 1'b1,
    parameter int unsigned CELL_BUF_SLOTS = 128,
    parameter int unsigned CTRL_BUF_SLOTS = 32,
    parameter int unsigned DESKEW_MAX = 8
);

  localparam int unsigned NumLanes = SPARE_EN ? 18 : 16;
  localparam int unsigned PhyBits = NumLanes * 40;

  logic clk;
  logic rst_a_n;
  logic rst_b_n;
  logic [63:0] cycle;
  logic [31:0] protocol_violations;

  // Adapter A pins
  logic [511:0] a_s_cell0_tdata;
  logic [63:0] a_s_cell0_tkeep;
  logic a_s_cell0_tlast;
  logic a_s_cell0_tvalid;
  logic a_s_cell0_tready;
  logic [511:0] a_m_cell0_tdata;
  logic [63:0] a_m_cell0_tkeep;
  logic a_m_cell0_tlast;
  logic a_m_cell0_tuser;
  logic a_m_cell0_tvalid;
  logic a_m_cell0_tready;
  logic [511:0] a_s_cell1_tdata;
  logic [63:0] a_s_cell1_tkeep;
  logic a_s_cell1_tlast;
  logic a_s_cell1_tvalid;
  logic a_s_cell1_tready;
  logic [511:0] a_m_cell1_tdata;
  logic [63:0] a_m_cell1_tkeep;
  logic a_m_cell1_tlast;
  logic a_m_cell1_tuser;
  logic a_m_cell1_tvalid;
  logic a_m_cell1_tready;
  logic [63:0] a_s_ctrl_tdata;
  logic [7:0] a_s_ctrl_tkeep;
  logic a_s_ctrl_tlast;
  logic a_s_ctrl_tvalid;
  logic a_s_ctrl_tready;
  logic [63:0] a_m_ctrl_tdata;
  logic [7:0] a_m_ctrl_tkeep;
  logic a_m_ctrl_tlast;
  logic a_m_ctrl_tuser;
  logic a_m_ctrl_tvalid;
  logic a_m_ctrl_tready;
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

  // Adapter B pins
  logic [511:0] b_s_cell0_tdata;
  logic [63:0] b_s_cell0_tkeep;
  logic b_s_cell0_tlast;
  logic b_s_cell0_tvalid;
  logic b_s_cell0_tready;
  logic [511:0] b_m_cell0_tdata;
  logic [63:0] b_m_cell0_tkeep;
  logic b_m_cell0_tlast;
  logic b_m_cell0_tuser;
  logic b_m_cell0_tvalid;
  logic b_m_cell0_tready;
  logic [511:0] b_s_cell1_tdata;
  logic [63:0] b_s_cell1_tkeep;
  logic b_s_cell1_tlast;
  logic b_s_cell1_tvalid;
  logic b_s_cell1_tready;
  logic [511:0] b_m_cell1_tdata;
  logic [63:0] b_m_cell1_tkeep;
  logic b_m_cell1_tlast;
  logic b_m_cell1_tuser;
  logic b_m_cell1_tvalid;
  logic b_m_cell1_tready;
  logic [63:0] b_s_ctrl_tdata;
  logic [7:0] b_s_ctrl_tkeep;
  logic b_s_ctrl_tlast;
  logic b_s_ctrl_tvalid;
  logic b_s_ctrl_tready;
  logic [63:0] b_m_ctrl_tdata;
  logic [7:0] b_m_ctrl_tkeep;
  logic b_m_ctrl_tlast;
  logic b_m_ctrl_tuser;
  logic b_m_ctrl_tvalid;
  logic b_m_ctrl_tready;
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

  // Channel A to B controls
  logic [7:0] ab_delay;
  logic [NumLanes*4-1:0] ab_skew;
  logic ab_reversed;
  logic [63:0] ab_seed;
  logic [NumLanes*32-1:0] ab_ber;
  logic [NumLanes-1:0] ab_burst_mask;
  logic [15:0] ab_burst_cycles;
  logic ab_burst_go;
  logic [NumLanes-1:0] ab_dead_mask;
  logic [NumLanes-1:0] ab_lock_loss;
  logic [NumLanes*32-1:0] ab_error_words;
  logic ab_burst_busy;
  logic ab_capture_go;
  logic [15:0] ab_capture_cycles;
  logic [15:0] ab_capture_count;
  logic [63:0] ab_capture_start;
  logic [63:0] ab_cycle;
  logic ab_latency_clear;
  logic [31:0] ab_latency_count;
  logic [31:0] ab_latency_max;
  logic [63:0] ab_latency_total;
  logic ab_patch_go;
  logic [63:0] ab_patch_start;
  logic [3:0] ab_patch_count;
  logic [8*PhyBits-1:0] ab_patch_data;

  // Channel B to A controls
  logic [7:0] ba_delay;
  logic [NumLanes*4-1:0] ba_skew;
  logic ba_reversed;
  logic [63:0] ba_seed;
  logic [NumLanes*32-1:0] ba_ber;
  logic [NumLanes-1:0] ba_burst_mask;
  logic [15:0] ba_burst_cycles;
  logic ba_burst_go;
  logic [NumLanes-1:0] ba_dead_mask;
  logic [NumLanes-1:0] ba_lock_loss;
  logic [NumLanes*32-1:0] ba_error_words;
  logic ba_burst_busy;
  logic ba_capture_go;
  logic [15:0] ba_capture_cycles;
  logic [15:0] ba_capture_count;
  logic [63:0] ba_capture_start;
  logic [63:0] ba_cycle;
  logic ba_latency_clear;
  logic [31:0] ba_latency_count;
  logic [31:0] ba_latency_max;
  logic [63:0] ba_latency_total;
  logic ba_patch_go;
  logic [63:0] ba_patch_start;
  logic [3:0] ba_patch_count;
  logic [8*PhyBits-1:0] ba_patch_data;

  // Counters and rule checkers
  logic [63:0] a_s_cell0_bytes;
  logic [63:0] a_s_cell0_beats;
  logic [31:0] a_s_cell0_violations;
  logic [63:0] a_m_cell0_bytes;
  logic [63:0] a_m_cell0_beats;
  logic [31:0] a_m_cell0_violations;
  logic [63:0] a_s_cell1_bytes;
  logic [63:0] a_s_cell1_beats;
  logic [31:0] a_s_cell1_violations;
  logic [63:0] a_m_cell1_bytes;
  logic [63:0] a_m_cell1_beats;
  logic [31:0] a_m_cell1_violations;
  logic [63:0] a_s_ctrl_bytes;
  logic [63:0] a_s_ctrl_beats;
  logic [31:0] a_s_ctrl_violations;
  logic [63:0] a_m_ctrl_bytes;
  logic [63:0] a_m_ctrl_beats;
  logic [31:0] a_m_ctrl_violations;
  logic [63:0] b_s_cell0_bytes;
  logic [63:0] b_s_cell0_beats;
  logic [31:0] b_s_cell0_violations;
  logic [63:0] b_m_cell0_bytes;
  logic [63:0] b_m_cell0_beats;
  logic [31:0] b_m_cell0_violations;
  logic [63:0] b_s_cell1_bytes;
  logic [63:0] b_s_cell1_beats;
  logic [31:0] b_s_cell1_violations;
  logic [63:0] b_m_cell1_bytes;
  logic [63:0] b_m_cell1_beats;
  logic [31:0] b_m_cell1_violations;
  logic [63:0] b_s_ctrl_bytes;
  logic [63:0] b_s_ctrl_beats;
  logic [31:0] b_s_ctrl_violations;
  logic [63:0] b_m_ctrl_bytes;
  logic [63:0] b_m_ctrl_beats;
  logic [31:0] b_m_ctrl_violations;

  // Handshakes registered for the cocotb drivers
  logic a_s_cell0_taken;
  logic [511:0] a_s_cell0_taken_tdata;
  logic [63:0] a_s_cell0_taken_tkeep;
  logic a_s_cell0_taken_tlast;
  logic a_s_cell0_taken_tuser;
  logic a_m_cell0_taken;
  logic [511:0] a_m_cell0_taken_tdata;
  logic [63:0] a_m_cell0_taken_tkeep;
  logic a_m_cell0_taken_tlast;
  logic a_m_cell0_taken_tuser;
  logic a_s_cell1_taken;
  logic [511:0] a_s_cell1_taken_tdata;
  logic [63:0] a_s_cell1_taken_tkeep;
  logic a_s_cell1_taken_tlast;
  logic a_s_cell1_taken_tuser;
  logic a_m_cell1_taken;
  logic [511:0] a_m_cell1_taken_tdata;
  logic [63:0] a_m_cell1_taken_tkeep;
  logic a_m_cell1_taken_tlast;
  logic a_m_cell1_taken_tuser;
  logic a_s_ctrl_taken;
  logic [63:0] a_s_ctrl_taken_tdata;
  logic [7:0] a_s_ctrl_taken_tkeep;
  logic a_s_ctrl_taken_tlast;
  logic a_s_ctrl_taken_tuser;
  logic a_m_ctrl_taken;
  logic [63:0] a_m_ctrl_taken_tdata;
  logic [7:0] a_m_ctrl_taken_tkeep;
  logic a_m_ctrl_taken_tlast;
  logic a_m_ctrl_taken_tuser;
  logic b_s_cell0_taken;
  logic [511:0] b_s_cell0_taken_tdata;
  logic [63:0] b_s_cell0_taken_tkeep;
  logic b_s_cell0_taken_tlast;
  logic b_s_cell0_taken_tuser;
  logic b_m_cell0_taken;
  logic [511:0] b_m_cell0_taken_tdata;
  logic [63:0] b_m_cell0_taken_tkeep;
  logic b_m_cell0_taken_tlast;
  logic b_m_cell0_taken_tuser;
  logic b_s_cell1_taken;
  logic [511:0] b_s_cell1_taken_tdata;
  logic [63:0] b_s_cell1_taken_tkeep;
  logic b_s_cell1_taken_tlast;
  logic b_s_cell1_taken_tuser;
  logic b_m_cell1_taken;
  logic [511:0] b_m_cell1_taken_tdata;
  logic [63:0] b_m_cell1_taken_tkeep;
  logic b_m_cell1_taken_tlast;
  logic b_m_cell1_taken_tuser;
  logic b_s_ctrl_taken;
  logic [63:0] b_s_ctrl_taken_tdata;
  logic [7:0] b_s_ctrl_taken_tkeep;
  logic b_s_ctrl_taken_tlast;
  logic b_s_ctrl_taken_tuser;
  logic b_m_ctrl_taken;
  logic [63:0] b_m_ctrl_taken_tdata;
  logic [7:0] b_m_ctrl_taken_tkeep;
  logic b_m_ctrl_taken_tlast;
  logic b_m_ctrl_taken_tuser;

  // Clock and defaults
  initial begin
    int unsigned channel_delay;
    clk = 1'b0;
    rst_a_n = 1'b0;
    rst_b_n = 1'b0;
    if (!$value$plusargs("CHANNEL_DELAY=%d", channel_delay)) channel_delay = 16;
    ab_delay = 8'(channel_delay);
    ab_skew = '0;
    ab_reversed = '0;
    ab_ber = '0;
    ab_burst_mask = '0;
    ab_burst_cycles = '0;
    ab_burst_go = '0;
    ab_dead_mask = '0;
    ab_lock_loss = '0;
    ab_capture_go = '0;
    ab_capture_cycles = '0;
    ab_latency_clear = '0;
    ab_patch_go = '0;
    ab_patch_start = '0;
    ab_patch_count = '0;
    ab_patch_data = '0;
    ab_seed = 64'h1234_5678_9ABC_DEF0;
    ba_delay = 8'(channel_delay);
    ba_skew = '0;
    ba_reversed = '0;
    ba_ber = '0;
    ba_burst_mask = '0;
    ba_burst_cycles = '0;
    ba_burst_go = '0;
    ba_dead_mask = '0;
    ba_lock_loss = '0;
    ba_capture_go = '0;
    ba_capture_cycles = '0;
    ba_latency_clear = '0;
    ba_patch_go = '0;
    ba_patch_start = '0;
    ba_patch_count = '0;
    ba_patch_data = '0;
    ba_seed = 64'h0FED_CBA9_8765_4321;
    a_s_cell0_tvalid = 1'b0;
    a_s_cell0_tdata = '0;
    a_s_cell0_tkeep = '0;
    a_s_cell0_tlast = 1'b0;
    a_m_cell0_tready = 1'b0;
    a_s_cell1_tvalid = 1'b0;
    a_s_cell1_tdata = '0;
    a_s_cell1_tkeep = '0;
    a_s_cell1_tlast = 1'b0;
    a_m_cell1_tready = 1'b0;
    a_s_ctrl_tvalid = 1'b0;
    a_s_ctrl_tdata = '0;
    a_s_ctrl_tkeep = '0;
    a_s_ctrl_tlast = 1'b0;
    a_m_ctrl_tready = 1'b0;
    a_psel = 1'b0;
    a_penable = 1'b0;
    a_pwrite = 1'b0;
    a_paddr = '0;
    a_pwdata = '0;
    b_s_cell0_tvalid = 1'b0;
    b_s_cell0_tdata = '0;
    b_s_cell0_tkeep = '0;
    b_s_cell0_tlast = 1'b0;
    b_m_cell0_tready = 1'b0;
    b_s_cell1_tvalid = 1'b0;
    b_s_cell1_tdata = '0;
    b_s_cell1_tkeep = '0;
    b_s_cell1_tlast = 1'b0;
    b_m_cell1_tready = 1'b0;
    b_s_ctrl_tvalid = 1'b0;
    b_s_ctrl_tdata = '0;
    b_s_ctrl_tkeep = '0;
    b_s_ctrl_tlast = 1'b0;
    b_m_ctrl_tready = 1'b0;
    b_psel = 1'b0;
    b_penable = 1'b0;
    b_pwrite = 1'b0;
    b_paddr = '0;
    b_pwdata = '0;
  end

  always #1.25 clk = ~clk;

  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 1;

  // Adapter A
  // With KOR_NETLIST_A defined, A is the synthesized netlist of the default build, renamed
  // to kor_d2d_adapter_netlist so that it can sit beside the RTL of B. The bound checkers
  // name RTL modules, so they reach B alone.
`ifdef KOR_NETLIST_A
  kor_d2d_adapter_netlist u_adapter_a (
`else
  kor_d2d_adapter #(
      .SPARE_EN(SPARE_EN),
      .CTRL_EN(CTRL_EN),
      .CELL_BUF_SLOTS(CELL_BUF_SLOTS),
      .CTRL_BUF_SLOTS(CTRL_BUF_SLOTS),
      .DESKEW_MAX(DESKEW_MAX)
  ) u_adapter_a (
`endif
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

  // Adapter B
  kor_d2d_adapter #(
      .SPARE_EN(SPARE_EN),
      .CTRL_EN(CTRL_EN),
      .CELL_BUF_SLOTS(CELL_BUF_SLOTS),
      .CTRL_BUF_SLOTS(CTRL_BUF_SLOTS),
      .DESKEW_MAX(DESKEW_MAX)
  ) u_adapter_b (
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
  kor_tb_channel #(
      .NumLanes(NumLanes)
  ) u_channel_ab (
      .clk(clk),
      .tx_data(a_phy_tx_data),
      .rx_data(b_phy_rx_data),
      .rx_lock(b_phy_rx_lock),
      .delay(ab_delay),
      .skew(ab_skew),
      .reversed(ab_reversed),
      .seed(ab_seed),
      .ber(ab_ber),
      .burst_mask(ab_burst_mask),
      .burst_cycles(ab_burst_cycles),
      .burst_go(ab_burst_go),
      .dead_mask(ab_dead_mask),
      .lock_loss(ab_lock_loss),
      .error_words(ab_error_words),
      .burst_busy(ab_burst_busy),
      .capture_go(ab_capture_go),
      .capture_cycles(ab_capture_cycles),
      .capture_count(ab_capture_count),
      .capture_start(ab_capture_start),
      .cycle(ab_cycle),
      .patch_go(ab_patch_go),
      .patch_start(ab_patch_start),
      .patch_count(ab_patch_count),
      .patch_data(ab_patch_data)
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
  kor_tb_channel #(
      .NumLanes(NumLanes)
  ) u_channel_ba (
      .clk(clk),
      .tx_data(b_phy_tx_data),
      .rx_data(a_phy_rx_data),
      .rx_lock(a_phy_rx_lock),
      .delay(ba_delay),
      .skew(ba_skew),
      .reversed(ba_reversed),
      .seed(ba_seed),
      .ber(ba_ber),
      .burst_mask(ba_burst_mask),
      .burst_cycles(ba_burst_cycles),
      .burst_go(ba_burst_go),
      .dead_mask(ba_dead_mask),
      .lock_loss(ba_lock_loss),
      .error_words(ba_error_words),
      .burst_busy(ba_burst_busy),
      .capture_go(ba_capture_go),
      .capture_cycles(ba_capture_cycles),
      .capture_count(ba_capture_count),
      .capture_start(ba_capture_start),
      .cycle(ba_cycle),
      .patch_go(ba_patch_go),
      .patch_start(ba_patch_start),
      .patch_count(ba_patch_count),
      .patch_data(ba_patch_data)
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

  // Credit loops across the link, one per class and direction. They read both adapters'
  // internals, so a netlist A leaves them out.
`ifndef KOR_NETLIST_A
  for (genvar c = 0; c < 2; c++) begin : g_cell_credit
    kor_tb_credit_checker #(
        .Pool(CELL_BUF_SLOTS)
    ) u_credit_ab (
        .clk(clk),
        .sender_rst_n(rst_a_n),
        .sender_flush(u_adapter_a.link_if.flush),
        .take(u_adapter_a.u_class_arb.pop[c]),
        .available(u_adapter_a.u_class_arb.available[c]),
        .receiver_rst_n(rst_b_n),
        .receiver_flush(u_adapter_b.link_if.flush),
        .accept(u_adapter_b.u_rx_class_buf.g_cell[c].u_store.accept),
        .occupancy(kor_pkg::credit_t'(u_adapter_b.u_rx_class_buf.g_cell[c].u_store.occupancy))
    );

    kor_tb_credit_checker #(
        .Pool(CELL_BUF_SLOTS)
    ) u_credit_ba (
        .clk(clk),
        .sender_rst_n(rst_b_n),
        .sender_flush(u_adapter_b.link_if.flush),
        .take(u_adapter_b.u_class_arb.pop[c]),
        .available(u_adapter_b.u_class_arb.available[c]),
        .receiver_rst_n(rst_a_n),
        .receiver_flush(u_adapter_a.link_if.flush),
        .accept(u_adapter_a.u_rx_class_buf.g_cell[c].u_store.accept),
        .occupancy(kor_pkg::credit_t'(u_adapter_a.u_rx_class_buf.g_cell[c].u_store.occupancy))
    );
  end

  if (CTRL_EN) begin : g_ctrl_credit
    kor_tb_credit_checker #(
        .Pool(CTRL_BUF_SLOTS)
    ) u_credit_ab (
        .clk(clk),
        .sender_rst_n(rst_a_n),
        .sender_flush(u_adapter_a.link_if.flush),
        .take(u_adapter_a.u_class_arb.pop[2]),
        .available(u_adapter_a.u_class_arb.available[2]),
        .receiver_rst_n(rst_b_n),
        .receiver_flush(u_adapter_b.link_if.flush),
        .accept(u_adapter_b.u_rx_class_buf.g_ctrl.u_store.accept),
        .occupancy(kor_pkg::credit_t'(u_adapter_b.u_rx_class_buf.g_ctrl.u_store.occupancy))
    );

    kor_tb_credit_checker #(
        .Pool(CTRL_BUF_SLOTS)
    ) u_credit_ba (
        .clk(clk),
        .sender_rst_n(rst_b_n),
        .sender_flush(u_adapter_b.link_if.flush),
        .take(u_adapter_b.u_class_arb.pop[2]),
        .available(u_adapter_b.u_class_arb.available[2]),
        .receiver_rst_n(rst_a_n),
        .receiver_flush(u_adapter_a.link_if.flush),
        .accept(u_adapter_a.u_rx_class_buf.g_ctrl.u_store.accept),
        .occupancy(kor_pkg::credit_t'(u_adapter_a.u_rx_class_buf.g_ctrl.u_store.occupancy))
    );
  end
`endif

  // Adapter A port counters and checkers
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

  // Adapter B port counters and checkers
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

  // Beat samplers of every stream port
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
  // Cover points of the pins
  kor_tb_cover u_cover (
      .clk(clk),
      .a_paddr(a_paddr),
      .a_psel(a_psel),
      .a_penable(a_penable),
      .a_pwrite(a_pwrite),
      .a_pready(a_pready),
      .b_paddr(b_paddr),
      .b_psel(b_psel),
      .b_penable(b_penable),
      .b_pwrite(b_pwrite),
      .b_pready(b_pready),
      .a_closing({
        a_m_ctrl_tvalid && a_m_ctrl_tready && a_m_ctrl_tlast && a_m_ctrl_tuser,
        a_m_cell1_tvalid && a_m_cell1_tready && a_m_cell1_tlast && a_m_cell1_tuser,
        a_m_cell0_tvalid && a_m_cell0_tready && a_m_cell0_tlast && a_m_cell0_tuser
      }),
      .b_closing({
        b_m_ctrl_tvalid && b_m_ctrl_tready && b_m_ctrl_tlast && b_m_ctrl_tuser,
        b_m_cell1_tvalid && b_m_cell1_tready && b_m_cell1_tlast && b_m_cell1_tuser,
        b_m_cell0_tvalid && b_m_cell0_tready && b_m_cell0_tlast && b_m_cell0_tuser
      })
  );

  assign protocol_violations = a_s_cell0_violations + a_m_cell0_violations + a_s_cell1_violations + a_m_cell1_violations + a_s_ctrl_violations + a_m_ctrl_violations + b_s_cell0_violations + b_m_cell0_violations + b_s_cell1_violations + b_m_cell1_violations + b_s_ctrl_violations + b_m_ctrl_violations;

endmodule
