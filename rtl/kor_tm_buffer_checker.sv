// Bank access rules of the data buffer

module kor_tm_buffer_checker (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         write0_valid,
    input kor_tm_pkg::unit_t                            write0_unit,
    input logic                                         write1_valid,
    input kor_tm_pkg::unit_t                            write1_unit,
    input logic                                         read_valid,
    input kor_tm_pkg::unit_t                            read_unit,
    input logic              [kor_tm_pkg::NumBanks-1:0] bank_en,
    input logic              [kor_tm_pkg::NumBanks-1:0] bank_we,
    input kor_tm_pkg::row_t                             bank_addr   [kor_tm_pkg::NumBanks]
);

  import kor_tm_pkg::*;

  no_two_writers_in_a_bank :
  assert property (@(posedge clk) disable iff (!rst_n) write0_valid && write1_valid |-> bank_of(
      write0_unit
  ) != bank_of(
      write1_unit
  ))
  else $error("two unit writes in one bank");

  no_write_into_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> (!write0_valid || bank_of(
      write0_unit
  ) != bank_of(
      read_unit
  )) && (!write1_valid || bank_of(
      write1_unit
  ) != bank_of(
      read_unit
  )))
  else $error("unit write into the bank being read");

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic read_here;
    logic write0_here;
    logic write1_here;

    assign read_here   = read_valid && bank_of(read_unit) == bank_t'(b);
    assign write0_here = write0_valid && bank_of(write0_unit) == bank_t'(b);
    assign write1_here = write1_valid && bank_of(write1_unit) == bank_t'(b);

    one_access_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(read_here) + 32'(write0_here) + 32'(write1_here) <= 1)
    else $error("bank %0d asked for more than one access", b);

    access_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_en[b] == (read_here || write0_here || write1_here) &&
        (!bank_en[b] || bank_we[b] == !read_here) &&
        (!read_here || bank_addr[b] == row_of(
        read_unit
    )) && (!write0_here || bank_addr[b] == row_of(
        write0_unit
    )) && (!write1_here || bank_addr[b] == row_of(
        write1_unit
    )))
    else $error("bank %0d does not do the access asked of it", b);
  end

endmodule

bind kor_tm_buffer kor_tm_buffer_checker u_buffer_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .write0_valid(write0.valid),
    .write0_unit (write0.unit),
    .write1_valid(write1.valid),
    .write1_unit (write1.unit),
    .read_valid  (read.valid),
    .read_unit   (read.unit),
    .bank_en     (bank_en),
    .bank_we     (bank_we),
    .bank_addr   (bank_addr)
);
