// Simulation model of the ASAP7 fakeram7_256x256 macro (one port, no write mask)

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned Depth = 256;
  localparam int unsigned Width = 256;

  logic [Width-1:0] words[Depth];
  logic [Width-1:0] write_mask;

  assign write_mask = {Width{ce_in & we_in}};

  // The Liberty times rd_out from the rising clock edge alone and gives it no value in a write
  // cycle, so a write leaves rd_out unknown. A cycle without ce_in holds it. An unknown
  // enable or address spoils every word that the write may have reached.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= $isunknown(addr_in) ? 'x : words[addr_in];
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
    end

    if (write_mask !== '0) begin
      if ($isunknown(addr_in)) begin
        for (int index = 0; index < Depth; index++) begin
          words[index] <= words[index] ^ (write_mask & {Width{1'bx}});
        end
      end else begin
        words[addr_in] <= (wd_in & write_mask) | (words[addr_in] & ~write_mask);
      end
    end
  end

endmodule
