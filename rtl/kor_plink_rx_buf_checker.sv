// Assertions on the package link's RX class buffers, their credit counts and egress ports

module kor_plink_rx_buf_checker
  import kor_pkg::*;
  import kor_plink_pkg::*;
#(
    parameter bit CtrlEn = 1'b1,
    parameter int unsigned CellSlots = 512,
    parameter int unsigned CtrlSlots = 128,
    localparam int unsigned MaxSlots = (CellSlots > CtrlSlots) ? CellSlots : CtrlSlots
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    input logic                             place_valid,
    input pl_slot_index_t                   place_index,
    input logic                             place_protocol_error,
    input logic                             place_error_event,
    input logic           [  SlotWidth-1:0] cell0_tdata,
    input logic           [  CellBytes-1:0] cell0_tkeep,
    input logic                             cell0_tlast,
    input logic                             cell0_tuser,
    input logic                             cell0_tvalid,
    input logic                             cell0_tready,
    input logic           [  SlotWidth-1:0] cell1_tdata,
    input logic           [  CellBytes-1:0] cell1_tkeep,
    input logic                             cell1_tlast,
    input logic                             cell1_tuser,
    input logic                             cell1_tvalid,
    input logic                             cell1_tready,
    input logic           [CtrlBytes*8-1:0] ctrl_tdata,
    input logic           [  CtrlBytes-1:0] ctrl_tkeep,
    input logic                             ctrl_tlast,
    input logic                             ctrl_tuser,
    input logic                             ctrl_tvalid,
    input logic                             ctrl_tready
);

  localparam int unsigned Classes = CtrlEn ? NumClasses : 2;

  function automatic int unsigned class_slots(input int unsigned c);
    return (c == int'(ClassCtrl)) ? CtrlSlots : CellSlots;
  endfunction

  // Store state, gathered per class
  logic        [MaxSlots-1:0] valid       [Classes];
  int unsigned                read_ptr    [Classes];
  int unsigned                base        [Classes];
  int unsigned                write_entry [Classes];
  logic                       place       [Classes];
  logic                       place_write [Classes];
  logic                       collision   [Classes];
  logic                       fetch       [Classes];
  logic                       flush_apply [Classes];
  logic                       flush_close [Classes];
  credit_t                    return_count[Classes];

  for (genvar c = 0; c < 2; c++) begin : g_cell_probe
    assign valid[c] = MaxSlots'(g_cell[c].u_store.valid);
    assign read_ptr[c] = int'(g_cell[c].u_store.read_ptr);
    assign base[c] = int'(g_cell[c].u_store.base);
    assign write_entry[c] = int'(g_cell[c].u_store.write_entry);
    assign place[c] = g_cell[c].u_store.place;
    assign place_write[c] = g_cell[c].u_store.place_write;
    assign collision[c] = g_cell[c].u_store.collision;
    assign fetch[c] = g_cell[c].u_store.fetch;
    assign flush_apply[c] = g_cell[c].u_store.flush_apply;
    assign flush_close[c] = g_cell[c].u_store.flush_close;
    assign return_count[c] = g_cell[c].u_store.return_count;
  end

  if (CtrlEn) begin : g_ctrl_probe
    assign valid[ClassCtrl] = MaxSlots'(g_ctrl.u_store.valid);
    assign read_ptr[ClassCtrl] = int'(g_ctrl.u_store.read_ptr);
    assign base[ClassCtrl] = int'(g_ctrl.u_store.base);
    assign write_entry[ClassCtrl] = int'(g_ctrl.u_store.write_entry);
    assign place[ClassCtrl] = g_ctrl.u_store.place;
    assign place_write[ClassCtrl] = g_ctrl.u_store.place_write;
    assign collision[ClassCtrl] = g_ctrl.u_store.collision;
    assign fetch[ClassCtrl] = g_ctrl.u_store.fetch;
    assign flush_apply[ClassCtrl] = g_ctrl.u_store.flush_apply;
    assign flush_close[ClassCtrl] = g_ctrl.u_store.flush_close;
    assign return_count[ClassCtrl] = g_ctrl.u_store.return_count;
  end

  // Buffers and credits
  for (genvar c = 0; c < Classes; c++) begin : g_store
    localparam int unsigned Slots = class_slots(c);

    logic        [MaxSlots-1:0] filled;
    int unsigned                next_read;
    int unsigned                run;
    int unsigned                run_now;
    int unsigned                occupancy;
    credit_t                    received;

    // Length of the valid run at the reader when the flush came
    always_comb begin
      run_now = Slots;
      for (int k = Slots - 1; k >= 0; k--) begin
        if (!valid[c][(read_ptr[c]+k)%Slots]) run_now = k;
      end
    end

    always_ff @(posedge clk) begin
      if (flush) run <= run_now;
    end

    // Shadow of the stored entries, the read order and the counts
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        filled    <= '0;
        next_read <= 0;
        occupancy <= 0;
        received  <= '0;
      end else if (flush_apply[c]) begin
        for (int k = 0; k < Slots; k++) begin
          if ((k + Slots - read_ptr[c]) % Slots >= run) filled[k] <= 1'b0;
        end
        occupancy <= run;
        received  <= '0;
      end else begin
        if (place_write[c]) filled[write_entry[c]] <= 1'b1;
        if (fetch[c]) begin
          filled[read_ptr[c]] <= 1'b0;
          next_read <= (next_read + 1) % Slots;
        end
        occupancy <= occupancy + int'(place_write[c]) - int'(fetch[c]);
        received  <= received + credit_t'(place_write[c]);
      end
    end

    // Formal form
    no_write_into_valid_entry :
    assert property (@(posedge clk) !rst_n || !(place_write[c] && valid[c][write_entry[c]]))
    else $error("class %0d slot written into a valid entry", c);

    occupancy_within_depth :
    assert property (@(posedge clk) !rst_n || occupancy <= Slots)
    else $error("class %0d holds more slots than its depth", c);

    placement_entry :
    assert property (@(posedge clk) disable iff (!rst_n) place_write[c] |->
        write_entry[c] == (int'(place_index) + base[c]) % Slots)
    else $error("class %0d slot written to the wrong entry", c);

    collision_not_written :
    assert property (@(posedge clk) disable iff (!rst_n) collision[c] |-> !place_write[c])
    else $error("class %0d slot written over a valid entry", c);

    collision_reported :
    assert property (@(posedge clk) disable iff (!rst_n) collision[c] |=> place_protocol_error &&
        place_error_event)
    else $error("class %0d collision not reported", c);

    read_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) fetch[c] |-> read_ptr[c] == next_read &&
        filled[read_ptr[c]])
    else $error("class %0d entry read out of order or read twice", c);

    valid_matches_shadow :
    assert property (@(posedge clk) disable iff (!rst_n) valid[c] == filled)
    else $error("class %0d valid bits differ from the entries written and not read", c);

    occupancy_counted :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(valid[c]) == occupancy)
    else $error("class %0d occupancy count differs from the valid bits", c);

    credit_balance :
    assert property (@(posedge clk) disable iff (!rst_n) credit_t'(return_count[c] - received +
        credit_t'(occupancy)) == credit_t'(Slots))
    else $error("class %0d return count out of balance with the buffer", c);

    credit_not_negative :
    assert property (@(posedge clk) disable iff (!rst_n) credit_t'(return_count[c] - received) <=
        credit_t'(Slots))
    else $error("class %0d return count beyond the free space", c);

    flush_keeps_run :
    assert property (@(posedge clk) disable iff (!rst_n) flush_close[c] |->
        base[c] == (read_ptr[c] + run) % Slots && occupancy == run)
    else $error("class %0d flush kept other than the run at the reader", c);

    flushes_apart :
    assert property (@(posedge clk) disable iff (!rst_n) flush |-> !flush_apply[c] && !flush_close[c])
    else $error("class %0d flush while the previous one is applied", c);

    no_placement_in_flush :
    assert property (@(posedge clk) disable iff (!rst_n) flush_apply[c] || flush_close[c] |->
        !place[c])
    else $error("class %0d slot placed while a flush is applied", c);

    read_while_flushed :
    cover property (@(posedge clk) disable iff (!rst_n) flush && fetch[c]);
    flushed_with_gap :
    cover property (@(posedge clk) disable iff (!rst_n) flush_close[c] && occupancy != 0);
  end

  // Protocol errors come only from a collision or a slot of a class without a buffer
  error_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) place_protocol_error |-> $past(place_valid))
  else $error("placement error with no slot placed");

  error_event_matches :
  assert property (@(posedge clk) disable iff (!rst_n) place_protocol_error == place_error_event)
  else $error("placement error and its event differ");

  // Egress ports
  egress_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cell0_tvalid && !cell1_tvalid && !ctrl_tvalid)
  else $error("egress valid while in reset");

  cell0_held :
  assert property (@(posedge clk) disable iff (!rst_n) cell0_tvalid && !cell0_tready |=>
      cell0_tvalid && $stable(
      cell0_tdata
  ) && $stable(
      cell0_tkeep
  ) && $stable(
      cell0_tlast
  ) && $stable(
      cell0_tuser
  ))
  else $error("cell 0 egress beat changed while stalled");

  cell1_held :
  assert property (@(posedge clk) disable iff (!rst_n) cell1_tvalid && !cell1_tready |=>
      cell1_tvalid && $stable(
      cell1_tdata
  ) && $stable(
      cell1_tkeep
  ) && $stable(
      cell1_tlast
  ) && $stable(
      cell1_tuser
  ))
  else $error("cell 1 egress beat changed while stalled");

  ctrl_held :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_tvalid && !ctrl_tready |=>
      ctrl_tvalid && $stable(
      ctrl_tdata
  ) && $stable(
      ctrl_tkeep
  ) && $stable(
      ctrl_tlast
  ) && $stable(
      ctrl_tuser
  ))
  else $error("control egress beat changed while stalled");

  cell0_user_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) cell0_tvalid && cell0_tuser |-> cell0_tlast)
  else $error("cell 0 egress tuser without tlast");

  cell1_user_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) cell1_tvalid && cell1_tuser |-> cell1_tlast)
  else $error("cell 1 egress tuser without tlast");

  ctrl_user_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_tvalid && ctrl_tuser |-> ctrl_tlast)
  else $error("control egress tuser without tlast");

  if (!CtrlEn) begin : g_control_absent
    control_egress_tied_off :
    assert property (@(posedge clk) !ctrl_tvalid && ctrl_tdata == '0 && ctrl_tkeep == '0 &&
        !ctrl_tlast && !ctrl_tuser)
    else $error("control egress active in a build without it");
  end

  cell_cut_seen :
  cover property (@(posedge clk) disable iff (!rst_n) cell0_tvalid && cell0_tready && cell0_tuser);

  empty_close_seen :
  cover property (@(posedge clk) disable iff (!rst_n) cell1_tvalid && cell1_tready && cell1_tuser
      && cell1_tkeep == '0);

endmodule

bind kor_plink_rx_buf kor_plink_rx_buf_checker #(
    .CtrlEn(CtrlEn),
    .CellSlots(CellSlots),
    .CtrlSlots(CtrlSlots)
) u_rx_buf_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(link.flush),
    .place_valid(place.valid),
    .place_index(place.desc.index),
    .place_protocol_error(link.place_protocol_error),
    .place_error_event(regs.place_error),
    .cell0_tdata(m_cell0.tdata),
    .cell0_tkeep(m_cell0.tkeep),
    .cell0_tlast(m_cell0.tlast),
    .cell0_tuser(m_cell0.tuser),
    .cell0_tvalid(m_cell0.tvalid),
    .cell0_tready(m_cell0.tready),
    .cell1_tdata(m_cell1.tdata),
    .cell1_tkeep(m_cell1.tkeep),
    .cell1_tlast(m_cell1.tlast),
    .cell1_tuser(m_cell1.tuser),
    .cell1_tvalid(m_cell1.tvalid),
    .cell1_tready(m_cell1.tready),
    .ctrl_tdata(m_ctrl.tdata),
    .ctrl_tkeep(m_ctrl.tkeep),
    .ctrl_tlast(m_ctrl.tlast),
    .ctrl_tuser(m_ctrl.tuser),
    .ctrl_tvalid(m_ctrl.tvalid),
    .ctrl_tready(m_ctrl.tready)
);
