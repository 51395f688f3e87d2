module rf_formal_tree #(
  parameter rf_pkg::rf_cfg_t CFG = '{sampler_lanes: 1, fp_pipes: 1, key_slots: 1, max_logn: 9},
  parameter int unsigned LOGN = 3,
  parameter int unsigned ANSWER = 4,
  parameter int unsigned BOUND = 80
) (
  input logic clk,
  input logic rst_n,
  input logic flush,
  input logic cmd_valid,
  input rf_pkg::rf_tree_cmd_t cmd,
  input logic pass_ready,
  input logic pass_done_valid,
  input logic pass_done_flag
);

  import rf_pkg::*;

  localparam int unsigned FRAMES = rf_stack_frames(CFG);
  localparam int unsigned WAIT_W = 8;
  // rf_fft holds fewer than 8 passes open (a_open_bound)
  localparam logic [2:0] OPEN_LIMIT = 3'd7;
  localparam logic [2:0] WALK_IDLE = 3'd0;
  localparam logic [2:0] WALK_PASS = 3'd2;
  localparam logic [2:0] WALK_LEAF = 3'd4;
  localparam logic [2:0] WALK_LEAF_WAIT = 3'd5;
  localparam logic [2:0] WALK_POP = 3'd6;

  // leaves sit at logn 2, so a walk saves at most logn - 3 frames
  localparam int unsigned DEEPEST = LOGN > 3 ? LOGN : 3;

  logic cmd_ready;
  logic done_valid;
  rf_tree_done_t done;
  logic pass_valid;
  rf_pass_cmd_t pass_cmd;
  rf_pass_done_t pass_done;
  logic leaf_mem_valid;
  rf_leaf_mem_req_t leaf_mem_req;
  logic [CFG.fp_pipes-1:0] leaf_valid;
  rf_fpu_req_t leaf_req[CFG.fp_pipes];
  rf_fpu_rsp_t rsp[CFG.fp_pipes];
  logic pair_valid;
  rf_pair_req_t pair_req;

  for (genvar p = 0; p < CFG.fp_pipes; p++) begin : g_rsp
    assign rsp[p] = '0;
  end

  rf_tree #(
    .CFG(CFG)
  ) u_tree (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .invsqrt2(64'h3FE6_A09E_667F_3BCD),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd(cmd),
    .done_valid(done_valid),
    .done(done),
    .pass_valid(pass_valid),
    .pass_ready(pass_ready),
    .pass_cmd(pass_cmd),
    .pass_done_valid(pass_done_valid),
    .pass_done(pass_done),
    .leaf_mem_valid(leaf_mem_valid),
    .leaf_mem_ready(1'b1),
    .leaf_mem_req(leaf_mem_req),
    .leaf_mem_rsp_valid(1'b0),
    .leaf_mem_rsp('0),
    .leaf_valid(leaf_valid),
    .leaf_ready('1),
    .leaf_req(leaf_req),
    .rsp_valid('0),
    .rsp_leaf('0),
    .rsp(rsp),
    .pair_valid(pair_valid),
    .pair_ready(1'b1),
    .pair_req(pair_req),
    .pair_rsp_valid(1'b0),
    .pair_rsp('0)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // commands of one logn
  always_comb begin
    if (cmd_valid) assume (cmd.logn == 4'(LOGN));
  end

  // pass engine: answers passes in order, each within ANSWER cycles of the one
  // before, with the tag of the oldest. It takes a pass within ANSWER cycles
  // only while fewer than OPEN_LIMIT are open, because a full rf_fft holds the
  // pass until an answer frees a place.
  logic [2:0] passes_open;
  logic [7:0] oldest_tag;
  logic [WAIT_W-1:0] take_wait;
  logic [WAIT_W-1:0] answer_wait;

  assign pass_done = '{tag: oldest_tag, flag: pass_done_flag};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_open <= '0;
      oldest_tag <= '0;
      take_wait <= '0;
      answer_wait <= '0;
    end else if (flush) begin
      passes_open <= '0;
      oldest_tag <= '0;
      take_wait <= '0;
      answer_wait <= '0;
    end else begin
      passes_open <= passes_open + 3'(pass_valid && pass_ready) - 3'(pass_done_valid);
      if (pass_done_valid) oldest_tag <= oldest_tag + 1'b1;
      if (pass_valid && !pass_ready) take_wait <= take_wait + 1'b1;
      else take_wait <= '0;
      if (passes_open != '0 && !pass_done_valid) answer_wait <= answer_wait + 1'b1;
      else answer_wait <= '0;
    end
  end

  always_comb begin
    if (pass_done_valid) assume (passes_open != '0 && !flush);
    if (passes_open == OPEN_LIMIT) assume (!pass_ready);
    if (pass_valid && take_wait >= WAIT_W'(ANSWER) && passes_open != OPEN_LIMIT) assume (pass_ready);
    if (passes_open != '0 && answer_wait >= WAIT_W'(ANSWER)) assume (pass_done_valid);
  end

  // leaf engine, a cut point in the proof: takes a leaf job and finishes it within ANSWER cycles each
  logic [WAIT_W-1:0] leaf_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) leaf_wait <= '0;
    else if (flush) leaf_wait <= '0;
    else if ((u_tree.state == WALK_LEAF && !u_tree.leaf_job_ready) || (u_tree.state == WALK_LEAF_WAIT && !u_tree.leaf_done))
      leaf_wait <= leaf_wait + 1'b1;
    else leaf_wait <= '0;
  end

  always_comb begin
    if (u_tree.leaf_done) assume (u_tree.state == WALK_LEAF_WAIT);
    if (u_tree.state == WALK_LEAF && leaf_wait >= WAIT_W'(ANSWER)) assume (u_tree.leaf_job_ready);
    if (u_tree.state == WALK_LEAF_WAIT && leaf_wait >= WAIT_W'(ANSWER)) assume (u_tree.leaf_done);
  end

  // cycles since the command was taken
  logic walking;
  logic [WAIT_W-1:0] walk_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking <= 1'b0;
      walk_cycles <= '0;
    end else if (flush) begin
      walking <= 1'b0;
      walk_cycles <= '0;
    end else if (cmd_valid && cmd_ready) begin
      walking <= 1'b1;
      walk_cycles <= '0;
    end else if (done_valid) begin
      walking <= 1'b0;
    end else if (walking) begin
      walk_cycles <= walk_cycles + 1'b1;
    end
  end

  // checks
  always_comb begin
    if (started && rst_n) begin
      assert (32'(u_tree.depth) + 1 <= LOGN + 1);
      assert (32'(u_tree.depth) < FRAMES);
      assert (32'(u_tree.depth) + 3 <= DEEPEST);
      if (walking) assert (32'(walk_cycles) < BOUND);
      if (done_valid) assert (walking);
      // an answer frees a place before a pass waits ANSWER cycles at the limit
      if (pass_valid && passes_open == OPEN_LIMIT) assert (take_wait < WAIT_W'(ANSWER));
    end
  end

  // induction invariants: the walker and the pass model agree on the open passes,
  // and a walk in progress keeps the logn of its command
  always_comb begin
    if (started && rst_n) begin
      assert (u_tree.state <= WALK_POP);
      assert (32'(u_tree.passes_open) == 32'(passes_open));
      assert (u_tree.passes_open == 4'(u_tree.pass_tag - u_tree.done_tag));
      assert (u_tree.done_tag == oldest_tag);
      assert (u_tree.pass_valid == (u_tree.state == WALK_PASS));
      assert (walking == (u_tree.state != WALK_IDLE || done_valid));
      if (u_tree.state == WALK_IDLE) assert (u_tree.passes_open == '0);
      if (done_valid) assert (u_tree.state == WALK_IDLE);
      if (walking) begin
        assert (!u_tree.wipe);
        assert (u_tree.job_logn == 4'(LOGN));
        if (u_tree.state == WALK_POP) assert (32'(u_tree.frame.logn) + 32'(u_tree.depth) + 1 == LOGN);
        else assert (32'(u_tree.frame.logn) + 32'(u_tree.depth) == LOGN);
      end
    end
  end

  // a whole walk, where the bounded run is long enough for one
  if (LOGN <= 3) begin : g_walk_cover
    always_ff @(posedge clk) begin
      if (started && rst_n) cover (done_valid && !done.limit);
    end
  end

  // a leaf under the deepest stack, only where the walk pushes frames, and two passes in flight
  if (LOGN > 3) begin : g_stack_cover
    always_ff @(posedge clk) begin
      if (started && rst_n) cover (32'(u_tree.depth) + 3 == LOGN && u_tree.state == WALK_LEAF);
      if (started && rst_n) cover (passes_open == 3'd2);
    end
  end

  // a pass waiting at a full rf_fft, reached from logn 5 on
  if (LOGN > 4) begin : g_open_cover
    always_ff @(posedge clk) begin
      if (started && rst_n) cover (pass_valid && passes_open == OPEN_LIMIT);
    end
  end

endmodule
