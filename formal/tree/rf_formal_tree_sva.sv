module rf_formal_tree_sva #(
  parameter int unsigned FRAMES = 11,
  parameter int unsigned DEPTH_W = 4
) (
  input logic clk,
  input logic rst_n,
  input logic flush,
  input logic cmd_valid,
  input logic cmd_ready,
  input logic [3:0] cmd_logn,
  input logic done_valid,
  input logic [DEPTH_W-1:0] depth
);

  // Worst-case walk of a job of logn L, with 2^(L-2) leaves and 5 passes at
  // each of the 2^(L-2) - 1 nodes above them. A pair ends after at most
  // RF_SAMPZ_MAX_ROUNDS rounds, counted at 256 cycles each (a trial latency of
  // 80, two issue intervals of 13 and a slow tape with margin). A leaf adds 512
  // cycles of FP chain and port reads, and a pass at most 2^L + 64 cycles.
  localparam int unsigned WAIT_W = 32;
  localparam int unsigned ROUND_CYCLES = 256;
  localparam int unsigned LEAF_CYCLES = 512;
  localparam int unsigned PASS_CYCLES = 64;

  function automatic logic [WAIT_W-1:0] walk_limit(logic [3:0] logn);
    logic [WAIT_W-1:0] leaves;
    leaves = WAIT_W'(1) << (logn - 4'd2);
    return leaves * WAIT_W'(4 * rf_pkg::RF_SAMPZ_MAX_ROUNDS * ROUND_CYCLES + LEAF_CYCLES) +
        WAIT_W'(5) * (leaves - 1'b1) * ((WAIT_W'(1) << logn) + WAIT_W'(PASS_CYCLES));
  endfunction

  // logn and age of the walk in progress
  logic walking;
  logic [3:0] walk_logn;
  logic [WAIT_W-1:0] walk_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking <= 1'b0;
      walk_logn <= '0;
      walk_cycles <= '0;
    end else if (flush) begin
      walking <= 1'b0;
      walk_cycles <= '0;
    end else if (cmd_valid && cmd_ready) begin
      walking <= 1'b1;
      walk_logn <= cmd_logn;
      walk_cycles <= '0;
    end else if (done_valid) begin
      walking <= 1'b0;
    end else if (walking && walk_cycles != '1) begin
      walk_cycles <= walk_cycles + 1'b1;
    end
  end

  a_stack_frames: assert property (@(posedge clk) disable iff (!rst_n)
    walking |-> 32'(depth) + 1 <= 32'(walk_logn) + 1 && 32'(depth) < FRAMES);
  a_stack_leaves: assert property (@(posedge clk) disable iff (!rst_n)
    walking |-> 32'(depth) + 3 <= (walk_logn > 4'd3 ? 32'(walk_logn) : 3));
  a_walk_bound: assert property (@(posedge clk) disable iff (!rst_n)
    walking |-> walk_cycles < walk_limit(walk_logn));
  a_done_walking: assert property (@(posedge clk) disable iff (!rst_n || flush)
    done_valid |-> walking);

endmodule
