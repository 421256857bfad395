// Cover points seen at the pins of both adapters

module kor_tb_cover (
    input logic        clk,
    input logic [11:0] a_paddr,
    input logic        a_psel,
    input logic        a_penable,
    input logic        a_pwrite,
    input logic        a_pready,
    input logic [11:0] b_paddr,
    input logic        b_psel,
    input logic        b_penable,
    input logic        b_pwrite,
    input logic        b_pready,
    input logic [ 2:0] a_closing,
    input logic [ 2:0] b_closing
);

  // APB access phases
  logic a_access;
  logic b_access;

  assign a_access = a_psel && a_penable && a_pready;
  assign b_access = b_psel && b_penable && b_pready;

  property read_of(logic [11:0] address);
    @(posedge clk) (a_access && !a_pwrite && a_paddr == address) ||
        (b_access && !b_pwrite && b_paddr == address);
  endproperty

  property write_of(logic [11:0] address);
    @(posedge clk) (a_access && a_pwrite && a_paddr == address) ||
        (b_access && b_pwrite && b_paddr == address);
  endproperty

  // Cut cells closed with tuser, per class
  cp_tuser_cell0 :
  cover property (@(posedge clk) a_closing[0] || b_closing[0]);

  cp_tuser_cell1 :
  cover property (@(posedge clk) a_closing[1] || b_closing[1]);

  cp_tuser_ctrl :
  cover property (@(posedge clk) a_closing[2] || b_closing[2]);

  // Every register read and written
  cp_reg_id_read :
  cover property (read_of(12'h000));

  cp_reg_id_write :
  cover property (write_of(12'h000));

  cp_reg_version_read :
  cover property (read_of(12'h004));

  cp_reg_version_write :
  cover property (write_of(12'h004));

  cp_reg_build_read :
  cover property (read_of(12'h008));

  cp_reg_build_write :
  cover property (write_of(12'h008));

  cp_reg_ctrl_read :
  cover property (read_of(12'h00C));

  cp_reg_ctrl_write :
  cover property (write_of(12'h00C));

  cp_reg_status_read :
  cover property (read_of(12'h010));

  cp_reg_status_write :
  cover property (write_of(12'h010));

  cp_reg_tx_mask_read :
  cover property (read_of(12'h014));

  cp_reg_tx_mask_write :
  cover property (write_of(12'h014));

  cp_reg_rx_mask_read :
  cover property (read_of(12'h018));

  cp_reg_rx_mask_write :
  cover property (write_of(12'h018));

  cp_reg_tx_map0_read :
  cover property (read_of(12'h01C));

  cp_reg_tx_map0_write :
  cover property (write_of(12'h01C));

  cp_reg_tx_map1_read :
  cover property (read_of(12'h020));

  cp_reg_tx_map1_write :
  cover property (write_of(12'h020));

  cp_reg_tx_map2_read :
  cover property (read_of(12'h024));

  cp_reg_tx_map2_write :
  cover property (write_of(12'h024));

  cp_reg_rx_map0_read :
  cover property (read_of(12'h028));

  cp_reg_rx_map0_write :
  cover property (write_of(12'h028));

  cp_reg_rx_map1_read :
  cover property (read_of(12'h02C));

  cp_reg_rx_map1_write :
  cover property (write_of(12'h02C));

  cp_reg_rx_map2_read :
  cover property (read_of(12'h030));

  cp_reg_rx_map2_write :
  cover property (write_of(12'h030));

  cp_reg_int_status_read :
  cover property (read_of(12'h034));

  cp_reg_int_status_write :
  cover property (write_of(12'h034));

  cp_reg_int_enable_read :
  cover property (read_of(12'h038));

  cp_reg_int_enable_write :
  cover property (write_of(12'h038));

  cp_reg_mgmt_ack_read :
  cover property (read_of(12'h03C));

  cp_reg_mgmt_ack_write :
  cover property (write_of(12'h03C));

  cp_reg_window_read :
  cover property (read_of(12'h040));

  cp_reg_window_write :
  cover property (write_of(12'h040));

  cp_reg_threshold_read :
  cover property (read_of(12'h044));

  cp_reg_threshold_write :
  cover property (write_of(12'h044));

  cp_reg_lead_read :
  cover property (read_of(12'h048));

  cp_reg_lead_write :
  cover property (write_of(12'h048));

  cp_reg_replay_timeout_read :
  cover property (read_of(12'h04C));

  cp_reg_replay_timeout_write :
  cover property (write_of(12'h04C));

  cp_reg_retrain_limit_read :
  cover property (read_of(12'h050));

  cp_reg_retrain_limit_write :
  cover property (write_of(12'h050));

  cp_reg_weight_read :
  cover property (read_of(12'h054));

  cp_reg_weight_write :
  cover property (write_of(12'h054));

  cp_reg_bucket_rate_read :
  cover property (read_of(12'h058));

  cp_reg_bucket_rate_write :
  cover property (write_of(12'h058));

  cp_reg_bucket_depth_read :
  cover property (read_of(12'h05C));

  cp_reg_bucket_depth_write :
  cover property (write_of(12'h05C));

  cp_reg_lane_err0_read :
  cover property (read_of(12'h080));

  cp_reg_lane_err0_write :
  cover property (write_of(12'h080));

  cp_reg_lane_err1_read :
  cover property (read_of(12'h084));

  cp_reg_lane_err1_write :
  cover property (write_of(12'h084));

  cp_reg_lane_err2_read :
  cover property (read_of(12'h088));

  cp_reg_lane_err2_write :
  cover property (write_of(12'h088));

  cp_reg_lane_err3_read :
  cover property (read_of(12'h08C));

  cp_reg_lane_err3_write :
  cover property (write_of(12'h08C));

  cp_reg_lane_err4_read :
  cover property (read_of(12'h090));

  cp_reg_lane_err4_write :
  cover property (write_of(12'h090));

  cp_reg_lane_err5_read :
  cover property (read_of(12'h094));

  cp_reg_lane_err5_write :
  cover property (write_of(12'h094));

  cp_reg_lane_err6_read :
  cover property (read_of(12'h098));

  cp_reg_lane_err6_write :
  cover property (write_of(12'h098));

  cp_reg_lane_err7_read :
  cover property (read_of(12'h09C));

  cp_reg_lane_err7_write :
  cover property (write_of(12'h09C));

  cp_reg_lane_err8_read :
  cover property (read_of(12'h0A0));

  cp_reg_lane_err8_write :
  cover property (write_of(12'h0A0));

  cp_reg_lane_err9_read :
  cover property (read_of(12'h0A4));

  cp_reg_lane_err9_write :
  cover property (write_of(12'h0A4));

  cp_reg_lane_err10_read :
  cover property (read_of(12'h0A8));

  cp_reg_lane_err10_write :
  cover property (write_of(12'h0A8));

  cp_reg_lane_err11_read :
  cover property (read_of(12'h0AC));

  cp_reg_lane_err11_write :
  cover property (write_of(12'h0AC));

  cp_reg_lane_err12_read :
  cover property (read_of(12'h0B0));

  cp_reg_lane_err12_write :
  cover property (write_of(12'h0B0));

  cp_reg_lane_err13_read :
  cover property (read_of(12'h0B4));

  cp_reg_lane_err13_write :
  cover property (write_of(12'h0B4));

  cp_reg_lane_err14_read :
  cover property (read_of(12'h0B8));

  cp_reg_lane_err14_write :
  cover property (write_of(12'h0B8));

  cp_reg_lane_err15_read :
  cover property (read_of(12'h0BC));

  cp_reg_lane_err15_write :
  cover property (write_of(12'h0BC));

  cp_reg_lane_err16_read :
  cover property (read_of(12'h0C0));

  cp_reg_lane_err16_write :
  cover property (write_of(12'h0C0));

  cp_reg_lane_err17_read :
  cover property (read_of(12'h0C4));

  cp_reg_lane_err17_write :
  cover property (write_of(12'h0C4));

  cp_reg_multi_err_read :
  cover property (read_of(12'h100));

  cp_reg_multi_err_write :
  cover property (write_of(12'h100));

  cp_reg_tx_flits_read :
  cover property (read_of(12'h104));

  cp_reg_tx_flits_write :
  cover property (write_of(12'h104));

  cp_reg_rx_flits_read :
  cover property (read_of(12'h108));

  cp_reg_rx_flits_write :
  cover property (write_of(12'h108));

  cp_reg_rx_rejected_read :
  cover property (read_of(12'h10C));

  cp_reg_rx_rejected_write :
  cover property (write_of(12'h10C));

  cp_reg_replays_read :
  cover property (read_of(12'h110));

  cp_reg_replays_write :
  cover property (write_of(12'h110));

  cp_reg_naks_read :
  cover property (read_of(12'h114));

  cp_reg_naks_write :
  cover property (write_of(12'h114));

  cp_reg_retrains_read :
  cover property (read_of(12'h118));

  cp_reg_retrains_write :
  cover property (write_of(12'h118));

  cp_reg_dropped_read :
  cover property (read_of(12'h11C));

  cp_reg_dropped_write :
  cover property (write_of(12'h11C));

  cp_reg_tx_bytes0_read :
  cover property (read_of(12'h120));

  cp_reg_tx_bytes0_write :
  cover property (write_of(12'h120));

  cp_reg_tx_bytes1_read :
  cover property (read_of(12'h124));

  cp_reg_tx_bytes1_write :
  cover property (write_of(12'h124));

  cp_reg_tx_bytes2_read :
  cover property (read_of(12'h128));

  cp_reg_tx_bytes2_write :
  cover property (write_of(12'h128));

  cp_reg_rx_bytes0_read :
  cover property (read_of(12'h12C));

  cp_reg_rx_bytes0_write :
  cover property (write_of(12'h12C));

  cp_reg_rx_bytes1_read :
  cover property (read_of(12'h130));

  cp_reg_rx_bytes1_write :
  cover property (write_of(12'h130));

  cp_reg_rx_bytes2_read :
  cover property (read_of(12'h134));

  cp_reg_rx_bytes2_write :
  cover property (write_of(12'h134));

  cp_reg_ing_err0_read :
  cover property (read_of(12'h138));

  cp_reg_ing_err0_write :
  cover property (write_of(12'h138));

  cp_reg_ing_err1_read :
  cover property (read_of(12'h13C));

  cp_reg_ing_err1_write :
  cover property (write_of(12'h13C));

  cp_reg_ing_err2_read :
  cover property (read_of(12'h140));

  cp_reg_ing_err2_write :
  cover property (write_of(12'h140));

  cp_reg_proto_err_read :
  cover property (read_of(12'h144));

  cp_reg_proto_err_write :
  cover property (write_of(12'h144));

endmodule
