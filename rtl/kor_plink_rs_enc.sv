// Check symbols of one RS(40,38) codeword over GF(2^8), as a constant XOR matrix

module kor_plink_rs_enc
  import kor_plink_pkg::*;
(
    input  logic [PlDataSymbols-1:0][7:0] data,
    output logic [              1:0][7:0] check
);

  localparam int unsigned DataBits = PlDataSymbols * 8;

  function automatic logic [7:0] gf_mul(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] product;
    logic [7:0] shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product = product ^ shifted;
      shifted = shifted[7] ? (shifted << 1) ^ PlFieldPoly[7:0] : shifted << 1;
    end
    return product;
  endfunction

  // Symbol i stands for x^(39 - i), and the check symbols are the remainder r1 x + r0 of the
  // data modulo g(x) = x^2 + 3x + 2. We walk x^n mod g(x) = a x + b up from x^2, where
  // x^(n+1) = (3a + b) x + 2a, and keep a for symbol 38 and b for symbol 39.
  function automatic logic [7:0] coefficient(input int unsigned symbol, input int unsigned part);
    logic [7:0] a;
    logic [7:0] b;
    logic [7:0] a_next;
    a = 8'd3;
    b = 8'd2;
    for (int unsigned n = 2; n < PlCodewordSymbols - 1 - symbol; n++) begin
      a_next = gf_mul(a, 8'd3) ^ b;
      b = gf_mul(a, 8'd2);
      a = a_next;
    end
    return (part == 0) ? a : b;
  endfunction

  // Bit k of a check symbol is the XOR of the data bits j of symbol i for which
  // coefficient * 2^j has bit k set
  function automatic logic [DataBits-1:0] build_row(input int unsigned part, input logic [2:0] k);
    logic [DataBits-1:0] row;
    logic [7:0] factor;
    logic [7:0] weight;
    for (int unsigned i = 0; i < PlDataSymbols; i++) begin
      factor = coefficient(i, part);
      for (int unsigned j = 0; j < 8; j++) begin
        weight = gf_mul(factor, 8'(1 << j));
        row[8*i+j] = weight[k];
      end
    end
    return row;
  endfunction

  for (genvar p = 0; p < 2; p++) begin : g_check
    for (genvar k = 0; k < 8; k++) begin : g_bit
      localparam logic [DataBits-1:0] Row = build_row(p, k);
      assign check[p][k] = ^(Row & data);
    end
  end

endmodule
