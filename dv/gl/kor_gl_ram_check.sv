// Random and directed checks of one fakeram7 model against a plain array

module kor_gl_ram_check #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    parameter int unsigned Cycles = 4000,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  logic                 ce;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] rdata;
  logic [    Width-1:0] expected;
  logic [    Width-1:0] reference[Depth];

  if (Depth == 128 && Width == 64) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  // Expected behaviour from the Liberty: inputs are taken at the rising edge, read data
  // appears after that edge and holds without ce_in, and a write leaves it undefined.
  task automatic clock_reference();
    if (ce === 1'b1 && we === 1'b1) begin
      expected = 'x;
      reference[addr] = wdata;
    end else if (ce === 1'b1) begin
      expected = reference[addr];
    end
  endtask

  task automatic compare(input string what);
    checks++;
    if (rdata !== expected) begin
      errors++;
      $error("%m: %s: rd_out %h, expected %h", what, rdata, expected);
    end
  endtask

  task automatic cycle();
    #0.5;
    compare("before the edge");
    @(posedge clk);
    clock_reference();
    @(negedge clk);
    compare("after the edge");
  endtask

  initial begin
    done = 1'b0;
    checks = 0;
    errors = 0;
    expected = 'x;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    @(negedge clk);

    // A word never written reads unknown
    ce   = 1'b1;
    addr = AddrWidth'(9);
    cycle();

    // Random reads and writes
    for (int step = 0; step < Cycles; step++) begin
      ce = ($urandom_range(3) != 0);
      we = ($urandom_range(1) == 0);
      addr = AddrWidth'($urandom_range(Depth - 1));
      wdata = random_word();
      cycle();
    end

    // An unknown enable leaves the read data unknown
    ce = 1'bx;
    we = 1'b0;
    @(posedge clk);
    @(negedge clk);
    checks++;
    if (!$isunknown(rdata)) begin
      errors++;
      $error("%m: rd_out known after a cycle with unknown ce_in");
    end

    done = 1'b1;
  end

endmodule
