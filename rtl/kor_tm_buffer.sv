// Data banks of the shared buffer. Each of the four banks does the read when the reader's
// registered address falls in it, and otherwise the write of the port whose granted unit is
// in it. The buffer manager never grants two ports one bank or a port the read bank, so no
// access is ever refused here. Read data come from the RAM output register of the bank read in
// the previous cycle.

module kor_tm_buffer (
    input logic                 clk,
    input logic                 rst_n,
          kor_tm_write_if.sink  write0,
          kor_tm_write_if.sink  write1,
          kor_tm_read_if.buffer read
);

  import kor_tm_pkg::*;

  logic       [NumBanks-1:0] read_hit;
  logic       [NumBanks-1:0] write0_hit;
  logic       [NumBanks-1:0] write1_hit;
  logic       [NumBanks-1:0] bank_en;
  logic       [NumBanks-1:0] bank_we;
  row_t                      bank_addr   [NumBanks];
  unit_data_t                bank_wdata  [NumBanks];
  unit_data_t                bank_rdata  [NumBanks];
  bank_t                     read_bank_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign read_hit[b]   = read.valid && bank_of(read.unit) == bank_t'(b);
    assign write0_hit[b] = write0.valid && bank_of(write0.unit) == bank_t'(b);
    assign write1_hit[b] = write1.valid && bank_of(write1.unit) == bank_t'(b);
    assign bank_en[b]    = read_hit[b] || write0_hit[b] || write1_hit[b];
    assign bank_we[b]    = !read_hit[b];

    // Access select, read first
    always_comb begin
      bank_addr[b]  = row_of(write1.unit);
      bank_wdata[b] = write1.data;
      if (write0_hit[b]) begin
        bank_addr[b]  = row_of(write0.unit);
        bank_wdata[b] = write0.data;
      end
      if (read_hit[b]) begin
        bank_addr[b] = row_of(read.unit);
      end
    end

    kor_ram_1rw #(
        .Depth(BankUnits),
        .Width(UnitWidth)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // Read data steering
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_bank_q <= '0;
    end else if (read.valid) begin
      read_bank_q <= bank_of(read.unit);
    end
  end

  assign read.data = bank_rdata[read_bank_q];

endmodule
