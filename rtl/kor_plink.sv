// Korea-D2D package link, top level.
// The adapter's class arbiter packs the three client streams into slots, the retry TX turns
// them into sequenced flits and the flit TX adds the header, CRC-64 and RS check symbols before
// the link controller puts them on four SerDes lanes. Received lanes are deskewed, corrected by
// the FEC decoder and checked by the flit RX, and the retry RX places every new slot by its
// class index into the RX class buffers, asking the far end for each flit it finds missing.

module kor_plink
  import kor_pkg::*;
  import kor_plink_pkg::*;
#(
    parameter bit CTRL_EN = 1'b1,
    parameter int unsigned RX_CELL_SLOTS = 512,
    parameter int unsigned RX_CTRL_SLOTS = 128,
    parameter int unsigned DESKEW_MAX = 8,
    localparam int unsigned NUM_LANES = PlLanes,
    localparam int unsigned CellDataWidth = CellBytes * 8,
    localparam int unsigned CtrlDataWidth = CtrlBytes * 8,
    localparam int unsigned PhyWidth = NUM_LANES * PlLaneWidth
) (
    input logic clk,
    input logic rst_n,

    // Cell ports in
    input  logic [CellDataWidth-1:0] s_cell0_tdata,
    input  logic [    CellBytes-1:0] s_cell0_tkeep,
    input  logic                     s_cell0_tlast,
    input  logic                     s_cell0_tvalid,
    output logic                     s_cell0_tready,
    input  logic [CellDataWidth-1:0] s_cell1_tdata,
    input  logic [    CellBytes-1:0] s_cell1_tkeep,
    input  logic                     s_cell1_tlast,
    input  logic                     s_cell1_tvalid,
    output logic                     s_cell1_tready,

    // Control port in
    input  logic [CtrlDataWidth-1:0] s_ctrl_tdata,
    input  logic [    CtrlBytes-1:0] s_ctrl_tkeep,
    input  logic                     s_ctrl_tlast,
    input  logic                     s_ctrl_tvalid,
    output logic                     s_ctrl_tready,

    // Cell ports out
    output logic [CellDataWidth-1:0] m_cell0_tdata,
    output logic [    CellBytes-1:0] m_cell0_tkeep,
    output logic                     m_cell0_tlast,
    output logic                     m_cell0_tuser,
    output logic                     m_cell0_tvalid,
    input  logic                     m_cell0_tready,
    output logic [CellDataWidth-1:0] m_cell1_tdata,
    output logic [    CellBytes-1:0] m_cell1_tkeep,
    output logic                     m_cell1_tlast,
    output logic                     m_cell1_tuser,
    output logic                     m_cell1_tvalid,
    input  logic                     m_cell1_tready,

    // Control port out
    output logic [CtrlDataWidth-1:0] m_ctrl_tdata,
    output logic [    CtrlBytes-1:0] m_ctrl_tkeep,
    output logic                     m_ctrl_tlast,
    output logic                     m_ctrl_tuser,
    output logic                     m_ctrl_tvalid,
    input  logic                     m_ctrl_tready,

    // PHY
    output logic [ PhyWidth-1:0] phy_tx_data,
    input  logic [ PhyWidth-1:0] phy_rx_data,
    input  logic [NUM_LANES-1:0] phy_rx_lock,

    // APB3
    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq
);

  // Client ports
  kor_axis_if #(.Bytes(CellBytes)) s_cell0 ();
  kor_axis_if #(.Bytes(CellBytes)) s_cell1 ();
  kor_axis_if #(.Bytes(CtrlBytes)) s_ctrl ();
  kor_axis_if #(.Bytes(CellBytes)) m_cell0 ();
  kor_axis_if #(.Bytes(CellBytes)) m_cell1 ();
  kor_axis_if #(.Bytes(CtrlBytes)) m_ctrl ();

  assign s_cell0.tdata  = s_cell0_tdata;
  assign s_cell0.tkeep  = s_cell0_tkeep;
  assign s_cell0.tlast  = s_cell0_tlast;
  assign s_cell0.tuser  = 1'b0;
  assign s_cell0.tvalid = s_cell0_tvalid;
  assign s_cell0_tready = s_cell0.tready;

  assign s_cell1.tdata  = s_cell1_tdata;
  assign s_cell1.tkeep  = s_cell1_tkeep;
  assign s_cell1.tlast  = s_cell1_tlast;
  assign s_cell1.tuser  = 1'b0;
  assign s_cell1.tvalid = s_cell1_tvalid;
  assign s_cell1_tready = s_cell1.tready;

  assign s_ctrl.tdata   = s_ctrl_tdata;
  assign s_ctrl.tkeep   = s_ctrl_tkeep;
  assign s_ctrl.tlast   = s_ctrl_tlast;
  assign s_ctrl.tuser   = 1'b0;
  assign s_ctrl.tvalid  = s_ctrl_tvalid;
  assign s_ctrl_tready  = s_ctrl.tready;

  assign m_cell0_tdata  = m_cell0.tdata;
  assign m_cell0_tkeep  = m_cell0.tkeep;
  assign m_cell0_tlast  = m_cell0.tlast;
  assign m_cell0_tuser  = m_cell0.tuser;
  assign m_cell0_tvalid = m_cell0.tvalid;
  assign m_cell0.tready = m_cell0_tready;

  assign m_cell1_tdata  = m_cell1.tdata;
  assign m_cell1_tkeep  = m_cell1.tkeep;
  assign m_cell1_tlast  = m_cell1.tlast;
  assign m_cell1_tuser  = m_cell1.tuser;
  assign m_cell1_tvalid = m_cell1.tvalid;
  assign m_cell1.tready = m_cell1_tready;

  assign m_ctrl_tdata   = m_ctrl.tdata;
  assign m_ctrl_tkeep   = m_ctrl.tkeep;
  assign m_ctrl_tlast   = m_ctrl.tlast;
  assign m_ctrl_tuser   = m_ctrl.tuser;
  assign m_ctrl_tvalid  = m_ctrl.tvalid;
  assign m_ctrl.tready  = m_ctrl_tready;

  // Unit interfaces
  kor_slot_if slot ();
  kor_credit_if credit ();
  kor_plink_txflit_if txflit ();
  kor_plink_hdr_if hdr ();
  kor_plink_beat_if tx_beat ();
  kor_plink_beat_if rx_beat ();
  kor_plink_rxflit_if rxflit ();
  kor_plink_fec_stat_if fec_stat ();
  kor_plink_rxhdr_if rxhdr ();
  kor_plink_place_if place ();
  kor_plink_train_if train ();
  kor_plink_link_if link ();
  kor_plink_reg_if regs ();

  // The adapter's class arbiter sees its own link and register interfaces, of which only the
  // link state, the flush, the weights and the bucket are used here
  kor_link_if arb_link ();
  kor_reg_if arb_regs ();

  assign arb_link.link_ready = link.link_ready;
  assign arb_link.flush = link.flush;
  assign link.credit_protocol_error = arb_link.credit_protocol_error;
  assign regs.credit_error = arb_link.credit_protocol_error;

  always_comb begin
    arb_regs.cfg = '0;
    arb_regs.cfg.weight0 = regs.weight0;
    arb_regs.cfg.weight1 = regs.weight1;
    arb_regs.cfg.bucket_rate = regs.bucket_rate;
    arb_regs.cfg.bucket_depth = regs.bucket_depth;
  end

  // Transmit path
  kor_class_arb #(
      .CtrlEn      (CTRL_EN),
      .CellBufSlots(RX_CELL_SLOTS),
      .CtrlBufSlots(RX_CTRL_SLOTS)
  ) u_class_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_cell0(s_cell0),
      .s_cell1(s_cell1),
      .s_ctrl (s_ctrl),
      .slot   (slot),
      .credit (credit),
      .link   (arb_link),
      .regs   (arb_regs)
  );

  kor_plink_retry_tx u_retry_tx (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot),
      .flit (txflit),
      .hdr  (hdr),
      .rxhdr(rxhdr),
      .link (link),
      .regs (regs)
  );

  kor_plink_flit_tx u_flit_tx (
      .clk   (clk),
      .rst_n (rst_n),
      .flit  (txflit),
      .hdr   (hdr),
      .credit(credit),
      .link  (link),
      .beat  (tx_beat)
  );

  // Lanes, training and link state
  kor_plink_link_ctrl #(
      .DeskewMax(DESKEW_MAX)
  ) u_link_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat       (tx_beat),
      .phy_tx_data(phy_tx_data),
      .train      (train),
      .link       (link),
      .regs       (regs)
  );

  kor_plink_deskew #(
      .DeskewMax(DESKEW_MAX)
  ) u_deskew (
      .clk        (clk),
      .rst_n      (rst_n),
      .phy_rx_data(phy_rx_data),
      .phy_rx_lock(phy_rx_lock),
      .train      (train),
      .beat       (rx_beat)
  );

  // Receive path
  kor_plink_fec_dec u_fec_dec (
      .clk  (clk),
      .rst_n(rst_n),
      .beat (rx_beat),
      .flit (rxflit),
      .stat (fec_stat),
      .link (link)
  );

  kor_plink_flit_rx u_flit_rx (
      .clk   (clk),
      .rst_n (rst_n),
      .flit  (rxflit),
      .rxhdr (rxhdr),
      .credit(credit),
      .link  (link),
      .regs  (regs)
  );

  kor_plink_retry_rx u_retry_rx (
      .clk  (clk),
      .rst_n(rst_n),
      .rxhdr(rxhdr),
      .hdr  (hdr),
      .place(place),
      .link (link),
      .regs (regs)
  );

  kor_plink_rx_buf #(
      .CtrlEn   (CTRL_EN),
      .CellSlots(RX_CELL_SLOTS),
      .CtrlSlots(RX_CTRL_SLOTS)
  ) u_rx_buf (
      .clk    (clk),
      .rst_n  (rst_n),
      .place  (place),
      .m_cell0(m_cell0),
      .m_cell1(m_cell1),
      .m_ctrl (m_ctrl),
      .credit (credit),
      .link   (link),
      .regs   (regs)
  );

  // Registers
  kor_plink_apb_regs u_apb_regs (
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
      .regs   (regs),
      .stat   (fec_stat)
  );

endmodule
