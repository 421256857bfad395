// Assertions on the read arbiter: one read a cycle, cell starts and whole cells per port

module kor_tm_read_arb_checker
  import kor_tm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic   [ NumPorts-1:0] grant,
    input logic   [ NumPorts-1:0] room,
    input logic   [ NumPorts-1:0] choice_valid,
    input prio_t                  choice_prio0,
    input prio_t                  choice_prio1,
    input logic   [ NumPorts-1:0] port_start,
    input logic                   start,
    input queue_t                 start_queue,
    input logic   [NumQueues-1:0] queue_ready,
    input unit_t                  start_head,
    input logic                   read_valid,
    input unit_t                  read_unit,
    input logic                   read_last,
    input logic                   read_port,
    input logic                   free_valid,
    input unit_t                  free_unit,
    input logic   [ NumPorts-1:0] charge,
    input logic   [ NumPorts-1:0] arrive,
    input logic   [ NumPorts-1:0] cursor_valid
);

  logic  [NumPorts-1:0] cell_open;
  logic  [NumPorts-1:0] ends_now;
  prio_t                choice_prio[NumPorts];

  assign choice_prio[0] = choice_prio0;
  assign choice_prio[1] = choice_prio1;

  // A port's cell is open from its start until its last unit is read
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      ends_now[p] = read_valid && read_port == 1'(p) && read_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_open <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (port_start[p]) begin
          cell_open[p] <= 1'b1;
        end else if (ends_now[p]) begin
          cell_open[p] <= 1'b0;
        end
      end
    end
  end

  // One read a cycle
  one_read_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant[0] && grant[1]))
  else $error("both egress ports granted a read in one cycle");

  read_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid == $past(grant != '0))
  else $error("buffer read without a grant, or a grant without a read");

  free_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid == $past(
      read_valid
  ) && (!free_valid || free_unit == $past(
      read_unit
  )))
  else $error("reader free is not the unit read in the cycle before");

  // Cell starts
  start_is_port_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      start == (port_start != '0) && !(port_start[0] && port_start[1]) &&
      (!start || port_start[start_queue[QueueWidth-1]]))
  else $error("queue start and port start disagree");

  start_takes_choice :
  assert property (@(posedge clk) disable iff (!rst_n) start |->
      choice_valid[start_queue[QueueWidth-1]] &&
      start_queue[PrioWidth-1:0] == choice_prio[start_queue[QueueWidth-1]] &&
      queue_ready[start_queue])
  else $error("start of queue %0d, not the ready choice of its port", start_queue);

  start_reads_head :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> read_valid && read_unit == $past(
      start_head
  ))
  else $error("started cell not read from the queue head");

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    grant_has_room :
    assert property (@(posedge clk) disable iff (!rst_n) grant[p] |-> room[p])
    else $error("port %0d granted a read without room", p);

    start_is_granted :
    assert property (@(posedge clk) disable iff (!rst_n) port_start[p] |-> grant[p])
    else $error("port %0d started a cell without a read", p);

    not_preempted :
    assert property (@(posedge clk) disable iff (!rst_n) port_start[p] |->
        !cell_open[p] || ends_now[p])
    else $error("port %0d started a cell before its cell in progress ended", p);

    follows_open_cell :
    assert property (@(posedge clk) disable iff (!rst_n) grant[p] && !port_start[p] |->
        cell_open[p] && !ends_now[p])
    else $error("port %0d read a unit outside a cell", p);

    read_in_open_cell :
    assert property (@(posedge clk) disable iff (!rst_n) read_valid && read_port == 1'(p) |->
        cell_open[p])
    else $error("port %0d read a unit with no cell started", p);

    charge_is_read :
    assert property (@(posedge clk) disable iff (!rst_n) charge[p] == (read_valid && read_port == 1'(p)))
    else $error("port %0d charge does not match its read", p);

    data_returns :
    assert property (@(posedge clk) disable iff (!rst_n) arrive[p] == $past(
        read_valid && read_port == 1'(p)
    ))
    else $error("port %0d read data not returned one cycle after the read", p);

    cursor_or_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(cursor_valid[p] && read_valid && read_port == 1'(p)))
    else $error("port %0d holds a cursor while its unit is read", p);
  end

  cp_both_ports_ask :
  cover property (@(posedge clk) disable iff (!rst_n) grant[0] ##1 grant[1] ##1 grant[0]);

  cp_start_at_cell_end :
  cover property (@(posedge clk) disable iff (!rst_n) start && read_valid && read_last &&
      read_port == start_queue[QueueWidth-1]);

endmodule

bind kor_tm_read_arb kor_tm_read_arb_checker u_read_arb_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .grant       ({unit1.grant, unit0.grant}),
    .room        ({unit1.room, unit0.room}),
    .choice_valid({sched1.choice_valid, sched0.choice_valid}),
    .choice_prio0(sched0.choice_prio),
    .choice_prio1(sched1.choice_prio),
    .port_start  ({sched1.start, sched0.start}),
    .start       (queue.start),
    .start_queue (queue.start_queue),
    .queue_ready (queue.ready),
    .start_head  (queue.head[queue.start_queue]),
    .read_valid  (read.valid),
    .read_unit   (read.unit),
    .read_last   (read_meta.last),
    .read_port   (read_port),
    .free_valid  (free_read.valid),
    .free_unit   (free_read.unit),
    .charge      ({sched1.charge, sched0.charge}),
    .arrive      ({unit1.valid, unit0.valid}),
    .cursor_valid(cursor_valid)
);
