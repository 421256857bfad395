// CRC-64/XZ update over a whole block of bytes, one XOR tree per output bit

module kor_plink_crc64 #(
    parameter int unsigned DataBytes = 64
) (
    input  logic [           63:0] state,
    input  logic [DataBytes*8-1:0] data,
    output logic [           63:0] next
);

  localparam int unsigned Width = 64;
  localparam int unsigned DataBits = DataBytes * 8;

  // ECMA-182 polynomial 0x42F0E1EBA9EA3693, bit-reversed for the LSB-first register
  localparam logic [Width-1:0] Poly = 64'hC96C_5795_D787_0F42;

  // Output bit k of a zero state is the XOR of the data bits whose column has bit k set. We
  // build the columns from the last data bit backwards, one register shift each, which keeps
  // elaboration linear in the block size.
  function automatic logic [DataBits-1:0] build_row(input logic [5:0] k);
    logic [   Width-1:0] column;
    logic [DataBits-1:0] row;
    column = Poly;
    for (int i = DataBits - 1; i >= 0; i--) begin
      row[i] = column[k];
      column = (column >> 1) ^ (column[0] ? Poly : '0);
    end
    return row;
  endfunction

  // A reflected CRC register enters the division exactly like the first 64 data bits, so we
  // fold the state into them and share the data trees. Blocks are therefore 8 bytes or more.
  logic [DataBits-1:0] merged;

  always_comb begin
    merged = data;
    merged[Width-1:0] = data[Width-1:0] ^ state;
  end

  for (genvar k = 0; k < Width; k++) begin : g_bit
    localparam logic [DataBits-1:0] Row = build_row(k);
    assign next[k] = ^(Row & merged);
  end

endmodule
