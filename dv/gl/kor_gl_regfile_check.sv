// Random and directed checks of one fakeregfile model against a plain array

module kor_gl_regfile_check #(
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

  logic                 wen;
  logic [AddrWidth-1:0] waddr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] wmask;
  logic                 ren;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] rdata;
  logic [    Width-1:0] expected;
  logic [    Width-1:0] reference[Depth];

  if (Depth == 128 && Width == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .wclk     (clk),
        .wen_in   (wen),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (wmask),
        .rclk     (clk),
        .ren_in   (ren),
        .raddr_in (raddr),
        .rdata_out(rdata)
    );
  end else begin : g_32x46
    fakeregfile_32x46 u_macro (
        .wclk     (clk),
        .wen_in   (wen),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (wmask),
        .rclk     (clk),
        .ren_in   (ren),
        .raddr_in (raddr),
        .rdata_out(rdata)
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
  // appears after that edge and holds without ren_in, and a read of the word being written
  // is undefined in the written bits.
  task automatic clock_reference();
    if (ren === 1'b1) begin
      for (int bit_index = 0; bit_index < Width; bit_index++) begin
        if (wen === 1'b1 && waddr == raddr && wmask[bit_index]) begin
          expected[bit_index] = 1'bx;
        end else begin
          expected[bit_index] = reference[raddr][bit_index];
        end
      end
    end
    if (wen === 1'b1) begin
      for (int bit_index = 0; bit_index < Width; bit_index++) begin
        if (wmask[bit_index]) reference[waddr][bit_index] = wdata[bit_index];
      end
    end
  endtask

  task automatic compare(input string what);
    checks++;
    if (rdata !== expected) begin
      errors++;
      $error("%m: %s: rdata_out %h, expected %h", what, rdata, expected);
    end
  endtask

  // One cycle: inputs are driven on the falling edge. The output must not follow them before
  // the rising edge, and must show the read after it.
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
    wen = 1'b0;
    ren = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    wmask = '1;
    @(negedge clk);

    // A word never written reads unknown
    ren   = 1'b1;
    raddr = AddrWidth'(3);
    cycle();

    // Random reads and writes, a quarter of them with a partial mask, and reads often aimed
    // at the word being written
    for (int step = 0; step < Cycles; step++) begin
      wen   = ($urandom_range(1) == 0);
      waddr = AddrWidth'($urandom_range(Depth - 1));
      wdata = random_word();
      wmask = ($urandom_range(3) == 0) ? random_word() : '1;
      ren   = ($urandom_range(2) != 0);
      raddr = ($urandom_range(7) == 0) ? waddr : AddrWidth'($urandom_range(Depth - 1));
      cycle();
    end

    // A write with an unknown enable leaves unknown every bit that it would change
    wen = 1'bx;
    waddr = AddrWidth'(5);
    wdata = random_word();
    wmask = '1;
    ren = 1'b0;
    expected = reference[5] ^ wdata;
    @(posedge clk);
    @(negedge clk);
    wen   = 1'b0;
    ren   = 1'b1;
    raddr = AddrWidth'(5);
    @(posedge clk);
    @(negedge clk);
    for (int bit_index = 0; bit_index < Width; bit_index++) begin
      checks++;
      if (expected[bit_index] !== 1'b0 && rdata[bit_index] !== 1'bx) begin
        errors++;
        $error("%m: bit %0d known after a write with unknown enable", bit_index);
      end
    end

    // A write with an unknown address spoils every word in the masked bits
    wen   = 1'b1;
    waddr = 'x;
    wmask = Width'(1);
    ren   = 1'b0;
    @(posedge clk);
    @(negedge clk);
    wen = 1'b0;
    ren = 1'b1;
    for (int address = 0; address < Depth; address += Depth / 4) begin
      raddr = AddrWidth'(address);
      @(posedge clk);
      @(negedge clk);
      checks++;
      if (rdata[0] !== 1'bx) begin
        errors++;
        $error("%m: word %0d bit 0 known after a write to an unknown address", address);
      end
    end

    done = 1'b1;
  end

endmodule
