// Unit testbench of kor_plink_fec_dec against the flits and results of kor_plink_fec_vectors.py

module kor_plink_fec_tb;

  import kor_plink_pkg::*;

  localparam int MaxFlits = 16384;
  localparam int Latency = 3;
  localparam int GapCycles = 3;
  localparam int ResetCycles = 2;
  localparam int ReportLimit = 20;
  localparam int NumCategories = 9;
  localparam int CountWidth = 4;
  localparam int WatchdogCycles = MaxFlits * (PlBeats + 8);

  localparam int EventNone = 0;
  localparam int EventCut = 1;
  localparam int EventFlush = 2;
  localparam int EventReset = 3;
  localparam int EventPause = 4;

  typedef struct packed {
    logic [4:0]                         category;
    logic [1:0]                         event_beat;
    logic [2:0]                         event_kind;
    logic                               delivered;
    logic                               fec_ok;
    logic [PlLanes-1:0][CountWidth-1:0] corrected;
    logic [CountWidth-1:0]              uncorrectable;
  } vector_record_t;

  string category_names[NumCategories] = '{
      "clean",
      "single",
      "value",
      "double",
      "mixed",
      "burst57",
      "burst",
      "tail",
      "dropped"
  };

  logic clk;
  logic rst_n;

  kor_plink_beat_if beat ();
  kor_plink_rxflit_if flit ();
  kor_plink_fec_stat_if stat ();
  kor_plink_link_if link ();

  kor_plink_fec_dec u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .beat (beat),
      .flit (flit),
      .stat (stat),
      .link (link)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Vectors
  pl_beat_t                            beat_memory     [MaxFlits*PlBeats];
  logic           [PlContentWidth-1:0] content_memory  [        MaxFlits];
  vector_record_t                      record_memory   [        MaxFlits];
  logic           [              31:0] count_memory    [               1];
  int                                  flit_count;

  // Results
  int                                  errors;
  int                                  cycle;
  int                                  delivered;
  int                                  checked         [   NumCategories];
  int                                  corrected_bytes;
  int                                  lost_codewords;
  int                                  dropped;

  // Flits sent whose result is due, with the cycle of their last beat
  int                                  pending_flit    [               $];
  int                                  pending_cycle   [               $];
  logic                                mark_last_beat;
  int                                  marked_flit;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "kor_plink_fec_tb: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void mismatch(string text);
    errors++;
    if (errors <= ReportLimit) $error("kor_plink_fec_tb: %s", text);
  endfunction

  // Driver
  task automatic idle_beat();
    beat.valid <= 1'b0;
    beat.index <= '0;
    beat.data <= '0;
    link.rx_flit_mode <= 1'b0;
    link.flush <= 1'b0;
    mark_last_beat <= 1'b0;
  endtask

  task automatic drive_beat(int index, int k, bit last);
    beat.valid <= 1'b1;
    beat.index <= 2'(k);
    beat.data <= beat_memory[PlBeats*index+k];
    link.rx_flit_mode <= 1'b1;
    link.flush <= 1'b0;
    mark_last_beat <= last;
    marked_flit <= index;
  endtask

  task automatic send_flit(int index);
    vector_record_t record = record_memory[index];
    int event_kind = int'(record.event_kind);
    for (int k = 0; k < PlBeats; k++) begin
      if (event_kind != EventNone && k == int'(record.event_beat)) begin
        case (event_kind)
          EventFlush: begin
            drive_beat(index, k, 1'b0);
            link.flush <= 1'b1;
          end
          EventReset: begin
            idle_beat();
            rst_n <= 1'b0;
          end
          EventCut, EventPause: idle_beat();
          default: ;
        endcase
        @(posedge clk);
        idle_beat();
        repeat ((event_kind == EventReset ? ResetCycles : GapCycles) - 1) @(posedge clk);
        rst_n <= 1'b1;
        if (event_kind != EventPause) return;
      end
      drive_beat(index, k, k == PlBeats - 1 && record.delivered);
      @(posedge clk);
    end
  endtask

  // Monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (mark_last_beat) begin
      pending_flit.push_back(marked_flit);
      pending_cycle.push_back(cycle);
    end
    if (rst_n && flit.valid) begin
      check_flit();
    end
  end

  task automatic check_flit();
    int index;
    int sent_cycle;
    vector_record_t record;
    if (pending_flit.size() == 0) begin
      mismatch($sformatf("cycle %0d: corrected flit with none due", cycle));
      return;
    end
    index = pending_flit.pop_front();
    sent_cycle = pending_cycle.pop_front();
    record = record_memory[index];
    delivered++;
    checked[int'(record.category)]++;
    if (cycle - sent_cycle != Latency) begin
      mismatch($sformatf(
               "flit %0d left %0d cycles after its last beat, not %0d",
               index,
               cycle - sent_cycle,
               Latency
               ));
    end
    if (flit.content !== content_memory[index]) begin
      for (int b = 0; b < PlContentBytes; b++) begin
        if (flit.content[8*b+:8] !== content_memory[index][8*b+:8]) begin
          mismatch($sformatf(
                   "flit %0d (%s) content byte %0d is %02x, expected %02x",
                   index,
                   category_names[int'(record.category)],
                   b,
                   flit.content[8*b+:8],
                   content_memory[index][8*b+:8]
                   ));
          break;
        end
      end
    end
    if (flit.fec_ok !== record.fec_ok) begin
      mismatch($sformatf(
               "flit %0d (%s) fec_ok %0b, expected %0b",
               index,
               category_names[int'(record.category)],
               flit.fec_ok,
               record.fec_ok
               ));
    end
    if (!stat.valid) begin
      mismatch($sformatf("flit %0d without its statistics", index));
    end
    if (stat.corrected !== record.corrected || stat.uncorrectable !== record.uncorrectable) begin
      mismatch($sformatf(
               "flit %0d (%s) corrected %h lost %0d, expected %h and %0d",
               index,
               category_names[int'(record.category)],
               stat.corrected,
               stat.uncorrectable,
               record.corrected,
               record.uncorrectable
               ));
    end
    for (int lane = 0; lane < PlLanes; lane++) corrected_bytes += int'(record.corrected[lane]);
    lost_codewords += int'(record.uncorrectable);
  endtask

  // Stream
  initial begin
    string vector_dir;
    string summary;
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "kor_plink_fec_tb: no +vectors=DIR given");
    end
    $readmemh({vector_dir, "/fec_count.hex"}, count_memory);
    flit_count = int'(count_memory[0]);
    if (flit_count <= 0 || flit_count > MaxFlits) begin
      $fatal(1, "kor_plink_fec_tb: %0d flits in %s", flit_count, vector_dir);
    end
    $readmemh({vector_dir, "/fec_beats.hex"}, beat_memory, 0, PlBeats * flit_count - 1);
    $readmemh({vector_dir, "/fec_content.hex"}, content_memory, 0, flit_count - 1);
    $readmemh({vector_dir, "/fec_records.hex"}, record_memory, 0, flit_count - 1);

    errors = 0;
    cycle = 0;
    delivered = 0;
    corrected_bytes = 0;
    lost_codewords = 0;
    dropped = 0;
    foreach (checked[c]) checked[c] = 0;
    marked_flit = 0;
    rst_n = 1'b0;
    idle_beat();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // The first flit starts in the first cycle after reset
    for (int index = 0; index < flit_count; index++) begin
      send_flit(index);
      if (!record_memory[index].delivered) dropped++;
    end
    idle_beat();
    repeat (Latency + 4) @(posedge clk);

    if (pending_flit.size() != 0) begin
      mismatch($sformatf("%0d flits never left the decoder", pending_flit.size()));
    end
    if (delivered + dropped != flit_count) begin
      mismatch($sformatf(
               "%0d flits delivered and %0d dropped of %0d", delivered, dropped, flit_count));
    end
    summary = "";
    for (int c = 0; c < NumCategories - 1; c++) begin
      summary = {summary, $sformatf("%0d %s, ", checked[c], category_names[c])};
    end
    summary = $sformatf("%0d flits checked (%s%0d dropped unseen)", delivered, summary, dropped);
    summary = {
      summary,
      $sformatf(
          ", %0d bytes corrected, %0d codewords uncorrectable", corrected_bytes, lost_codewords
      )
    };
    $display("kor_plink_fec_tb: %s, latency %0d, %0d errors: %s", summary, Latency, errors,
             errors == 0 ? "PASS" : "FAIL");
    $finish;
  end

endmodule
