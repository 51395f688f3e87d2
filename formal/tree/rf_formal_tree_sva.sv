module rf_formal_tree_sva #(
  parameter int unsigned FRAMES = 11,
  parameter int unsigned DEPTH_W = 4,
  parameter int unsigned BOUND = 20000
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

  localparam int unsigned WAIT_W = $clog2(BOUND + 1);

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
    end else if (walking && walk_cycles != WAIT_W'(BOUND)) begin
      walk_cycles <= walk_cycles + 1'b1;
    end
  end

  a_stack_frames: assert property (@(posedge clk) disable iff (!rst_n)
    walking |-> 32'(depth) + 1 <= 32'(walk_logn) + 1 && 32'(depth) < FRAMES);
  a_walk_bound: assert property (@(posedge clk) disable iff (!rst_n)
    walking |-> 32'(walk_cycles) < BOUND);
  a_done_walking: assert property (@(posedge clk) disable iff (!rst_n || flush)
    done_valid |-> walking);

endmodule
