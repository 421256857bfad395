// Package link design sources, paths from the repository root
rtl/kor_pkg.sv
rtl/kor_plink_pkg.sv
rtl/kor_plink_gf_pkg.sv
rtl/kor_axis_if.sv
rtl/kor_slot_if.sv
rtl/kor_credit_if.sv
rtl/kor_link_if.sv
rtl/kor_reg_if.sv
rtl/kor_plink_txflit_if.sv
rtl/kor_plink_hdr_if.sv
rtl/kor_plink_beat_if.sv
rtl/kor_plink_rxflit_if.sv
rtl/kor_plink_fec_stat_if.sv
rtl/kor_plink_rxhdr_if.sv
rtl/kor_plink_place_if.sv
rtl/kor_plink_train_if.sv
rtl/kor_plink_link_if.sv
rtl/kor_plink_reg_if.sv
rtl/kor_ram_1rw.sv
rtl/kor_ram_1r1w.sv
rtl/kor_sat_counter.sv
rtl/kor_class_fifo.sv
rtl/kor_cell_pack.sv
rtl/kor_ctrl_pack.sv
rtl/kor_class_arb.sv
rtl/kor_cell_unpack.sv
rtl/kor_ctrl_unpack.sv
rtl/kor_plink_retry_tx.sv
rtl/kor_plink_crc64.sv
rtl/kor_plink_rs_enc.sv
rtl/kor_plink_flit_tx.sv
rtl/kor_plink_ts_match.sv
rtl/kor_plink_link_ctrl.sv
rtl/kor_plink_deskew.sv
rtl/kor_plink_fec_dec.sv
rtl/kor_plink_flit_rx.sv
rtl/kor_plink_retry_rx_first.sv
rtl/kor_plink_retry_rx.sv
rtl/kor_plink_rx_store.sv
rtl/kor_plink_rx_buf.sv
rtl/kor_plink_lane_stats.sv
rtl/kor_plink_apb_regs.sv
rtl/kor_plink.sv
