// Simulation model of the ASAP7 fakeregfile_128x64 macro, one read and one masked write port

module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  localparam int unsigned Depth = 128;
  localparam int unsigned Width = 64;

  logic [Width-1:0] words[Depth];
  logic [Width-1:0] write_mask;
  logic [Width-1:0] collision;

  assign write_mask = {Width{wen_in}} & wmask_in;

  // The Liberty does not define a read of the word being written, so the written bits read
  // as unknown. This needs both ports on one clock, as the design connects them.
  always_comb begin
    collision = '0;
    if ($isunknown(raddr_in) || $isunknown(waddr_in) || raddr_in == waddr_in) begin
      collision = write_mask & {Width{1'bx}};
    end
  end

  always @(posedge rclk) begin
    if (wclk !== 1'b1) begin
      $error("%m: rclk and wclk must be one clock");
    end
  end

  // Read port
  // Read data is timed from the rising edge of rclk alone, and a cycle without ren_in holds it.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= $isunknown(raddr_in) ? 'x : (words[raddr_in] ^ collision);
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

  // Write port
  // An unknown enable, mask or address spoils every bit that the write may have reached.
  always @(posedge wclk) begin
    if (write_mask !== '0) begin
      if ($isunknown(waddr_in)) begin
        for (int index = 0; index < Depth; index++) begin
          words[index] <= words[index] ^ (write_mask & {Width{1'bx}});
        end
      end else begin
        words[waddr_in] <= (wdata_in & write_mask) | (words[waddr_in] & ~write_mask);
      end
    end
  end

endmodule
