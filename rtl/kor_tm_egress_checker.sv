// Assertions on an egress port: AXI4-Stream master rules, output FIFO and read room

module kor_tm_egress_checker
  import kor_tm_pkg::*;
#(
    parameter bit Port = 1'b0,
    parameter int unsigned Depth = 4,
    parameter int unsigned CountWidth = 3
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          tvalid,
    input logic                          tready,
    input logic         [ BeatWidth-1:0] tdata,
    input logic         [ BeatBytes-1:0] tkeep,
    input logic                          tlast,
    input logic         [ PrioWidth-1:0] tuser,
    input logic                          tdest,
    input logic                          grant,
    input logic                          room,
    input logic                          arrive,
    input unit_data_t                    arrive_data,
    input unit_meta_t                    arrive_meta,
    input prio_t                         arrive_prio,
    input logic                          push,
    input logic                          pop,
    input logic         [CountWidth-1:0] count,
    input logic         [CountWidth-1:0] reserved,
    input logic                          event_valid,
    input logic                          event_dest,
    input prio_t                         event_prio,
    input cell_length_t                  event_bytes
);

  // Reads granted whose data have not arrived
  logic [CountWidth-1:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + CountWidth'(grant) - CountWidth'(arrive);
    end
  end

  // Reference queue of the units that arrived, and the beat of its head unit that is due
  unit_data_t                   queued_data [$];
  unit_meta_t                   queued_meta [$];
  prio_t                        queued_prio [$];
  logic                         second_due;
  logic                         model_valid;
  unit_data_t                   model_data;
  unit_meta_t                   model_meta;
  prio_t                        model_prio;
  logic                         model_ends;
  logic         [BeatWidth-1:0] model_tdata;
  logic         [BeatBytes-1:0] model_tkeep;
  cell_length_t                 sent_bytes;

  always_comb begin
    model_valid = queued_data.size() != 0;
    model_data  = '0;
    model_meta  = '0;
    model_prio  = '0;
    if (model_valid) begin
      model_data = queued_data[0];
      model_meta = queued_meta[0];
      model_prio = queued_prio[0];
    end
    model_ends  = model_meta.fill < fill_t'(BeatBytes) || second_due;
    model_tdata = second_due ? model_data[UnitWidth-1:BeatWidth] : model_data[BeatWidth-1:0];
    for (int i = 0; i < BeatBytes; i++) begin
      model_tkeep[i] = !model_ends || 6'(i) <= model_meta.fill[5:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_data.delete();
      queued_meta.delete();
      queued_prio.delete();
      second_due <= 1'b0;
      sent_bytes <= '0;
    end else begin
      if (tvalid && tready && model_valid) begin
        if (model_ends) begin
          void'(queued_data.pop_front());
          void'(queued_meta.pop_front());
          void'(queued_prio.pop_front());
        end
        second_due <= !model_ends;
        sent_bytes <= tlast ? '0 : sent_bytes + cell_length_t'($countones(tkeep));
      end
      if (arrive) begin
        queued_data.push_back(arrive_data);
        queued_meta.push_back(arrive_meta);
        queued_prio.push_back(arrive_prio);
      end
    end
  end

  // AXI4-Stream master
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({tvalid, tlast, tkeep, tuser}))
  else $error("egress %0d control output unknown", Port);

  held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid &&
      tdata === $past(
      tdata
  ) && tkeep == $past(
      tkeep
  ) && tlast == $past(
      tlast
  ) && tuser == $past(
      tuser
  ))
  else $error("egress %0d beat changed before it was taken", Port);

  keep_from_bit_zero :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |->
      tkeep != '0 && (tkeep & (tkeep + 1'b1)) == '0)
  else $error("egress %0d tkeep %h is not a run of ones from bit 0", Port, tkeep);

  full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> tkeep == '1)
  else $error("egress %0d beat before the last is not full", Port);

  dest_is_port :
  assert property (@(posedge clk) disable iff (!rst_n) tdest == Port)
  else $error("egress %0d tdest is not the port", Port);

  // Output FIFO and room
  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> count < CountWidth'(Depth))
  else $error("egress %0d output FIFO overflow", Port);

  fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else $error("egress %0d output FIFO underflow", Port);

  arrival_was_granted :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> in_flight != '0)
  else $error("egress %0d got data of a read it was not granted", Port);

  room_covers_grants :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved == count + in_flight && reserved <= CountWidth'(Depth) &&
      room == (reserved < CountWidth'(Depth)))
  else
    $error(
        "egress %0d room %0d does not cover %0d units and %0d reads",
        Port,
        reserved,
        count,
        in_flight
    );

  grant_within_room :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> room)
  else $error("egress %0d granted without room", Port);

  // Units leave in order, one beat below 64 bytes and two otherwise
  beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |->
      model_valid && tdata == model_tdata && tkeep == model_tkeep &&
      tlast == (model_ends && model_meta.last) && tuser == model_prio)
  else $error("egress %0d beat differs from the next beat of the units read", Port);

  unit_leaves_whole :
  assert property (@(posedge clk) disable iff (!rst_n) pop == (tvalid && tready && model_ends))
  else $error("egress %0d unit left the FIFO before its last beat or stayed after it", Port);

  // Sent event
  event_bytes_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid |-> event_bytes == sent_bytes + cell_length_t'($countones(
      tkeep
  )))
  else $error("egress %0d sent event reports %0d bytes", Port, event_bytes);

  event_at_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid == (tvalid && tready && tlast) &&
      (!event_valid || (event_dest == Port && event_prio == tuser)))
  else $error("egress %0d sent event not at the last beat", Port);

  cp_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == CountWidth'(Depth));

  cp_stalled_beat :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !tready);

endmodule

bind kor_tm_egress kor_tm_egress_checker #(
    .Port(Port),
    .Depth(Depth),
    .CountWidth(CountWidth)
) u_egress_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .tvalid     (m_out.tvalid),
    .tready     (m_out.tready),
    .tdata      (m_out.tdata),
    .tkeep      (m_out.tkeep),
    .tlast      (m_out.tlast),
    .tuser      (m_out.tuser),
    .tdest      (m_out.tdest),
    .grant      (unit.grant),
    .room       (unit.room),
    .arrive     (unit.valid),
    .arrive_data(unit.data),
    .arrive_meta(unit.meta),
    .arrive_prio(unit.prio),
    .push       (push),
    .pop        (pop),
    .count      (count),
    .reserved   (reserved),
    .event_valid(cells.valid),
    .event_dest (cells.owner.dest),
    .event_prio (cells.owner.prio),
    .event_bytes(cells.bytes)
);
