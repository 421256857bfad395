// Egress port: a small FIFO of units read for this port, sent as one or two AXI4-Stream beats
// each. The FIFO head drives the port directly, so a beat stays put until it is taken. The room
// offered to the read arbiter counts the units in the FIFO and the reads granted whose data
// have not come back, and four units cover the three cycles from a grant to the head.

module kor_tm_egress #(
    parameter bit Port = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
          kor_tm_unit_if.egress  unit,
          kor_tm_axis_if.source  m_out,
          kor_tm_event_if.source cells
);

  import kor_tm_pkg::*;

  localparam int unsigned Depth = 4;
  localparam int unsigned IndexWidth = 2;
  localparam int unsigned CountWidth = 3;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;

  unit_data_t   entry_data  [Depth];
  unit_meta_t   entry_meta  [Depth];
  prio_t        entry_prio  [Depth];
  index_t       write_index;
  index_t       read_index;
  count_t       count;
  count_t       reserved;
  logic         second_beat;
  cell_length_t cell_bytes;

  unit_data_t   head_data;
  unit_meta_t   head_meta;
  prio_t        head_prio;
  logic         unit_ends;
  logic         take;
  logic         pop;
  logic         push;
  cell_length_t unit_bytes;

  // Head unit. Beat 0 of a unit is its low half.
  assign head_data = entry_data[read_index];
  assign head_meta = entry_meta[read_index];
  assign head_prio = entry_prio[read_index];
  assign unit_ends = head_meta.fill < fill_t'(BeatBytes) || second_beat;

  assign m_out.tvalid = count != '0;
  assign m_out.tdata = second_beat ? head_data[UnitWidth-1:BeatWidth] : head_data[BeatWidth-1:0];
  assign m_out.tkeep = unit_ends ? {BeatBytes{1'b1}} >> (6'd63 - head_meta.fill[5:0]) : '1;
  assign m_out.tlast = unit_ends && head_meta.last;
  assign m_out.tuser = head_prio;
  assign m_out.tdest = Port;

  assign take = m_out.tvalid && m_out.tready;
  assign pop = take && unit_ends;
  assign push = unit.valid;

  assign unit.room = reserved < count_t'(Depth);

  // FIFO. Meta and priority are reset so that tkeep, tlast and tuser are known from reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
      reserved    <= '0;
      second_beat <= 1'b0;
      for (int k = 0; k < Depth; k++) begin
        entry_meta[k] <= '0;
        entry_prio[k] <= '0;
      end
    end else begin
      if (push) begin
        entry_meta[write_index] <= unit.meta;
        entry_prio[write_index] <= unit.prio;
        write_index <= write_index + 1'b1;
      end
      if (pop) begin
        read_index <= read_index + 1'b1;
      end
      if (take) begin
        second_beat <= !unit_ends;
      end
      count    <= count + count_t'(push) - count_t'(pop);
      reserved <= reserved + count_t'(unit.grant) - count_t'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_data[write_index] <= unit.data;
    end
  end

  // Cell length for the sent event
  assign unit_bytes = cell_length_t'(head_meta.fill) + cell_length_t'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_bytes <= '0;
    end else if (pop) begin
      cell_bytes <= head_meta.last ? '0 : cell_bytes + unit_bytes;
    end
  end

  assign cells.valid   = take && m_out.tlast;
  assign cells.owner   = '{source: 1'b0, dest: Port, prio: head_prio};
  assign cells.bytes   = cell_bytes + unit_bytes;
  assign cells.outcome = CellSent;
  assign cells.exhaust = 1'b0;

endmodule
