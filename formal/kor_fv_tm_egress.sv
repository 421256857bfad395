// Formal wrapper: output FIFO room, unit order and split, and AXI4-Stream rules of an egress port

module kor_fv_tm_egress
  import kor_tm_pkg::*;
#(
    parameter bit Port = 1'b0
) (
    input logic       clk,
    input logic       grant,
    input logic       arrive,
    input unit_data_t data,
    input unit_meta_t meta,
    input prio_t      prio,
    input logic       tready,
    input logic       track
);

  localparam int unsigned Depth = 4;
  localparam int unsigned CountWidth = 3;

  typedef logic [CountWidth-1:0] count_t;

  logic rst_n;

  initial rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  kor_tm_unit_if unit ();
  kor_tm_axis_if m_out ();
  kor_tm_event_if cells ();

  assign unit.grant = grant;
  assign unit.valid = arrive;
  assign unit.data = data;
  assign unit.meta = meta;
  assign unit.prio = prio;
  assign m_out.tready = tready;

  kor_tm_egress #(
      .Port(Port)
  ) u_egress (
      .clk  (clk),
      .rst_n(rst_n),
      .unit (unit),
      .m_out(m_out),
      .cells(cells)
  );

  logic take;

  assign take = m_out.tvalid && tready;

  // Reads granted whose data have not arrived
  count_t in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + count_t'(grant) - count_t'(arrive);
    end
  end

  // The read arbiter grants only with room and returns each read's data, in order, at least a
  // cycle after its grant. Every unit but the last of a cell is full.
  always_comb begin
    if (rst_n) begin
      assume (!grant || unit.room);
      assume (!arrive || in_flight != '0);
      assume (!arrive || meta.last || meta.fill == fill_t'(UnitBytes - 1));
    end
  end

  // One tracked unit: its contents, the units ahead of it and the beats it has sent
  logic                       tracking;
  unit_data_t                 tracked_data;
  unit_meta_t                 tracked_meta;
  prio_t                      tracked_prio;
  count_t                     ahead;
  logic                       tracked_phase;

  logic                       tracked_at_head;
  logic                       tracked_ends;
  logic       [BeatBytes-1:0] tracked_keep;

  assign tracked_at_head = tracking && ahead == '0;
  assign tracked_ends = tracked_meta.fill < fill_t'(BeatBytes) || tracked_phase;

  always_comb begin
    for (int i = 0; i < BeatBytes; i++) begin
      tracked_keep[i] = !tracked_ends || 6'(i) <= tracked_meta.fill[5:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking      <= 1'b0;
      ahead         <= '0;
      tracked_phase <= 1'b0;
    end else if (!tracking) begin
      if (arrive && track) begin
        tracking      <= 1'b1;
        tracked_data  <= data;
        tracked_meta  <= meta;
        tracked_prio  <= prio;
        ahead         <= u_egress.count - count_t'(u_egress.pop);
        tracked_phase <= 1'b0;
      end
    end else if (tracked_at_head) begin
      if (take && tracked_ends) begin
        tracking <= 1'b0;
      end else if (take) begin
        tracked_phase <= 1'b1;
      end
    end else if (u_egress.pop) begin
      ahead <= ahead - count_t'(1);
    end
  end

  // Bytes taken since the last tlast
  cell_length_t sent_bytes;
  cell_length_t beat_bytes;

  assign beat_bytes = cell_length_t'($countones(m_out.tkeep));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_bytes <= '0;
    end else if (take) begin
      sent_bytes <= m_out.tlast ? '0 : sent_bytes + beat_bytes;
    end
  end

  // Previous beat
  logic                  stalled;
  logic  [BeatWidth-1:0] stalled_tdata;
  logic  [BeatBytes-1:0] stalled_tkeep;
  logic                  stalled_tlast;
  prio_t                 stalled_tuser;

  always_ff @(posedge clk) begin
    stalled       <= rst_n && m_out.tvalid && !tready;
    stalled_tdata <= m_out.tdata;
    stalled_tkeep <= m_out.tkeep;
    stalled_tlast <= m_out.tlast;
    stalled_tuser <= m_out.tuser;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Output FIFO and room
      fifo_no_overflow :
      assert (u_egress.count + count_t'(arrive) - count_t'(u_egress.pop)
                                 <= count_t'(Depth) && u_egress.count <= count_t'(Depth));
      room_covers_grants : assert (unit.room == (4'(u_egress.count) + 4'(in_flight) < 4'(Depth)));
      valid_while_held : assert (m_out.tvalid == (u_egress.count != '0));

      // AXI4-Stream master
      held_until_taken :
      assert (!stalled || (m_out.tvalid && m_out.tdata == stalled_tdata &&
                           m_out.tkeep == stalled_tkeep && m_out.tlast == stalled_tlast &&
                           m_out.tuser == stalled_tuser));
      full_before_last : assert (!m_out.tvalid || m_out.tlast || m_out.tkeep == '1);
      dest_is_port : assert (m_out.tdest == Port);

      // Sent event
      event_at_last : assert (cells.valid == (take && m_out.tlast));
      event_bytes : assert (!cells.valid || cells.bytes == sent_bytes + beat_bytes);
      event_owner :
      assert (!cells.valid || (cells.owner.dest == Port && cells.owner.prio == m_out.tuser));

      // The tracked unit leaves in order, as one beat below 64 bytes and as two otherwise
      if (tracking) begin
        tracked_inside : assert (ahead < u_egress.count);
      end
      if (tracked_at_head) begin
        tracked_beat_valid : assert (m_out.tvalid);
        tracked_beat_data :
        assert (m_out.tdata == (tracked_phase ? tracked_data[UnitWidth-1:BeatWidth] :
                                                tracked_data[BeatWidth-1:0]));
        tracked_beat_keep : assert (m_out.tkeep == tracked_keep);
        tracked_beat_last : assert (m_out.tlast == (tracked_ends && tracked_meta.last));
        tracked_beat_prio : assert (m_out.tuser == tracked_prio);
        tracked_leaves_whole : assert (u_egress.pop == (take && tracked_ends));
      end

      fifo_full : cover (u_egress.count == count_t'(Depth));
      stalled_beat : cover (stalled && !tready);
      tracked_second_beat : cover (tracked_at_head && tracked_phase && take && tracked_meta.last);
      tracked_behind_three : cover (tracking && ahead == count_t'(3));
      long_cell_sent : cover (cells.valid && cells.bytes > cell_length_t'(2 * UnitBytes));
    end
  end

  // Helper invariants for the induction, read from inside the port
  logic [1:0] tracked_index;

  assign tracked_index = u_egress.read_index + ahead[1:0];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (u_egress.reserved == u_egress.count + in_flight);
      assert (4'(u_egress.count) + 4'(in_flight) <= 4'(Depth));
      assert (u_egress.write_index == u_egress.read_index + u_egress.count[1:0]);
      assert (!u_egress.second_beat || (u_egress.count != '0 &&
                                        u_egress.head_meta.fill >= fill_t'(BeatBytes)));
      assert (sent_bytes == u_egress.cell_bytes +
              (u_egress.second_beat ? cell_length_t'(BeatBytes) : '0));
      for (int k = 0; k < Depth; k++) begin
        if (2'(k - int'(u_egress.read_index)) < u_egress.count[1:0] || u_egress.count == 3'd4) begin
          assert (u_egress.entry_meta[k].last ||
                  u_egress.entry_meta[k].fill == fill_t'(UnitBytes - 1));
        end
      end
      if (tracking) begin
        assert (u_egress.entry_data[tracked_index] == tracked_data);
        assert (u_egress.entry_meta[tracked_index] == tracked_meta);
        assert (u_egress.entry_prio[tracked_index] == tracked_prio);
        assert (ahead != '0 || u_egress.second_beat == tracked_phase);
        assert (!tracked_phase || ahead == '0);
      end
    end
  end

endmodule
