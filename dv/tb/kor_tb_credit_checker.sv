// Credit loop of one class in one direction, across both adapters

module kor_tb_credit_checker
  import kor_pkg::*;
#(
    parameter int unsigned Pool = 128
) (
    input logic    clk,
    input logic    sender_rst_n,
    input logic    sender_flush,
    input logic    take,
    input credit_t available,
    input logic    receiver_rst_n,
    input logic    receiver_flush,
    input logic    accept,
    input credit_t occupancy
);

  // Slots taken by the sender since its last reset or flush, and slots accepted by the receiver
  // since its own. The difference is the count in flight only while no slot moved between the
  // two restarts, so the check waits for a pair of restarts that leaves both sides quiet.
  logic    sender_restart;
  logic    receiver_restart;
  credit_t taken;
  credit_t received;
  logic    sender_moved;
  logic    receiver_moved;
  logic    counts_paired;

  assign sender_restart   = !sender_rst_n || sender_flush;
  assign receiver_restart = !receiver_rst_n || receiver_flush;

  always_ff @(posedge clk) begin
    if (sender_restart) begin
      taken        <= '0;
      sender_moved <= 1'b0;
    end else if (take) begin
      taken        <= taken + 1'b1;
      sender_moved <= 1'b1;
    end
    if (receiver_restart) begin
      received       <= '0;
      receiver_moved <= 1'b0;
    end else if (accept) begin
      received       <= received + 1'b1;
      receiver_moved <= 1'b1;
    end
    if (sender_restart && receiver_restart) begin
      counts_paired <= 1'b1;
    end else if (sender_restart) begin
      counts_paired <= !receiver_moved;
    end else if (receiver_restart) begin
      counts_paired <= !sender_moved;
    end
  end

  logic [CreditWidth+1:0] committed;

  assign committed = (CreditWidth + 2)'(available) + (CreditWidth + 2)'(credit_t'(taken - received)) +
      (CreditWidth + 2)'(occupancy);

  // Formal twin: the sender's credit, the slots in flight and the slots in the buffer never
  // exceed the pool
  pool_conserved :
  assert property (@(posedge clk) sender_rst_n && receiver_rst_n && counts_paired |->
      committed <= (CreditWidth + 2)'(Pool))
  else $error("credit, slots in flight and buffered slots exceed the pool of %0d", Pool);

endmodule
