// First set bit of a circular vector at or after a start position

module kor_plink_retry_rx_first #(
    parameter  int unsigned Width      = 128,
    localparam int unsigned IndexWidth = $clog2(Width)
) (
    input  logic [     Width-1:0] bits,
    input  logic [IndexWidth-1:0] start,
    output logic                  found,
    output logic [IndexWidth-1:0] offset
);

  logic [Width-1:0] rotated;

  // Rotate so that the start position is bit 0
  assign rotated = (bits >> start) | (bits << (Width - 32'(start)));

  // Lowest set bit
  always_comb begin
    found  = 1'b0;
    offset = '0;
    for (int k = Width - 1; k >= 0; k--) begin
      if (rotated[k]) begin
        found  = 1'b1;
        offset = IndexWidth'(k);
      end
    end
  end

endmodule
