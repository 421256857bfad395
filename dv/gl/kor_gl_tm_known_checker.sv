// Every control output of the traffic manager netlist known in every cycle after reset

module kor_gl_tm_known_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic         s_in0_tready,
    input logic         s_in1_tready,
    input logic         m_out0_tvalid,
    input logic         m_out0_tlast,
    input logic [  2:0] m_out0_tuser,
    input logic [ 63:0] m_out0_tkeep,
    input logic [511:0] m_out0_tdata,
    input logic         m_out1_tvalid,
    input logic         m_out1_tlast,
    input logic [  2:0] m_out1_tuser,
    input logic [ 63:0] m_out1_tkeep,
    input logic [511:0] m_out1_tdata,
    input logic [  7:0] pause_out0,
    input logic [  7:0] pause_out1,
    input logic         pready,
    input logic         pslverr,
    input logic [ 31:0] prdata,
    input logic         irq
);

  localparam int unsigned BeatBytes = 64;

  logic [1:0] readies;
  logic [4:0] out0_flags;
  logic [4:0] out1_flags;
  logic [15:0] pauses;
  logic [2:0] apb_flags;
  logic [27:0] control;
  logic read_access;
  int unsigned cycles_checked;
  int unsigned unknown_cycles;
  int unsigned data_unknown_cycles;
  logic unknown_at_start;

  assign readies = {s_in1_tready, s_in0_tready};
  assign out0_flags = {m_out0_tuser, m_out0_tlast, m_out0_tvalid};
  assign out1_flags = {m_out1_tuser, m_out1_tlast, m_out1_tvalid};
  assign pauses = {pause_out1, pause_out0};
  assign apb_flags = {irq, pslverr, pready};
  assign control = {readies, out0_flags, out1_flags, pauses, apb_flags};
  assign read_access = psel && penable && !pwrite;

  // Bytes of a beat that tkeep enables
  function automatic bit beat_known(input logic [63:0] keep, input logic [511:0] data);
    if ($isunknown(keep)) return 1'b0;
    for (int byte_index = 0; byte_index < BeatBytes; byte_index++) begin
      if (keep[byte_index] && $isunknown(data[8*byte_index+:8])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Start state
  // The outputs are sampled before the first clock edge to show that the netlist starts from
  // unknown values and not from a drawn start state.
  initial begin
    cycles_checked = 0;
    unknown_cycles = 0;
    data_unknown_cycles = 0;
    #1;
    unknown_at_start = $isunknown({control, prdata});
  end

  // Cycle counts
  // Unknown data outputs are only counted here, because outside a beat or a read they carry
  // no value. The assertions below cover them where they do.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      cycles_checked <= cycles_checked + 1;
      if ($isunknown($sampled(control))) begin
        unknown_cycles <= unknown_cycles + 1;
      end
      if ($isunknown(
              $sampled({m_out0_tdata, m_out0_tkeep, m_out1_tdata, m_out1_tkeep, prdata})
          )) begin
        data_unknown_cycles <= data_unknown_cycles + 1;
      end
    end
  end

  // Control outputs
  ready_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(readies))
  else $error("s_in1, s_in0 tready %b", $sampled(readies));

  out0_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(out0_flags))
  else $error("m_out0 tuser, tlast, tvalid %b", $sampled(out0_flags));

  out1_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(out1_flags))
  else $error("m_out1 tuser, tlast, tvalid %b", $sampled(out1_flags));

  pause_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(pauses))
  else $error("pause_out1, pause_out0 %b", $sampled(pauses));

  apb_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(apb_flags))
  else $error("irq, pslverr, pready %b", $sampled(apb_flags));

  // Data that a beat or a read qualifies
  out0_beat_known :
  assert property (@(posedge clk) rst_n && m_out0_tvalid |-> beat_known(m_out0_tkeep, m_out0_tdata))
  else $error("m_out0 beat with unknown tkeep or enabled bytes, tkeep %h", $sampled(m_out0_tkeep));

  out1_beat_known :
  assert property (@(posedge clk) rst_n && m_out1_tvalid |-> beat_known(m_out1_tkeep, m_out1_tdata))
  else $error("m_out1 beat with unknown tkeep or enabled bytes, tkeep %h", $sampled(m_out1_tkeep));

  read_data_known :
  assert property (@(posedge clk) rst_n && read_access |-> !$isunknown(prdata))
  else $error("prdata %h in a read access", $sampled(prdata));

  final begin
    $display("known outputs of the manager: %0d cycles checked after reset, %0d with an unknown",
             cycles_checked, unknown_cycles);
    $display("tdata, tkeep or prdata unknown in %0d of those cycles", data_unknown_cycles);
  end

endmodule

bind kor_tm_tb_top kor_gl_tm_known_checker u_known_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .s_in0_tready (s_in0_tready),
    .s_in1_tready (s_in1_tready),
    .m_out0_tvalid(m_out0_tvalid),
    .m_out0_tlast (m_out0_tlast),
    .m_out0_tuser (m_out0_tuser),
    .m_out0_tkeep (m_out0_tkeep),
    .m_out0_tdata (m_out0_tdata),
    .m_out1_tvalid(m_out1_tvalid),
    .m_out1_tlast (m_out1_tlast),
    .m_out1_tuser (m_out1_tuser),
    .m_out1_tkeep (m_out1_tkeep),
    .m_out1_tdata (m_out1_tdata),
    .pause_out0   (pause_out0),
    .pause_out1   (pause_out1),
    .pready       (pready),
    .pslverr      (pslverr),
    .prdata       (prdata),
    .irq          (irq)
);
