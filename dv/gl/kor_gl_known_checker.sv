// Every control output of adapter A known in every cycle after reset

module kor_gl_known_checker #(
    parameter int unsigned PhyBits = 720
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_cell0_tready,
    input logic               s_cell1_tready,
    input logic               s_ctrl_tready,
    input logic               m_cell0_tvalid,
    input logic               m_cell0_tlast,
    input logic               m_cell0_tuser,
    input logic               m_cell1_tvalid,
    input logic               m_cell1_tlast,
    input logic               m_cell1_tuser,
    input logic               m_ctrl_tvalid,
    input logic               m_ctrl_tlast,
    input logic               m_ctrl_tuser,
    input logic               pready,
    input logic               pslverr,
    input logic               irq,
    input logic [PhyBits-1:0] phy_tx_data
);

  localparam int unsigned LaneBits = 40;
  localparam int unsigned NumLanes = PhyBits / LaneBits;

  logic [2:0] readies;
  logic [2:0] cell0_flags;
  logic [2:0] cell1_flags;
  logic [2:0] ctrl_flags;
  logic [2:0] apb_flags;
  int unsigned cycles_checked;
  int unsigned unknown_cycles;
  logic unknown_at_start;

  assign readies = {s_ctrl_tready, s_cell1_tready, s_cell0_tready};
  assign cell0_flags = {m_cell0_tuser, m_cell0_tlast, m_cell0_tvalid};
  assign cell1_flags = {m_cell1_tuser, m_cell1_tlast, m_cell1_tvalid};
  assign ctrl_flags = {m_ctrl_tuser, m_ctrl_tlast, m_ctrl_tvalid};
  assign apb_flags = {irq, pslverr, pready};

  function automatic logic [NumLanes-1:0] unknown_lanes(input logic [PhyBits-1:0] data);
    for (int lane = 0; lane < NumLanes; lane++) begin
      unknown_lanes[lane] = $isunknown(data[lane*LaneBits+:LaneBits]);
    end
  endfunction

  // Start state
  // The outputs are sampled before the first clock edge to show that the netlist starts from
  // unknown values and not from a drawn start state.
  initial begin
    cycles_checked = 0;
    unknown_cycles = 0;
    #1;
    unknown_at_start = $isunknown({readies, cell0_flags, cell1_flags, ctrl_flags, phy_tx_data});
  end

  // Cycle count
  // The testbench moves rst_n on the falling edge, so it is steady at the rising edge.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      cycles_checked <= cycles_checked + 1;
      if ($isunknown(
              $sampled({readies, cell0_flags, cell1_flags, ctrl_flags, apb_flags, phy_tx_data})
          )) begin
        unknown_cycles <= unknown_cycles + 1;
      end
    end
  end

  // Checks
  ready_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(readies))
  else $error("s_ctrl, s_cell1, s_cell0 tready %b", $sampled(readies));

  cell0_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(cell0_flags))
  else $error("m_cell0 tuser, tlast, tvalid %b", $sampled(cell0_flags));

  cell1_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(cell1_flags))
  else $error("m_cell1 tuser, tlast, tvalid %b", $sampled(cell1_flags));

  ctrl_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(ctrl_flags))
  else $error("m_ctrl tuser, tlast, tvalid %b", $sampled(ctrl_flags));

  apb_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(apb_flags))
  else $error("irq, pslverr, pready %b", $sampled(apb_flags));

  phy_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(phy_tx_data))
  else $error("phy_tx_data unknown on lanes %b", unknown_lanes($sampled(phy_tx_data)));

  final begin
    $display("known outputs of adapter A: %0d cycles checked after reset, %0d with an unknown",
             cycles_checked, unknown_cycles);
  end

endmodule

bind kor_tb_top kor_gl_known_checker #(
    .PhyBits(PhyBits)
) u_known_checker_a (
    .clk           (clk),
    .rst_n         (rst_a_n),
    .s_cell0_tready(a_s_cell0_tready),
    .s_cell1_tready(a_s_cell1_tready),
    .s_ctrl_tready (a_s_ctrl_tready),
    .m_cell0_tvalid(a_m_cell0_tvalid),
    .m_cell0_tlast (a_m_cell0_tlast),
    .m_cell0_tuser (a_m_cell0_tuser),
    .m_cell1_tvalid(a_m_cell1_tvalid),
    .m_cell1_tlast (a_m_cell1_tlast),
    .m_cell1_tuser (a_m_cell1_tuser),
    .m_ctrl_tvalid (a_m_ctrl_tvalid),
    .m_ctrl_tlast  (a_m_ctrl_tlast),
    .m_ctrl_tuser  (a_m_ctrl_tuser),
    .pready        (a_pready),
    .pslverr       (a_pslverr),
    .irq           (a_irq),
    .phy_tx_data   (a_phy_tx_data)
);
