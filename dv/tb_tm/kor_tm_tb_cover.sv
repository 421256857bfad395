// Cover points of the traffic manager, bound into kor_tm by the TM testbench

module kor_tm_tb_cover
  import kor_tm_pkg::*;
#(
    parameter int unsigned NumShifts       = 9,
    parameter int unsigned CountWidth      = 3,
    parameter int unsigned FlushStateWidth = 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic        [       NumLists-1:0] start_hit,
    input logic        [       NumLists-1:0] relink_hit,
    input logic        [       NumLists-1:0] append0_hit,
    input logic        [       NumLists-1:0] append1_hit,
    input logic                              moved_any,
    input logic                              walk_start,
    input logic                              walk_busy,
    input logic        [FlushStateWidth-1:0] flush_state0,
    input logic        [FlushStateWidth-1:0] flush_state1,
    input logic        [       NumPorts-1:0] flush_start,
    input logic                              append0,
    input list_t                             append0_list,
    input logic                              append1,
    input list_t                             append1_list,
    input logic        [         NumPgs-1:0] lossless,
    input logic        [         NumPgs-1:0] xoff,
    input logic        [         NumPgs-1:0] xoff_next,
    input logic        [         NumPgs-1:0] read_hit,
    input logic        [         NumPgs-1:0] walk_hit,
    input logic        [         NumPgs-1:0] charge_hit,
    input logic        [         NumPgs-1:0] read_from_shared,
    input logic        [         NumPgs-1:0] read_from_headroom,
    input logic        [         NumPgs-1:0] walk_from_shared,
    input logic        [         NumPgs-1:0] walk_from_headroom,
    input logic        [       NumPorts-1:0] request,
    input logic        [       NumPorts-1:0] request_dest,
    input prio_t                             request_prio0,
    input prio_t                             request_prio1,
    input logic                              pool_open,
    input logic        [         NumPgs-1:0] min_open,
    input logic        [         NumPgs-1:0] pg_under,
    input logic        [      NumQueues-1:0] queue_under,
    input logic        [       NumPorts-1:0] cut_now,
    input logic        [       NumPorts-1:0] second_half,
    input logic        [       NumPorts-1:0] unit_waiting,
    input logic        [       NumPorts-1:0] in_tready,
    input logic        [       NumPorts-1:0] strict_any,
    input logic        [       NumPorts-1:0] new_round,
    input logic        [      NumShifts-1:0] round_shift0,
    input logic        [      NumShifts-1:0] round_shift1,
    input logic        [       NumPorts-1:0] read_request,
    input logic        [     CountWidth-1:0] out0_count,
    input logic        [     CountWidth-1:0] out1_count,
    input logic        [       NumPorts-1:0] alloc_grant,
    input logic                              read_valid,
    input unit_t                             read_unit,
    input logic        [       NumBanks-1:0] prefetch_valid,
    input bank_count_t                       free_count        [NumBanks]
);

  localparam logic [FlushStateWidth-1:0] FlushRelink = 1;
  localparam logic [FlushStateWidth-1:0] FlushLast = 2;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Events of one cycle on one list, coded {append1, append0, relink, start}
  localparam int unsigned NumCodes = 16;

  logic [NumCodes-1:0] queue_seen;
  logic [NumCodes-1:0] discard_seen;

  always_comb begin
    queue_seen = '0;
    for (int l = 0; l < NumQueues; l++) begin
      queue_seen[{append1_hit[l], append0_hit[l], relink_hit[l], start_hit[l]}] = 1'b1;
    end
    discard_seen = '0;
    discard_seen[{
      append1_hit[DiscardList], append0_hit[DiscardList], moved_any, walk_start
    }] = 1'b1;
  end

  // Frees by part
  logic [NumPgs-1:0] read_from_min;
  logic [NumPgs-1:0] walk_from_min;
  logic [NumPgs-1:0] two_frees_charge;

  assign read_from_min = read_hit & ~read_from_shared & ~read_from_headroom;
  assign walk_from_min = walk_hit & ~walk_from_shared & ~walk_from_headroom;
  assign two_frees_charge = read_hit & walk_hit & charge_hit;

  // XOFF edges
  logic [NumPgs-1:0] xoff_rise;
  logic [NumPgs-1:0] xoff_fall;

  assign xoff_rise = lossless & ~xoff & xoff_next;
  assign xoff_fall = lossless & xoff & ~xoff_next;

  // Lossy drops, each by one rule alone. A PG under its minimum is dropped only for an
  // overdrawn pool, and one over it only for a threshold.
  logic [NumPorts-1:0] drop_pool;
  logic [NumPorts-1:0] drop_pg;
  logic [NumPorts-1:0] drop_queue;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      prio_t                  prio;
      logic  [QueueWidth-1:0] g;
      logic  [QueueWidth-1:0] q;
      logic                   lossy;
      prio = (p == 0) ? request_prio0 : request_prio1;
      g = {1'(p), prio};
      q = {request_dest[p], prio};
      lossy = request[p] && !lossless[g];
      drop_pool[p] = lossy && !pool_open && min_open[g];
      drop_pg[p] = lossy && pool_open && !min_open[g] && !pg_under[g] && queue_under[q];
      drop_queue[p] = lossy && pool_open && !min_open[g] && pg_under[g] && !queue_under[q];
    end
  end

  // DRR rounds by their k
  logic [NumShifts-1:0] round_k;

  assign round_k = ((!strict_any[0] && new_round[0]) ? round_shift0 : '0) |
      ((!strict_any[1] && new_round[1]) ? round_shift1 : '0);

  // Appends to a queue of each egress port
  logic                append0_queue;
  logic                append1_queue;
  logic [NumPorts-1:0] append_to_port;

  assign append0_queue = append0 && !append0_list[QueueWidth];
  assign append1_queue = append1 && !append1_list[QueueWidth];

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      append_to_port[p] = (append0_queue && append0_list[PrioWidth] == 1'(p)) ||
          (append1_queue && append1_list[PrioWidth] == 1'(p));
    end
  end

  // Bank choice. The read bank would have been the first choice, or a bank has no free unit.
  bank_t read_bank;
  logic  read_bank_first;
  logic  bank_full;

  assign read_bank = bank_of(read_unit);

  always_comb begin
    read_bank_first = read_valid && prefetch_valid[read_bank];
    bank_full = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      if (bank_t'(b) != read_bank && prefetch_valid[b] && (free_count[b] > free_count[read_bank] ||
          (free_count[b] == free_count[read_bank] && bank_t'(b) < read_bank))) begin
        read_bank_first = 1'b0;
      end
      if (free_count[b] == '0) begin
        bank_full = 1'b1;
      end
    end
  end

  // Events on a queue
  cp_tm_queue_start :
  cover property (queue_seen[1]);

  cp_tm_queue_relink :
  cover property (queue_seen[2]);

  cp_tm_queue_start_relink :
  cover property (queue_seen[3]);

  cp_tm_queue_append0 :
  cover property (queue_seen[4]);

  cp_tm_queue_start_append0 :
  cover property (queue_seen[5]);

  cp_tm_queue_relink_append0 :
  cover property (queue_seen[6]);

  cp_tm_queue_start_relink_append0 :
  cover property (queue_seen[7]);

  cp_tm_queue_append1 :
  cover property (queue_seen[8]);

  cp_tm_queue_start_append1 :
  cover property (queue_seen[9]);

  cp_tm_queue_relink_append1 :
  cover property (queue_seen[10]);

  cp_tm_queue_start_relink_append1 :
  cover property (queue_seen[11]);

  cp_tm_queue_append0_append1 :
  cover property (queue_seen[12]);

  cp_tm_queue_start_append0_append1 :
  cover property (queue_seen[13]);

  cp_tm_queue_relink_append0_append1 :
  cover property (queue_seen[14]);

  cp_tm_queue_start_relink_append0_append1 :
  cover property (queue_seen[15]);

  // Events on the discard list, whose start is the walker's
  cp_tm_discard_start :
  cover property (discard_seen[1]);

  cp_tm_discard_relink :
  cover property (discard_seen[2]);

  cp_tm_discard_start_relink :
  cover property (discard_seen[3]);

  cp_tm_discard_append0 :
  cover property (discard_seen[4]);

  cp_tm_discard_start_append0 :
  cover property (discard_seen[5]);

  cp_tm_discard_relink_append0 :
  cover property (discard_seen[6]);

  cp_tm_discard_start_relink_append0 :
  cover property (discard_seen[7]);

  cp_tm_discard_append1 :
  cover property (discard_seen[8]);

  cp_tm_discard_start_append1 :
  cover property (discard_seen[9]);

  cp_tm_discard_relink_append1 :
  cover property (discard_seen[10]);

  cp_tm_discard_start_relink_append1 :
  cover property (discard_seen[11]);

  cp_tm_discard_append0_append1 :
  cover property (discard_seen[12]);

  cp_tm_discard_start_append0_append1 :
  cover property (discard_seen[13]);

  cp_tm_discard_relink_append0_append1 :
  cover property (discard_seen[14]);

  cp_tm_discard_start_relink_append0_append1 :
  cover property (discard_seen[15]);

  // Walker starts a cell as it takes the last unit of the one before
  cp_tm_walk_back_to_back :
  cover property (walk_start && walk_busy);

  // Two frees and a charge on one PG, both frees from one part
  cp_tm_pg_frees_charge_min :
  cover property ((two_frees_charge & read_from_min & walk_from_min) != '0);

  cp_tm_pg_frees_charge_shared :
  cover property ((two_frees_charge & read_from_shared & walk_from_shared) != '0);

  cp_tm_pg_frees_charge_headroom :
  cover property ((two_frees_charge & read_from_headroom & walk_from_headroom) != '0);

  // New DRR rounds
  cp_tm_round_k0 :
  cover property (round_k[0]);

  cp_tm_round_k1 :
  cover property (round_k[1]);

  cp_tm_round_k2 :
  cover property (round_k[2]);

  cp_tm_round_k3 :
  cover property (round_k[3]);

  cp_tm_round_k4 :
  cover property (round_k[4]);

  cp_tm_round_k5 :
  cover property (round_k[5]);

  cp_tm_round_k6 :
  cover property (round_k[6]);

  cp_tm_round_k7 :
  cover property (round_k[7]);

  cp_tm_round_k8 :
  cover property (round_k[8]);

  // XOFF and XON
  cp_tm_xoff_rise_pg0 :
  cover property (xoff_rise[0]);

  cp_tm_xoff_fall_pg0 :
  cover property (xoff_fall[0]);

  cp_tm_xoff_rise_pg1 :
  cover property (xoff_rise[1]);

  cp_tm_xoff_fall_pg1 :
  cover property (xoff_fall[1]);

  cp_tm_xoff_rise_pg2 :
  cover property (xoff_rise[2]);

  cp_tm_xoff_fall_pg2 :
  cover property (xoff_fall[2]);

  cp_tm_xoff_rise_pg3 :
  cover property (xoff_rise[3]);

  cp_tm_xoff_fall_pg3 :
  cover property (xoff_fall[3]);

  cp_tm_xoff_rise_pg4 :
  cover property (xoff_rise[4]);

  cp_tm_xoff_fall_pg4 :
  cover property (xoff_fall[4]);

  cp_tm_xoff_rise_pg5 :
  cover property (xoff_rise[5]);

  cp_tm_xoff_fall_pg5 :
  cover property (xoff_fall[5]);

  cp_tm_xoff_rise_pg6 :
  cover property (xoff_rise[6]);

  cp_tm_xoff_fall_pg6 :
  cover property (xoff_fall[6]);

  cp_tm_xoff_rise_pg7 :
  cover property (xoff_rise[7]);

  cp_tm_xoff_fall_pg7 :
  cover property (xoff_fall[7]);

  cp_tm_xoff_rise_pg8 :
  cover property (xoff_rise[8]);

  cp_tm_xoff_fall_pg8 :
  cover property (xoff_fall[8]);

  cp_tm_xoff_rise_pg9 :
  cover property (xoff_rise[9]);

  cp_tm_xoff_fall_pg9 :
  cover property (xoff_fall[9]);

  cp_tm_xoff_rise_pg10 :
  cover property (xoff_rise[10]);

  cp_tm_xoff_fall_pg10 :
  cover property (xoff_fall[10]);

  cp_tm_xoff_rise_pg11 :
  cover property (xoff_rise[11]);

  cp_tm_xoff_fall_pg11 :
  cover property (xoff_fall[11]);

  cp_tm_xoff_rise_pg12 :
  cover property (xoff_rise[12]);

  cp_tm_xoff_fall_pg12 :
  cover property (xoff_fall[12]);

  cp_tm_xoff_rise_pg13 :
  cover property (xoff_rise[13]);

  cp_tm_xoff_fall_pg13 :
  cover property (xoff_fall[13]);

  cp_tm_xoff_rise_pg14 :
  cover property (xoff_rise[14]);

  cp_tm_xoff_fall_pg14 :
  cover property (xoff_fall[14]);

  cp_tm_xoff_rise_pg15 :
  cover property (xoff_rise[15]);

  cp_tm_xoff_fall_pg15 :
  cover property (xoff_fall[15]);

  // Headroom exhausted
  cp_tm_exhaust_tready_held :
  cover property ((unit_waiting & ~in_tready) != '0);

  // Drops and cuts
  cp_tm_drop_pool :
  cover property (drop_pool != '0);

  cp_tm_drop_pg_threshold :
  cover property (drop_pg != '0);

  cp_tm_drop_queue_threshold :
  cover property (drop_queue != '0);

  cp_tm_cut_first_beat :
  cover property ((cut_now & ~second_half) != '0);

  cp_tm_cut_second_beat :
  cover property ((cut_now & second_half) != '0);

  // Flush states meeting an append to the port's queues
  cp_tm_flush_start_append :
  cover property ((flush_start & append_to_port) != '0);

  cp_tm_flush_relink_append :
  cover property ((flush_state0 == FlushRelink && append_to_port[0]) ||
                  (flush_state1 == FlushRelink && append_to_port[1]));

  cp_tm_flush_last_append :
  cover property ((flush_state0 == FlushLast && append_to_port[0]) ||
                  (flush_state1 == FlushLast && append_to_port[1]));

  // Read arbiter
  cp_tm_both_ports_request :
  cover property (read_request == 2'b11);

  // Output FIFO levels
  cp_tm_out0_fifo0 :
  cover property (out0_count == CountWidth'(0));

  cp_tm_out0_fifo1 :
  cover property (out0_count == CountWidth'(1));

  cp_tm_out0_fifo2 :
  cover property (out0_count == CountWidth'(2));

  cp_tm_out0_fifo3 :
  cover property (out0_count == CountWidth'(3));

  cp_tm_out0_fifo4 :
  cover property (out0_count == CountWidth'(4));

  cp_tm_out1_fifo0 :
  cover property (out1_count == CountWidth'(0));

  cp_tm_out1_fifo1 :
  cover property (out1_count == CountWidth'(1));

  cp_tm_out1_fifo2 :
  cover property (out1_count == CountWidth'(2));

  cp_tm_out1_fifo3 :
  cover property (out1_count == CountWidth'(3));

  cp_tm_out1_fifo4 :
  cover property (out1_count == CountWidth'(4));

  // Bank choice
  cp_tm_bank_read_excluded :
  cover property (alloc_grant != '0 && read_bank_first);

  cp_tm_bank_full :
  cover property (alloc_grant != '0 && bank_full);

endmodule
