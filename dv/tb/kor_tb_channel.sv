// One direction of the die-to-die channel: lane faults, capture tap, delay, skew and reversal

module kor_tb_channel #(
    parameter int unsigned NumLanes = 18,
    parameter int unsigned CaptureDepth = 1024,
    parameter int unsigned PatchCycles = 8
) (
    input  logic                   clk,
    input  logic [NumLanes*40-1:0] tx_data,
    output logic [NumLanes*40-1:0] rx_data,
    output logic [   NumLanes-1:0] rx_lock,

    // Channel shape, per source_lane (TX physical lane numbering)
    input logic [           7:0] delay,
    input logic [NumLanes*4-1:0] skew,
    input logic                  reversed,

    // Faults, per source_lane
    input  logic [           63:0] seed,
    input  logic [NumLanes*32-1:0] ber,
    input  logic [   NumLanes-1:0] burst_mask,
    input  logic [           15:0] burst_cycles,
    input  logic                   burst_go,
    input  logic [   NumLanes-1:0] dead_mask,
    input  logic [   NumLanes-1:0] lock_loss,
    output logic [NumLanes*32-1:0] error_words,
    output logic                   burst_busy,

    // Capture of the faulted words, before delay and skew
    input  logic        capture_go,
    input  logic [15:0] capture_cycles,
    output logic [15:0] capture_count,
    output logic [63:0] capture_start,
    output logic [63:0] cycle,

    // Rewrite of words already in the delay line, indexed by the cycle they entered it
    input logic                               patch_go,
    input logic [                       63:0] patch_start,
    input logic [                        3:0] patch_count,
    input logic [PatchCycles*NumLanes*40-1:0] patch_data
);

  localparam int unsigned LaneBits = 40;
  localparam int unsigned LineDepth = 128;
  localparam int unsigned LineIndexWidth = $clog2(LineDepth);
  localparam int unsigned CaptureIndexWidth = $clog2(CaptureDepth);

  logic [NumLanes*LaneBits-1:0] line[LineDepth];
  logic [NumLanes*LaneBits-1:0] capture_mem[CaptureDepth];
  logic [LineIndexWidth-1:0] write_index;
  logic [NumLanes*LaneBits-1:0] faulted;
  logic [63:0] random_state[NumLanes];
  logic [63:0] loaded_seed;
  logic [15:0] burst_left;
  logic burst_seen;
  logic capture_seen;
  logic capture_on;
  logic patch_seen;

  function automatic logic [63:0] xorshift(input logic [63:0] state);
    logic [63:0] next;
    next = state ^ (state << 13);
    next = next ^ (next >> 7);
    next = next ^ (next << 17);
    return next;
  endfunction

  initial begin
    write_index = '0;
    loaded_seed = '0;
    burst_left = '0;
    burst_seen = 1'b0;
    capture_seen = 1'b0;
    capture_on = 1'b0;
    patch_seen = 1'b0;
    capture_count = '0;
    capture_start = '0;
    cycle = '0;
    error_words = '0;
    rx_data = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      random_state[lane] = 64'h1;
    end
    // A wire carries no unknown value, and a four-state receiver must not see one from words
    // that were never sent
    for (int index = 0; index < LineDepth; index++) begin
      line[index] = '0;
    end
  end

  // Faults on each source_lane
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [LaneBits-1:0] word;
      logic [LaneBits-1:0] flip;
      word = dead_mask[lane] ? '0 : tx_data[lane*LaneBits+:LaneBits];
      flip = '0;
      if (random_state[lane][31:0] < ber[lane*32+:32]) begin
        flip[32'(random_state[lane][47:40])%LaneBits] = 1'b1;
      end
      if (burst_left != 0 && burst_mask[lane]) begin
        flip = flip ^ random_state[lane][63:24] ^ 40'h1;
      end
      faulted[lane*LaneBits+:LaneBits] = word ^ flip;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Random streams, reloaded when the seed changes
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (seed != loaded_seed) begin
        random_state[lane] <= seed ^ (64'h9E37_79B9_7F4A_7C15 * 64'(lane + 1)) ^ 64'h1;
      end else begin
        random_state[lane] <= xorshift(random_state[lane]);
      end
      if (faulted[lane*LaneBits+:LaneBits] != tx_data[lane*LaneBits+:LaneBits]) begin
        error_words[lane*32+:32] <= error_words[lane*32+:32] + 1;
      end
    end
    loaded_seed <= seed;

    // Burst window
    if (burst_go != burst_seen) begin
      burst_seen <= burst_go;
      burst_left <= burst_cycles;
    end else if (burst_left != 0) begin
      burst_left <= burst_left - 1;
    end

    // Capture tap
    if (capture_go != capture_seen) begin
      capture_seen <= capture_go;
      capture_on <= capture_cycles != 0;
      capture_count <= '0;
      capture_start <= cycle;
    end else if (capture_on) begin
      capture_mem[capture_count[CaptureIndexWidth-1:0]] <= faulted;
      capture_count <= capture_count + 1;
      if (capture_count + 1 >= capture_cycles || 32'(capture_count) + 1 >= CaptureDepth) begin
        capture_on <= 1'b0;
      end
    end

    // Delay line with per-lane skew and reversal
    line[write_index] <= faulted;
    write_index <= write_index + 1;

    for (int rx_lane = 0; rx_lane < NumLanes; rx_lane++) begin
      int unsigned source_lane;
      int unsigned total;
      logic [LineIndexWidth-1:0] read_index;
      source_lane = reversed ? NumLanes - 1 - rx_lane : rx_lane;
      total = 32'(delay) + 32'(skew[source_lane*4+:4]);
      read_index = write_index - LineIndexWidth'(total - 1);
      if (total <= 1) begin
        rx_data[rx_lane*LaneBits+:LaneBits] <= faulted[source_lane*LaneBits+:LaneBits];
      end else begin
        rx_data[rx_lane*LaneBits+:LaneBits] <= line[read_index][source_lane*LaneBits+:LaneBits];
      end
    end

    // Patch of older words, so a test can rewrite a flit before it reaches the receiver
    if (patch_go != patch_seen) begin
      patch_seen <= patch_go;
      for (int index = 0; index < PatchCycles; index++) begin
        if (index < 32'(patch_count)) begin
          line[LineIndexWidth'(patch_start+64'(index))] <= patch_data[index*NumLanes*LaneBits+:NumLanes*LaneBits];
        end
      end
    end
  end

  always_comb begin
    for (int rx_lane = 0; rx_lane < NumLanes; rx_lane++) begin
      rx_lock[rx_lane] = !lock_loss[reversed?NumLanes-1-rx_lane : rx_lane];
    end
  end

  assign burst_busy = burst_left != 0;

endmodule
