// Random and directed checks of the fakeram7_128x64 model against a plain array

module kor_gl_ram_check #(
    parameter int unsigned Cycles = 4000
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int unsigned Depth = 128;
  localparam int unsigned Width = 64;
  localparam int unsigned AddrWidth = $clog2(Depth);

  logic                 ce;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] rdata;
  logic [    Width-1:0] expected;
  logic [    Width-1:0] reference[Depth];

  fakeram7_128x64 u_macro (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
  );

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
      wdata = {$urandom(), $urandom()};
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
