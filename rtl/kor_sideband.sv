// Sideband message engine: repair handshake and retrain triggers.
// As receiver we turn a threshold event on an in-use lane into a MAP_REQ with a switch flit
// LEAD flits ahead, repeat it until answered or retrained, and switch our RX map at that flit.
// As transmitter we take the first copy of each request, switch our TX map on the agreed flit
// (or, when it came too late for that, on the first flit whose map is sure to be ready) and
// answer in the map acknowledgement field. Rejected flits, counter mismatches, protocol errors
// and the management command raise a retrain.

module kor_sideband #(
    parameter int unsigned NumLanes = 18,
    parameter bit          SpareEn  = 1'b1
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                 [                       15:0] lead,
    input  logic                 [                       15:0] retrain_limit,
    input  logic                                               retrain_cmd,
    input  logic                                               mgmt_ack,
    input  logic                                               restart,
    input  logic                                               link_ready,
    input  logic                                               rx_flit_mode,
    // RX flit position and maps in force
    input  logic                                               rx_flit_end,
    input  logic                 [kor_pkg::FlitCountWidth-1:0] rx_flit_number,
    input  kor_pkg::lane_mask_t                                rx_mask,
    input  logic                                               rx_half,
    input  kor_pkg::lane_mask_t                                rx_in_use,
    input  logic                                               rx_reversed,
    input  logic                                               rx_map_ready,
    // TX flit position and map in force
    input  logic                                               tx_handoff,
    input  logic                 [                       15:0] tx_flit_count,
    input  logic                                               tx_half,
    // Read by the bound checker only, because a TX switch never waits for the map
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                               tx_map_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    // Lane monitor
    input  logic                                               threshold,
    input  kor_pkg::lane_index_t                               threshold_lane,
    // Decoded flits from the link layer
    input  logic                                               rx_flit_done,
    input  logic                                               rx_accepted,
    input  logic                 [                       15:0] rx_flit_count,
    input  logic                                               rx_message,
    input  logic                 [                        3:0] rx_message_id,
    input  kor_pkg::lane_mask_t                                rx_message_mask,
    input  logic                                               rx_message_half,
    input  logic                 [                       15:0] rx_message_flit,
    input  logic                                               rx_map_ack_valid,
    input  logic                 [                        3:0] rx_map_ack_id,
    input  logic                                               protocol_error,
    // Outgoing header fields
    output kor_pkg::sideband_t                                 sideband,
    output logic                                               map_ack_valid,
    output logic                 [                        3:0] map_ack_id,
    // Map requests to the controller
    output logic                                               rx_load,
    output kor_pkg::lane_mask_t                                rx_load_mask,
    output logic                                               rx_load_half,
    output logic                                               rx_switch,
    output logic                                               rx_mask_update,
    output logic                                               tx_load,
    output kor_pkg::lane_mask_t                                tx_load_mask,
    output logic                                               tx_load_half,
    output logic                                               tx_switch,
    // Link layer and controller actions
    output logic                                               rewind,
    output logic                                               rx_new_epoch,
    output logic                                               retrain,
    output logic                                               retrain_cold,
    output logic                                               link_down,
    output logic                                               ack_pending,
    output logic                                               ev_ack_needed,
    output logic                                               ev_switched
);

  import kor_pkg::*;

  typedef enum logic [2:0] {
    RepairIdle,
    RepairCheck,
    RepairWaitAck,
    RepairActive,
    RepairLate
  } repair_state_e;

  // A signed flit position, wide enough for the most negative start (1 - LEAD) and saturated
  // well past the late bound
  localparam int unsigned PositionWidth = 17;
  localparam int unsigned PositionLimit = 2 * MapReqLateFlits;

  // Receiver repair
  repair_state_e                     repair_q;
  lane_mask_t                        candidate_q;
  logic                              candidate_used_q;
  logic                              full_ok;
  logic                              half_ok;
  logic          [              3:0] request_id_q;
  lane_mask_t                        request_mask_q;
  logic                              request_half_q;
  logic          [             15:0] switch_flit_q;
  logic          [PositionWidth-1:0] position_q;
  logic          [             15:0] lead_flits;
  logic          [PositionWidth-1:0] position_start;
  logic                              switch_due;
  logic                              late_over;
  logic                              answered;

  // Lanes whose threshold event came while a repair was under way
  lane_mask_t                        threshold_bit;
  lane_mask_t                        held_q;
  lane_mask_t                        held_open;
  lane_mask_t                        held_pick;
  lane_mask_t                        taken_bit;

  assign full_ok = map_full_ok(candidate_q, NumLanes);
  assign half_ok = SpareEn && map_half_ok(candidate_q, NumLanes);
  assign lead_flits = lead;  // never 0, the register block takes a written 0 as 1

  // Without spares a threshold event is only reported, so it never reaches the repair
  assign threshold_bit = SpareEn && threshold ? lane_mask_t'(1) << (rx_reversed ?
      lane_index_t'(NumLanes - 1) - threshold_lane : threshold_lane) : '0;
  assign held_open = held_q & ~rx_mask;
  assign held_pick = held_open & (~held_open + lane_mask_t'(1));

  // Flit position against the last flit on the old map (N - 1), counted from the decision. It
  // stands for the flit count less N - 1 but is kept in a register of its own, because that
  // 32-bit difference fed the RX map select through a carry chain and missed 400 MHz.
  assign position_start = PositionWidth'(rx_flit_end) - PositionWidth'(lead_flits - 16'd1);
  assign switch_due = !position_q[PositionWidth-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_q         <= RepairIdle;
      candidate_q      <= '0;
      candidate_used_q <= 1'b0;
      request_id_q     <= '0;
      request_mask_q   <= '0;
      request_half_q   <= 1'b0;
      switch_flit_q    <= '0;
      position_q       <= '0;
      rx_load          <= 1'b0;
      rx_mask_update   <= 1'b0;
      rx_new_epoch     <= 1'b0;
      link_down        <= 1'b0;
      ev_ack_needed    <= 1'b0;
    end else begin
      rx_load        <= 1'b0;
      rx_mask_update <= 1'b0;
      rx_new_epoch   <= 1'b0;
      link_down      <= 1'b0;
      ev_ack_needed  <= 1'b0;
      if (rx_flit_end && (position_q[PositionWidth-1] ||
                          position_q < PositionWidth'(PositionLimit))) begin
        position_q <= position_q + 1'b1;
      end
      if (restart || !link_ready) begin
        repair_q <= RepairIdle;
      end else begin
        unique case (repair_q)
          RepairIdle: begin
            if (taken_bit != '0) begin
              candidate_q      <= rx_mask | taken_bit;
              candidate_used_q <= (rx_in_use & taken_bit) != '0;
              repair_q         <= RepairCheck;
            end
          end
          RepairCheck: begin
            if (!candidate_used_q) begin
              // A lane that carries nothing leaves the map in force as it is, so only the mask
              // changes
              rx_load        <= 1'b1;
              rx_mask_update <= 1'b1;
              request_mask_q <= candidate_q;
              request_half_q <= rx_half;
              repair_q       <= RepairIdle;
            end else if (rx_half ? half_ok : full_ok) begin
              request_mask_q <= candidate_q;
              request_half_q <= rx_half;
              repair_q       <= RepairActive;
              rx_load        <= 1'b1;
              request_id_q   <= request_id_q + 1'b1;
              switch_flit_q  <= rx_flit_number[15:0] + lead_flits;
              position_q     <= position_start;
            end else if (!rx_half && half_ok) begin
              request_mask_q <= candidate_q;
              request_half_q <= 1'b1;
              repair_q       <= RepairWaitAck;
              ev_ack_needed  <= 1'b1;
            end else begin
              link_down <= 1'b1;
              repair_q  <= RepairIdle;
            end
          end
          RepairWaitAck: begin
            if (mgmt_ack) begin
              repair_q      <= RepairActive;
              rx_load       <= 1'b1;
              request_id_q  <= request_id_q + 1'b1;
              switch_flit_q <= rx_flit_number[15:0] + lead_flits;
              position_q    <= position_start;
            end
          end
          RepairActive: begin
            if (rx_switch) begin
              rx_new_epoch <= 1'b1;
              repair_q     <= sideband.msg_type == MsgMapReq && !answered ? RepairLate : RepairIdle;
            end
          end
          RepairLate: begin
            if (answered || late_over) repair_q <= RepairIdle;
          end
          default: repair_q <= RepairIdle;
        endcase
      end
    end
  end

  // A new event is taken at once when idle, otherwise it is held, and held lanes are taken
  // lowest first once the repair in hand has finished
  always_comb begin
    taken_bit = '0;
    if (!restart && link_ready && repair_q == RepairIdle) begin
      if ((threshold_bit & ~rx_mask) != '0) taken_bit = threshold_bit;
      else taken_bit = held_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= (held_q | threshold_bit) & ~rx_mask & ~taken_bit;
    end
  end

  // The switch is decoded from the state so that it lands in the flit-end cycle itself. It waits
  // out the load pulse, because the engine sees the new mask a cycle later and its ready flag
  // still describes the old map then.
  assign rx_switch = link_ready && !restart && repair_q == RepairActive && rx_flit_end &&
      switch_due && rx_map_ready && !rx_load;

  assign rx_load_mask = request_mask_q;
  assign rx_load_half = request_half_q;
  assign ack_pending = repair_q == RepairWaitAck;

  // Outgoing request, kept until its answer or training, or until a newer one replaces it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sideband <= '0;
    end else if (restart || !link_ready) begin
      sideband <= '0;
    end else if (rx_load && repair_q == RepairActive) begin
      sideband.msg_type    <= MsgMapReq;
      sideband.id          <= request_id_q;
      sideband.mask        <= request_mask_q;
      sideband.half        <= request_half_q;
      sideband.switch_flit <= switch_flit_q;
    end else if (answered) begin
      sideband <= '0;
    end
  end

  // Transmitter side of a request
  logic              seen_valid_q;
  logic       [ 3:0] seen_id_q;
  logic              tx_pending_q;
  logic       [15:0] tx_left_q;
  lane_mask_t        tx_mask_q;
  logic              tx_half_q;
  logic              new_request;
  logic       [15:0] distance_now;
  logic       [15:0] distance_next;
  logic              late_now;
  logic              late_next;
  logic              late;
  logic       [15:0] late_left;
  logic       [15:0] left_now;
  logic       [15:0] left_next;

  assign new_request = rx_flit_mode && rx_flit_done && rx_accepted && rx_message &&
      (!seen_valid_q || rx_message_id != seen_id_q);

  // Distance from the next flit the TX hands off. In a hand-off cycle the count still names the
  // flit going out, which can no longer switch, so the distance is one less. The hand-off is
  // decoded late in the cycle, so both cases are worked out in full and the hand-off only picks
  // one of them at the end.
  assign distance_now = rx_message_flit - tx_flit_count;
  assign distance_next = rx_message_flit + ~tx_flit_count;

  // The TX map settles 7 cycles after we take a request, too late for the next two flits at full
  // width or the next one at half width. A switch flit closer than 2 flits is therefore late,
  // like one already passed, and is moved to the first flit that always finds the map ready.
  assign late_now = distance_now[15] || distance_now[14:1] == '0;
  assign late_next = distance_next[15] || distance_next[14:1] == '0;
  assign late_left = tx_half ? 16'd1 : 16'd2;
  assign left_now = late_now ? late_left : distance_now;
  assign left_next = late_next ? late_left : distance_next;
  assign late = tx_handoff ? late_next : late_now;

  logic late_width;
  assign late_width = new_request && late && rx_message_half != tx_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_valid_q <= 1'b0;
      seen_id_q    <= '0;
      tx_pending_q <= 1'b0;
      tx_left_q    <= '0;
      tx_mask_q    <= '0;
      tx_half_q    <= 1'b0;
      tx_load      <= 1'b0;
    end else begin
      tx_load <= 1'b0;
      if (restart) begin
        seen_valid_q <= 1'b0;
        tx_pending_q <= 1'b0;
      end else begin
        if (tx_handoff && tx_pending_q) begin
          if (tx_left_q != 16'd0) begin
            tx_left_q <= tx_left_q - 1'b1;
          end else begin
            tx_pending_q <= 1'b0;
          end
        end
        if (new_request) begin
          seen_valid_q <= 1'b1;
          seen_id_q    <= rx_message_id;
          if (!late_width) begin
            tx_pending_q <= 1'b1;
            tx_left_q    <= tx_handoff ? left_next : left_now;
            tx_mask_q    <= rx_message_mask;
            tx_half_q    <= rx_message_half;
            tx_load      <= 1'b1;
          end
        end
      end
    end
  end

  assign tx_switch = !restart && tx_handoff && tx_pending_q && tx_left_q == 16'd0;
  assign tx_load_mask = tx_mask_q;
  assign tx_load_half = tx_half_q;
  assign map_ack_valid = seen_valid_q;
  assign map_ack_id = seen_id_q;
  assign rewind = tx_switch;

  // Request state for the rejected-flit hold. An unanswered request holds off the retrain until
  // flit N + 64 has ended, so that a copy A takes late can still be applied and acknowledged.
  assign answered = sideband.msg_type == MsgMapReq && rx_flit_done && rx_map_ack_valid &&
      rx_map_ack_id == sideband.id;
  assign late_over = rx_flit_end && !position_q[PositionWidth-1] &&
      position_q > PositionWidth'(MapReqLateFlits);

  // Retrain triggers
  logic [15:0] rejected_q;
  logic [15:0] limit;
  logic        rejected_limit;
  logic        count_mismatch;
  logic        retrain_q;
  logic        retrain_cold_q;

  assign limit = retrain_limit == 16'd0 ? 16'd1 : retrain_limit;
  assign rejected_limit = rx_flit_mode && rx_flit_done && !rx_accepted &&
      repair_q == RepairIdle && rejected_q + 1'b1 >= limit;
  assign count_mismatch = rx_flit_mode && rx_flit_done && rx_accepted &&
      rx_flit_count != 16'(rx_flit_number - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rejected_q     <= '0;
      retrain_q      <= 1'b0;
      retrain_cold_q <= 1'b0;
    end else begin
      if (restart || repair_q != RepairIdle || (rx_flit_done && rx_accepted)) begin
        rejected_q <= '0;
      end else if (rx_flit_mode && rx_flit_done && rejected_q != 16'hFFFF) begin
        rejected_q <= rejected_q + 1'b1;
      end
      retrain_q <= !restart && (retrain_cmd || late_width ||
          (link_ready && (rejected_limit || count_mismatch || protocol_error)));
      retrain_cold_q <= !restart && link_ready && protocol_error;
    end
  end

  // A protocol error means the retry or credit state of the two ends no longer agrees, so we
  // train cold and both ends flush
  assign retrain      = retrain_q;
  assign retrain_cold = retrain_cold_q;

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_switched <= 1'b0;
    end else begin
      ev_switched <= rx_switch || tx_switch;
    end
  end

endmodule
