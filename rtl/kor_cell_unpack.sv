// Cell egress realigner
//
// Fetched slots pass a three-entry skid and are rotated into a 128-byte ring, so that the RAM
// read latency costs no bandwidth. Every cycle we read one beat from the ring, either the bytes
// up to the next cell end or 64 bytes of a cell that goes on, so every cell starts at byte 0.
// A cell cut by a flush is closed with tuser on its last buffered bytes, or with an empty beat
// when all of its bytes have already left the ring.

module kor_cell_unpack
  import kor_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        fetch_valid,
    input  logic        [SlotWidth-1:0] fetch_data,
    input  logic        [          5:0] fetch_count_m1,
    input  logic                        fetch_has_end,
    input  logic        [          5:0] fetch_end_pos,
    input  logic                        fetch_cut,
    input  logic                        late_cut,
    output logic                        fetch_ready,
    output logic        [SlotWidth-1:0] m_tdata,
    output logic        [CellBytes-1:0] m_tkeep,
    output logic                        m_tlast,
    output logic                        m_tuser,
    output logic                        m_tvalid,
    input  logic                        m_tready,
    output byte_count_t                 delivered
);

  localparam int unsigned SkidDepth = 3;
  localparam int unsigned RingBytes = 2 * SlotBytes;
  localparam int unsigned RingWidth = RingBytes * 8;
  localparam int unsigned OffsetWidth = $clog2(SlotBytes);
  localparam int unsigned PointerWidth = $clog2(RingBytes);
  localparam int unsigned FillWidth = PointerWidth + 1;
  localparam int unsigned EndDepth = 3;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned CountWidth = $bits(byte_count_t);
  localparam logic [FillWidth-1:0] BeatFill = FillWidth'(SlotBytes);
  localparam logic [FillWidth-1:0] RingFill = FillWidth'(RingBytes);

  typedef struct packed {
    logic                 cut;
    logic                 has_end;
    logic [5:0]           end_pos;
    logic [5:0]           count_m1;
    logic [SlotWidth-1:0] data;
  } skid_t;

  typedef struct packed {
    logic                    cut;
    logic [PointerWidth-1:0] pos;
  } end_mark_t;

  typedef struct packed {
    logic                  last;
    logic                  user;
    logic [CountWidth-1:0] count;
    logic [SlotWidth-1:0]  data;
  } out_beat_t;

  function automatic logic [SlotWidth-1:0] rotate_left(input logic [SlotWidth-1:0] value,
                                                       input logic [OffsetWidth-1:0] amount);
    logic [SlotWidth-1:0] result;
    result = value;
    for (int stage = 0; stage < OffsetWidth; stage++) begin
      if (amount[stage]) begin
        result = (result << (8 * (1 << stage))) | (result >> (SlotWidth - 8 * (1 << stage)));
      end
    end
    return result;
  endfunction

  function automatic logic [SlotWidth-1:0] rotate_right(input logic [SlotWidth-1:0] value,
                                                        input logic [OffsetWidth-1:0] amount);
    logic [SlotWidth-1:0] result;
    result = value;
    for (int stage = 0; stage < OffsetWidth; stage++) begin
      if (amount[stage]) begin
        result = (result >> (8 * (1 << stage))) | (result << (SlotWidth - 8 * (1 << stage)));
      end
    end
    return result;
  endfunction

  function automatic logic [CellBytes-1:0] first_bytes(input logic [FillWidth-1:0] count);
    logic [CellBytes-1:0] bytes;
    for (int k = 0; k < CellBytes; k++) begin
      bytes[k] = k < int'(count);
    end
    return bytes;
  endfunction

  function automatic logic [SlotWidth-1:0] byte_mask(input logic [CellBytes-1:0] bytes);
    logic [SlotWidth-1:0] mask;
    for (int k = 0; k < CellBytes; k++) begin
      mask[8*k+:8] = {8{bytes[k]}};
    end
    return mask;
  endfunction

  // Skid
  skid_t skid_in;
  skid_t head;
  logic [$clog2(SkidDepth+1)-1:0] skid_count;
  logic skid_pop;
  logic cut_pending;

  assign skid_in = '{
          cut: fetch_cut,
          has_end: fetch_has_end,
          end_pos: fetch_end_pos,
          count_m1: fetch_count_m1,
          data: fetch_data
      };

  kor_class_fifo #(
      .Width($bits(skid_t)),
      .Depth(SkidDepth)
  ) u_skid (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (1'b0),
      .push        (fetch_valid),
      .push_data   (skid_in),
      .pop         (skid_pop),
      .replace     (1'b0),
      .replace_data('0),
      .head        (head),
      .count       (skid_count)
  );

  assign fetch_ready = !cut_pending && (skid_count + ($bits(
      skid_count
  ))'(fetch_valid)) < ($bits(
      skid_count
  ))'(SkidDepth);

  // Ring state
  logic [RingWidth-1:0] ring;
  logic [PointerWidth-1:0] write_ptr;
  logic [PointerWidth-1:0] read_ptr;
  logic [FillWidth-1:0] fill;
  logic tail_open;
  logic close_empty;
  end_mark_t end_marks[EndDepth];
  logic [$clog2(EndDepth+1)-1:0] end_count;

  // Ring read and write decisions
  logic out_load;
  logic [$clog2(OutDepth+1)-1:0] out_count_q;
  logic [PointerWidth-1:0] end_offset;
  logic [FillWidth-1:0] end_distance;
  logic end_in_beat;
  logic emit;
  logic emit_end;
  logic emit_full;
  logic emit_last;
  logic emit_user;
  logic [FillWidth-1:0] emit_count;
  logic [SlotWidth-1:0] window;
  logic [SlotWidth-1:0] read_bytes;
  logic apply_cut;

  // Ring write
  logic [FillWidth-1:0] head_count;
  logic [FillWidth-1:0] fill_head;
  logic [FillWidth-1:0] fill_head_end;
  logic room_idle;
  logic room_end;
  logic room_full;
  logic ring_room;
  logic ring_write;
  logic [SlotWidth-1:0] write_bytes;
  logic [RingBytes-1:0] write_enable;
  logic [2*RingBytes-1:0] enable_doubled;

  // The room test is made for each way the read can go, with the fill and the head slot summed
  // from registers, so that the end-mark subtract is the only arithmetic ahead of ring_write.
  // A full 64-byte read always leaves room, because the fill never exceeds the ring.
  assign head_count = FillWidth'(head.count_m1) + 1'b1;
  assign fill_head = fill + head_count;
  assign fill_head_end = fill_head - FillWidth'(end_offset);
  assign room_idle = fill_head <= RingFill;
  assign room_end = fill_head_end <= RingFill + 1'b1;
  assign room_full = fill_head <= RingFill + BeatFill;
  assign ring_room = emit_end ? room_end : (emit_full ? room_full : room_idle);
  assign ring_write = skid_count != '0 && ring_room && end_count <= 1;
  assign skid_pop = ring_write;
  assign write_bytes = rotate_left(head.data, write_ptr[OffsetWidth-1:0]);
  assign enable_doubled = {RingBytes'(0), RingBytes'(first_bytes(head_count))} << write_ptr;
  assign write_enable = enable_doubled[RingBytes-1:0] | enable_doubled[2*RingBytes-1:RingBytes];

  always_ff @(posedge clk) begin
    for (int r = 0; r < RingBytes; r++) begin
      if (ring_write && write_enable[r]) begin
        ring[8*r+:8] <= write_bytes[8*(r%SlotBytes)+:8];
      end
    end
  end

  // Ring read
  assign out_load = out_count_q < ($bits(out_count_q))'(OutDepth);
  assign end_offset = end_marks[0].pos - read_ptr;
  assign end_distance = FillWidth'(end_offset) + 1'b1;
  assign end_in_beat = end_count != '0 && !end_offset[PointerWidth-1];

  always_comb begin
    emit = 1'b0;
    emit_end = 1'b0;
    emit_full = 1'b0;
    emit_last = 1'b0;
    emit_user = 1'b0;
    emit_count = '0;
    if (out_load && !apply_cut) begin
      if (close_empty) begin
        emit = 1'b1;
        emit_last = 1'b1;
        emit_user = 1'b1;
      end else if (end_in_beat) begin
        emit = 1'b1;
        emit_end = 1'b1;
        emit_last = 1'b1;
        emit_user = end_marks[0].cut;
        emit_count = end_distance;
      end else if (end_count != '0 || fill >= BeatFill) begin
        emit = 1'b1;
        emit_full = 1'b1;
        emit_count = BeatFill;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < SlotBytes; j++) begin
      if (read_ptr[PointerWidth-1] ^ (j < int'(read_ptr[OffsetWidth-1:0]))) begin
        window[8*j+:8] = ring[8*(j+SlotBytes)+:8];
      end else begin
        window[8*j+:8] = ring[8*j+:8];
      end
    end
  end

  assign read_bytes = rotate_right(window, read_ptr[OffsetWidth-1:0]);

  // A late cut is applied once every slot fetched before the flush has reached the ring. That
  // cycle reads nothing, so the ring fill seen here is final.
  assign apply_cut = cut_pending && skid_count == '0 && !fetch_valid && end_count != ($bits(
      end_count
  ))'(EndDepth);

  // Pointers, fill and end marks
  logic [FillWidth-1:0] fill_drained;
  logic [FillWidth-1:0] fill_refilled;
  logic [FillWidth-1:0] fill_next;

  always_comb begin
    if (emit_end) begin
      fill_drained  = fill - end_distance;
      fill_refilled = fill_head_end - 1'b1;
    end else if (emit_full) begin
      fill_drained  = fill - BeatFill;
      fill_refilled = fill_head - BeatFill;
    end else begin
      fill_drained  = fill;
      fill_refilled = fill_head;
    end
  end

  assign fill_next = ring_write ? fill_refilled : fill_drained;

  logic end_pop;
  logic [1:0] end_push_count;
  end_mark_t end_push[2];

  always_comb begin
    end_pop = emit && emit_last && !close_empty;
    end_push_count = '0;
    end_push[0] = '0;
    end_push[1] = '0;
    if (ring_write && head.has_end) begin
      end_push[0] = '{cut: 1'b0, pos: write_ptr + PointerWidth'(head.end_pos)};
      end_push_count = 2'd1;
    end
    if (ring_write && head.cut) begin
      end_push[end_push_count[0]] = '{cut: 1'b1, pos: write_ptr + PointerWidth'(head.count_m1)};
      end_push_count = end_push_count + 1'b1;
    end
    if (apply_cut && tail_open && fill != '0) begin
      end_push[0] = '{cut: 1'b1, pos: write_ptr - 1'b1};
      end_push_count = 2'd1;
    end
  end

  logic [$clog2(EndDepth+1)-1:0] end_kept;
  end_mark_t end_next[EndDepth];

  assign end_kept = end_count - ($bits(end_count))'(end_pop);

  always_comb begin
    for (int e = 0; e < EndDepth; e++) begin
      if (e >= int'(end_kept)) begin
        end_next[e] = (e == int'(end_kept)) ? end_push[0] : end_push[1];
      end else if (end_pop && e + 1 < EndDepth) begin
        end_next[e] = end_marks[(e+1)%EndDepth];
      end else begin
        end_next[e] = end_marks[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_count <= '0;
      for (int e = 0; e < EndDepth; e++) begin
        end_marks[e] <= '0;
      end
    end else begin
      for (int e = 0; e < EndDepth; e++) begin
        end_marks[e] <= end_next[e];
      end
      end_count <= end_kept + ($bits(end_count))'(end_push_count);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr   <= '0;
      read_ptr    <= '0;
      fill        <= '0;
      tail_open   <= 1'b0;
      close_empty <= 1'b0;
      cut_pending <= 1'b0;
    end else begin
      if (ring_write) begin
        write_ptr <= write_ptr + PointerWidth'(head_count);
        tail_open <= !head.cut && (!head.has_end || head.end_pos != head.count_m1);
      end
      if (emit_end) begin
        read_ptr <= end_marks[0].pos + 1'b1;
      end else if (emit_full) begin
        read_ptr <= read_ptr + PointerWidth'(BeatFill);
      end
      fill <= fill_next;
      if (late_cut) begin
        cut_pending <= 1'b1;
      end else if (apply_cut) begin
        cut_pending <= 1'b0;
        tail_open   <= 1'b0;
        close_empty <= tail_open && fill == '0;
      end else if (emit && close_empty) begin
        close_empty <= 1'b0;
      end
    end
  end

  // Output queue
  out_beat_t out_in;
  out_beat_t out_head;
  logic out_pop;

  assign out_in = '{
          last: emit_last,
          user: emit_user,
          count: CountWidth'(emit_count),
          data: read_bytes & byte_mask(first_bytes(emit_count))
      };
  assign out_pop = m_tvalid && m_tready;

  kor_class_fifo #(
      .Width($bits(out_beat_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (1'b0),
      .push        (emit),
      .push_data   (out_in),
      .pop         (out_pop),
      .replace     (1'b0),
      .replace_data('0),
      .head        (out_head),
      .count       (out_count_q)
  );

  assign m_tvalid = rst_n && out_count_q != '0;
  assign m_tdata  = out_head.data;
  assign m_tkeep  = first_bytes(FillWidth'(out_head.count));
  // The queue entries are not reset, so the flags are gated to be low without a beat
  assign m_tlast  = m_tvalid && out_head.last;
  assign m_tuser  = m_tvalid && out_head.user;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered <= '0;
    end else begin
      delivered <= out_pop ? out_head.count : '0;
    end
  end

endmodule
