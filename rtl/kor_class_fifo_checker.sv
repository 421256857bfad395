// Caller rules and entry order of every class FIFO, against a reference queue

module kor_class_fifo_checker #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  push,
    input logic [     Width-1:0] push_data,
    input logic                  pop,
    input logic                  replace,
    input logic [     Width-1:0] replace_data,
    input logic [     Width-1:0] head,
    input logic [CountWidth-1:0] count
);

  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(Depth - 1);

  // Reference queue: every entry pushed since the last clear, oldest at front
  logic [     Width-1:0] expected       [Depth];
  logic [IndexWidth-1:0] expected_front;
  logic [CountWidth-1:0] expected_count;
  logic [IndexWidth-1:0] expected_back;
  logic [     Width-1:0] expected_head;

  always_comb begin
    expected_back = expected_front;
    for (int k = 0; k < Depth; k++) begin
      if (CountWidth'(k) == expected_count) begin
        expected_back = (int'(expected_front) + k >= Depth) ?
            IndexWidth'(int'(expected_front) + k - Depth) : IndexWidth'(int'(expected_front) + k);
      end
    end
    expected_head = '0;
    for (int k = 0; k < Depth; k++) begin
      if (expected_front == IndexWidth'(k)) begin
        expected_head = expected[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      expected_front <= '0;
      expected_count <= '0;
    end else begin
      for (int k = 0; k < Depth; k++) begin
        if (replace && expected_front == IndexWidth'(k)) begin
          expected[k] <= replace_data;
        end
        if (push && expected_back == IndexWidth'(k)) begin
          expected[k] <= push_data;
        end
      end
      if (pop) begin
        expected_front <= (expected_front == LastIndex) ? '0 : expected_front + 1'b1;
      end
      expected_count <= expected_count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Caller rules, which the FIFO proof assumes
  push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> count < CountWidth'(Depth))
  else $error("push into a full class FIFO");

  pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else $error("pop from an empty class FIFO");

  replace_kept :
  assert property (@(posedge clk) disable iff (!rst_n) replace |-> !pop && count != '0)
  else $error("class FIFO head replaced while popped or empty");

  // Order and occupancy. Entries are compared four-state, because a FIFO may carry bytes that
  // its writer never drove.
  count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count == expected_count)
  else $error("class FIFO count %0d, expected %0d", count, expected_count);

  head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) expected_count != '0 |-> head === expected_head)
  else $error("class FIFO head is not the oldest entry pushed");

endmodule

bind kor_class_fifo kor_class_fifo_checker #(
    .Width(Width),
    .Depth(Depth)
) u_class_fifo_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .push        (push),
    .push_data   (push_data),
    .pop         (pop),
    .replace     (replace),
    .replace_data(replace_data),
    .head        (head),
    .count       (count)
);
