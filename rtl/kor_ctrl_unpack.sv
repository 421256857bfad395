// Control egress: fetched slots are sent as 8-byte beats, one message or message part per slot

module kor_ctrl_unpack
  import kor_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          fetch_valid,
    input  logic        [  SlotWidth-1:0] fetch_data,
    input  logic        [            5:0] fetch_count_m1,
    input  logic                          fetch_has_end,
    input  logic                          fetch_cut,
    input  logic                          late_cut,
    output logic                          fetch_ready,
    output logic        [CtrlBytes*8-1:0] m_tdata,
    output logic        [  CtrlBytes-1:0] m_tkeep,
    output logic                          m_tlast,
    output logic                          m_tuser,
    output logic                          m_tvalid,
    input  logic                          m_tready,
    output byte_count_t                   delivered
);

  localparam int unsigned SkidDepth = 3;
  localparam int unsigned WordWidth = CtrlBytes * 8;
  localparam int unsigned IndexWidth = $clog2(SlotBytes / CtrlBytes);
  localparam int unsigned WordCountWidth = $clog2(CtrlBytes + 1);

  typedef struct packed {
    logic                 cut;
    logic                 has_end;
    logic [5:0]           count_m1;
    logic [SlotWidth-1:0] data;
  } skid_t;

  // Skid
  skid_t skid_in;
  skid_t head;
  logic [$clog2(SkidDepth+1)-1:0] skid_count;
  logic skid_pop;
  logic cut_pending;

  assign skid_in = '{
          cut: fetch_cut,
          has_end: fetch_has_end,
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

  // Serializer
  logic [IndexWidth-1:0] word_index;
  logic last_word;
  logic [WordCountWidth-1:0] word_count;
  logic [CtrlBytes-1:0] word_keep;
  logic [WordWidth-1:0] word_data;
  logic out_load;
  logic emit;
  logic tail_open;
  logic close_empty;
  logic apply_cut;

  assign last_word = word_index == head.count_m1[5:3];
  assign word_count = last_word ? WordCountWidth'(head.count_m1[2:0]) + 1'b1
      : WordCountWidth'(CtrlBytes);
  assign word_data = head.data[WordWidth*word_index+:WordWidth];

  always_comb begin
    for (int k = 0; k < CtrlBytes; k++) begin
      word_keep[k] = k < int'(word_count);
    end
  end

  assign out_load = !m_tvalid || m_tready;
  assign apply_cut = cut_pending && skid_count == '0 && !fetch_valid;
  assign emit = out_load && !apply_cut && (close_empty || skid_count != '0);
  assign skid_pop = emit && !close_empty && last_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_index  <= '0;
      tail_open   <= 1'b0;
      close_empty <= 1'b0;
      cut_pending <= 1'b0;
    end else begin
      if (emit && !close_empty) begin
        word_index <= last_word ? '0 : word_index + 1'b1;
      end
      if (skid_pop) begin
        tail_open <= !head.cut && !head.has_end;
      end
      if (late_cut) begin
        cut_pending <= 1'b1;
      end else if (apply_cut) begin
        cut_pending <= 1'b0;
        tail_open   <= 1'b0;
        close_empty <= tail_open;
      end else if (emit && close_empty) begin
        close_empty <= 1'b0;
      end
    end
  end

  // Output register
  logic out_valid;
  logic [WordCountWidth-1:0] out_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (emit) begin
      out_valid <= 1'b1;
    end else if (m_tready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      if (close_empty) begin
        m_tdata   <= '0;
        m_tkeep   <= '0;
        m_tlast   <= 1'b1;
        m_tuser   <= 1'b1;
        out_count <= '0;
      end else begin
        for (int k = 0; k < CtrlBytes; k++) begin
          m_tdata[8*k+:8] <= word_keep[k] ? word_data[8*k+:8] : 8'h00;
        end
        m_tkeep   <= word_keep;
        m_tlast   <= last_word && (head.has_end || head.cut);
        m_tuser   <= last_word && head.cut;
        out_count <= word_count;
      end
    end
    // Of the output register only the flags are reset, so they are known before the first beat
    if (!rst_n) begin
      m_tlast <= 1'b0;
      m_tuser <= 1'b0;
    end
  end

  assign m_tvalid = rst_n && out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered <= '0;
    end else begin
      delivered <= (m_tvalid && m_tready) ? byte_count_t'(out_count) : '0;
    end
  end

endmodule
