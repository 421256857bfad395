// RX class buffers of the package link. Each placed slot goes to the buffer of its class at the
// entry its index names, and each class reads its own buffer in index order into the adapter's
// realigner for its port, so a lost flit holds back only the classes that had slots in it. The
// cumulative return counts go to the flit TX, and a slot that finds its entry full is reported
// as a protocol error.

module kor_plink_rx_buf
  import kor_pkg::*;
  import kor_plink_pkg::*;
#(
    parameter bit CtrlEn = 1'b1,
    parameter int unsigned CellSlots = 512,
    parameter int unsigned CtrlSlots = 128
) (
    input logic                    clk,
    input logic                    rst_n,
          kor_plink_place_if.rxbuf place,
          kor_axis_if.source       m_cell0,
          kor_axis_if.source       m_cell1,
          kor_axis_if.source       m_ctrl,
          kor_credit_if.rxbuf      credit,
          kor_plink_link_if.rxbuf  link,
          kor_plink_reg_if.rxbuf   regs
);

  // Class of the slot placed
  logic [1:0] place_class;
  logic [NumClasses-1:0] class_place;
  logic [NumClasses-1:0] store_error;
  logic class_error;

  assign place_class = place.desc.slot.cls;

  for (genvar c = 0; c < NumClasses; c++) begin : g_class_place
    assign class_place[c] = place.valid && place.desc.slot.valid && place_class == 2'(c);
  end

  // No credit is ever returned for a class without a buffer, so such a slot breaks the protocol
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_error <= 1'b0;
    end else begin
      class_error <= (place.valid && place.desc.slot.valid && place_class > 2'(ClassCtrl)) ||
          (!CtrlEn && class_place[ClassCtrl]);
    end
  end

  assign link.place_protocol_error = class_error || |store_error;
  assign regs.place_error = link.place_protocol_error;

  // Cell classes
  for (genvar c = 0; c < 2; c++) begin : g_cell
    logic fetch_ready;
    logic fetch_valid;
    logic [SlotWidth-1:0] fetch_data;
    logic [5:0] fetch_count_m1;
    logic fetch_has_end;
    logic [5:0] fetch_end_pos;
    logic fetch_cut;
    logic late_cut;
    logic [SlotWidth-1:0] m_tdata;
    logic [CellBytes-1:0] m_tkeep;
    logic m_tlast;
    logic m_tuser;
    logic m_tvalid;
    logic m_tready;
    // The package link counts no egress bytes
    /* verilator lint_off UNUSEDSIGNAL */
    byte_count_t delivered;
    /* verilator lint_on UNUSEDSIGNAL */

    kor_plink_rx_store #(
        .Depth(CellSlots)
    ) u_store (
        .clk           (clk),
        .rst_n         (rst_n),
        .flush         (link.flush),
        .place         (class_place[c]),
        .place_index   (place.desc.index),
        .place_data    (place.data),
        .place_count_m1(place.desc.slot.count_m1),
        .place_has_end (place.desc.slot.has_end),
        .place_end_pos (place.desc.slot.end_pos),
        .place_error   (store_error[c]),
        .fetch_ready   (fetch_ready),
        .fetch_valid   (fetch_valid),
        .fetch_data    (fetch_data),
        .fetch_count_m1(fetch_count_m1),
        .fetch_has_end (fetch_has_end),
        .fetch_end_pos (fetch_end_pos),
        .fetch_cut     (fetch_cut),
        .late_cut      (late_cut),
        .return_count  (credit.return_count[c])
    );

    kor_cell_unpack u_unpack (
        .clk           (clk),
        .rst_n         (rst_n),
        .fetch_valid   (fetch_valid),
        .fetch_data    (fetch_data),
        .fetch_count_m1(fetch_count_m1),
        .fetch_has_end (fetch_has_end),
        .fetch_end_pos (fetch_end_pos),
        .fetch_cut     (fetch_cut),
        .late_cut      (late_cut),
        .fetch_ready   (fetch_ready),
        .m_tdata       (m_tdata),
        .m_tkeep       (m_tkeep),
        .m_tlast       (m_tlast),
        .m_tuser       (m_tuser),
        .m_tvalid      (m_tvalid),
        .m_tready      (m_tready),
        .delivered     (delivered)
    );
  end

  assign m_cell0.tdata = g_cell[0].m_tdata;
  assign m_cell0.tkeep = g_cell[0].m_tkeep;
  assign m_cell0.tlast = g_cell[0].m_tlast;
  assign m_cell0.tuser = g_cell[0].m_tuser;
  assign m_cell0.tvalid = g_cell[0].m_tvalid;
  assign g_cell[0].m_tready = m_cell0.tready;

  assign m_cell1.tdata = g_cell[1].m_tdata;
  assign m_cell1.tkeep = g_cell[1].m_tkeep;
  assign m_cell1.tlast = g_cell[1].m_tlast;
  assign m_cell1.tuser = g_cell[1].m_tuser;
  assign m_cell1.tvalid = g_cell[1].m_tvalid;
  assign g_cell[1].m_tready = m_cell1.tready;

  // Control class
  if (CtrlEn) begin : g_ctrl
    logic fetch_ready;
    logic fetch_valid;
    logic [SlotWidth-1:0] fetch_data;
    logic [5:0] fetch_count_m1;
    logic fetch_has_end;
    // A control slot ends only at its last byte, so the realigner takes no end position
    /* verilator lint_off UNUSEDSIGNAL */
    logic [5:0] fetch_end_pos;
    byte_count_t delivered;
    /* verilator lint_on UNUSEDSIGNAL */
    logic fetch_cut;
    logic late_cut;

    kor_plink_rx_store #(
        .Depth(CtrlSlots)
    ) u_store (
        .clk           (clk),
        .rst_n         (rst_n),
        .flush         (link.flush),
        .place         (class_place[ClassCtrl]),
        .place_index   (place.desc.index),
        .place_data    (place.data),
        .place_count_m1(place.desc.slot.count_m1),
        .place_has_end (place.desc.slot.has_end),
        .place_end_pos (place.desc.slot.end_pos),
        .place_error   (store_error[ClassCtrl]),
        .fetch_ready   (fetch_ready),
        .fetch_valid   (fetch_valid),
        .fetch_data    (fetch_data),
        .fetch_count_m1(fetch_count_m1),
        .fetch_has_end (fetch_has_end),
        .fetch_end_pos (fetch_end_pos),
        .fetch_cut     (fetch_cut),
        .late_cut      (late_cut),
        .return_count  (credit.return_count[ClassCtrl])
    );

    kor_ctrl_unpack u_unpack (
        .clk           (clk),
        .rst_n         (rst_n),
        .fetch_valid   (fetch_valid),
        .fetch_data    (fetch_data),
        .fetch_count_m1(fetch_count_m1),
        .fetch_has_end (fetch_has_end),
        .fetch_cut     (fetch_cut),
        .late_cut      (late_cut),
        .fetch_ready   (fetch_ready),
        .m_tdata       (m_ctrl.tdata),
        .m_tkeep       (m_ctrl.tkeep),
        .m_tlast       (m_ctrl.tlast),
        .m_tuser       (m_ctrl.tuser),
        .m_tvalid      (m_ctrl.tvalid),
        .m_tready      (m_ctrl.tready),
        .delivered     (delivered)
    );
  end else begin : g_no_ctrl
    assign store_error[ClassCtrl] = 1'b0;
    assign m_ctrl.tdata = '0;
    assign m_ctrl.tkeep = '0;
    assign m_ctrl.tlast = 1'b0;
    assign m_ctrl.tuser = 1'b0;
    assign m_ctrl.tvalid = 1'b0;
    assign credit.return_count[ClassCtrl] = '0;
  end

endmodule
