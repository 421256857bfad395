// Formal wrapper: the sideband engine against a copy whose pending-switch flag resets to 1

module kor_fv_sideband_reset
  import kor_pkg::*;
#(
    parameter int unsigned NumLanes = 18,
    parameter bit          SpareEn  = 1'b1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                [       15:0] lead,
    input logic                [       15:0] retrain_limit,
    input logic                              retrain_cmd,
    input logic                              mgmt_ack,
    input logic                              restart,
    input logic                              link_ready,
    input logic                              rx_flit_mode,
    input logic                              rx_flit_end,
    input logic                [FlitCountWidth-1:0] rx_flit_number,
    input lane_mask_t                        rx_mask,
    input logic                              rx_half,
    input lane_mask_t                        rx_in_use,
    input logic                              rx_reversed,
    input logic                              rx_map_ready,
    input logic                              tx_handoff,
    input logic                [       15:0] tx_flit_count,
    input logic                              tx_half,
    input logic                              tx_map_ready,
    input logic                              threshold,
    input lane_index_t                       threshold_lane,
    input logic                              rx_flit_done,
    input logic                              rx_accepted,
    input logic                [       15:0] rx_flit_count,
    input logic                              rx_message,
    input logic                [        3:0] rx_message_id,
    input lane_mask_t                        rx_message_mask,
    input logic                              rx_message_half,
    input logic                [       15:0] rx_message_flit,
    input logic                              rx_map_ack_valid,
    input logic                [        3:0] rx_map_ack_id,
    input logic                              protocol_error
);

  typedef struct packed {
    sideband_t  sideband;
    logic       map_ack_valid;
    logic [3:0] map_ack_id;
    logic       rx_load;
    lane_mask_t rx_load_mask;
    logic       rx_load_half;
    logic       rx_switch;
    logic       rx_mask_update;
    logic       tx_load;
    lane_mask_t tx_load_mask;
    logic       tx_load_half;
    logic       tx_switch;
    logic       rewind;
    logic       rx_new_epoch;
    logic       retrain;
    logic       retrain_cold;
    logic       link_down;
    logic       ack_pending;
    logic       ev_ack_needed;
    logic       ev_switched;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  // The first cycle is in reset. After every reset the controller restarts before its first
  // hand-off, which the link controller proof shows.
  logic started_q;
  logic restarted_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) restarted_q <= 1'b0;
    else if (restart) restarted_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q && !restarted_q) assume (!tx_handoff);
  end

  kor_sideband #(
      .NumLanes(NumLanes),
      .SpareEn (SpareEn)
  ) u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .lead            (lead),
      .retrain_limit   (retrain_limit),
      .retrain_cmd     (retrain_cmd),
      .mgmt_ack        (mgmt_ack),
      .restart         (restart),
      .link_ready      (link_ready),
      .rx_flit_mode    (rx_flit_mode),
      .rx_flit_end     (rx_flit_end),
      .rx_flit_number  (rx_flit_number),
      .rx_mask         (rx_mask),
      .rx_half         (rx_half),
      .rx_in_use       (rx_in_use),
      .rx_reversed     (rx_reversed),
      .rx_map_ready    (rx_map_ready),
      .tx_handoff      (tx_handoff),
      .tx_flit_count   (tx_flit_count),
      .tx_half         (tx_half),
      .tx_map_ready    (tx_map_ready),
      .threshold       (threshold),
      .threshold_lane  (threshold_lane),
      .rx_flit_done    (rx_flit_done),
      .rx_accepted     (rx_accepted),
      .rx_flit_count   (rx_flit_count),
      .rx_message      (rx_message),
      .rx_message_id   (rx_message_id),
      .rx_message_mask (rx_message_mask),
      .rx_message_half (rx_message_half),
      .rx_message_flit (rx_message_flit),
      .rx_map_ack_valid(rx_map_ack_valid),
      .rx_map_ack_id   (rx_map_ack_id),
      .protocol_error  (protocol_error),
      .sideband        (gold.sideband),
      .map_ack_valid   (gold.map_ack_valid),
      .map_ack_id      (gold.map_ack_id),
      .rx_load         (gold.rx_load),
      .rx_load_mask    (gold.rx_load_mask),
      .rx_load_half    (gold.rx_load_half),
      .rx_switch       (gold.rx_switch),
      .rx_mask_update  (gold.rx_mask_update),
      .tx_load         (gold.tx_load),
      .tx_load_mask    (gold.tx_load_mask),
      .tx_load_half    (gold.tx_load_half),
      .tx_switch       (gold.tx_switch),
      .rewind          (gold.rewind),
      .rx_new_epoch    (gold.rx_new_epoch),
      .retrain         (gold.retrain),
      .retrain_cold    (gold.retrain_cold),
      .link_down       (gold.link_down),
      .ack_pending     (gold.ack_pending),
      .ev_ack_needed   (gold.ev_ack_needed),
      .ev_switched     (gold.ev_switched)
  );

  kor_sideband_mutant #(
      .NumLanes(NumLanes),
      .SpareEn (SpareEn)
  ) u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .lead            (lead),
      .retrain_limit   (retrain_limit),
      .retrain_cmd     (retrain_cmd),
      .mgmt_ack        (mgmt_ack),
      .restart         (restart),
      .link_ready      (link_ready),
      .rx_flit_mode    (rx_flit_mode),
      .rx_flit_end     (rx_flit_end),
      .rx_flit_number  (rx_flit_number),
      .rx_mask         (rx_mask),
      .rx_half         (rx_half),
      .rx_in_use       (rx_in_use),
      .rx_reversed     (rx_reversed),
      .rx_map_ready    (rx_map_ready),
      .tx_handoff      (tx_handoff),
      .tx_flit_count   (tx_flit_count),
      .tx_half         (tx_half),
      .tx_map_ready    (tx_map_ready),
      .threshold       (threshold),
      .threshold_lane  (threshold_lane),
      .rx_flit_done    (rx_flit_done),
      .rx_accepted     (rx_accepted),
      .rx_flit_count   (rx_flit_count),
      .rx_message      (rx_message),
      .rx_message_id   (rx_message_id),
      .rx_message_mask (rx_message_mask),
      .rx_message_half (rx_message_half),
      .rx_message_flit (rx_message_flit),
      .rx_map_ack_valid(rx_map_ack_valid),
      .rx_map_ack_id   (rx_map_ack_id),
      .protocol_error  (protocol_error),
      .sideband        (mutant.sideband),
      .map_ack_valid   (mutant.map_ack_valid),
      .map_ack_id      (mutant.map_ack_id),
      .rx_load         (mutant.rx_load),
      .rx_load_mask    (mutant.rx_load_mask),
      .rx_load_half    (mutant.rx_load_half),
      .rx_switch       (mutant.rx_switch),
      .rx_mask_update  (mutant.rx_mask_update),
      .tx_load         (mutant.tx_load),
      .tx_load_mask    (mutant.tx_load_mask),
      .tx_load_half    (mutant.tx_load_half),
      .tx_switch       (mutant.tx_switch),
      .rewind          (mutant.rewind),
      .rx_new_epoch    (mutant.rx_new_epoch),
      .retrain         (mutant.retrain),
      .retrain_cold    (mutant.retrain_cold),
      .link_down       (mutant.link_down),
      .ack_pending     (mutant.ack_pending),
      .ev_ack_needed   (mutant.ev_ack_needed),
      .ev_switched     (mutant.ev_switched)
  );

  // Every output agrees from the first cycle after reset
  always_comb begin
    if (started_q) assert (gold == mutant);
  end

  // A request taken before the restart, and a TX switch after it
  always_comb begin
    if (started_q && !restarted_q) cover (gold.tx_load);
    if (started_q && restarted_q) cover (gold.tx_switch);
  end

endmodule
