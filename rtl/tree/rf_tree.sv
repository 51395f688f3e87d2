module rf_tree
  import rf_tree_pkg::*;
#(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type cmd_t = rf_pkg::rf_tree_cmd_t,
    parameter type done_t = rf_pkg::rf_tree_done_t,
    parameter type pass_cmd_t = rf_pkg::rf_pass_cmd_t,
    parameter type pass_done_t = rf_pkg::rf_pass_done_t,
    parameter type mem_req_t = rf_pkg::rf_leaf_mem_req_t,
    parameter type fpu_req_t = rf_pkg::rf_fpu_req_t,
    parameter type fpu_rsp_t = rf_pkg::rf_fpu_rsp_t,
    parameter type pair_req_t = rf_pkg::rf_pair_req_t,
    parameter type pair_rsp_t = rf_pkg::rf_pair_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [63:0] invsqrt2,
    // job
    input logic cmd_valid,
    output logic cmd_ready,
    input cmd_t cmd,
    output logic done_valid,
    output done_t done,
    // rf_fft passes
    output logic pass_valid,
    input logic pass_ready,
    output pass_cmd_t pass_cmd,
    input logic pass_done_valid,
    // split, merge and tb0 passes raise no flag
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_done_t pass_done,
    /* verilator lint_on UNUSEDSIGNAL */
    // rf_fft leaf memory port
    output logic leaf_mem_valid,
    input logic leaf_mem_ready,
    output mem_req_t leaf_mem_req,
    input logic leaf_mem_rsp_valid,
    input rf_pkg::rf_cplx_t leaf_mem_rsp,
    // rf_fpu leaf ports
    output logic [CFG.fp_pipes-1:0] leaf_valid,
    input logic [CFG.fp_pipes-1:0] leaf_ready,
    output fpu_req_t leaf_req[CFG.fp_pipes],
    input logic [CFG.fp_pipes-1:0] rsp_valid,
    input logic [CFG.fp_pipes-1:0] rsp_leaf,
    input fpu_rsp_t rsp[CFG.fp_pipes],
    // rf_sampz
    output logic pair_valid,
    input logic pair_ready,
    output pair_req_t pair_req,
    input logic pair_rsp_valid,
    input pair_rsp_t pair_rsp
);

  localparam int unsigned FRAMES = rf_pkg::rf_stack_frames(CFG);
  localparam int unsigned DEPTH_W = $clog2(FRAMES + 1);
  localparam int unsigned FRAME_W = $bits(frame_t);

  typedef enum logic [2:0] {
    W_IDLE,
    W_RUN,
    W_PASS,
    W_FINISH,
    W_LEAF,
    W_LEAF_WAIT,
    W_POP
  } walk_state_e;

  walk_state_e state;
  frame_t frame;
  logic [DEPTH_W-1:0] depth;
  logic [3:0] job_logn;
  logic [7:0] pass_tag;
  logic [7:0] done_tag;
  logic [3:0] passes_open;
  logic finish_limit;
  logic wipe;
  logic [$clog2(FRAMES)-1:0] wipe_index;
  step_e step_after;
  leaf_job_t leaf_job;
  logic leaf_job_ready;
  logic leaf_done;
  logic leaf_limit;

  assign cmd_ready = (state == W_IDLE) && !wipe && !flush;

  // sizes of the current node in work-memory entries
  logic [ADDR_W-1:0] half_size;
  logic [ADDR_W-1:0] quarter_size;
  logic [ADDR_W-1:0] left_size;

  assign half_size = ADDR_W'(1) << (frame.logn - 4'd1);
  assign quarter_size = ADDR_W'(1) << (frame.logn - 4'd2);
  assign left_size = ADDR_W'(frame.logn) << (frame.logn - 4'd2);

  // work memory of a node with h = n/2 entries per polynomial
  // the children of the node read their inputs from its z1 (right) or z0 (left)
  // halves, return their results in scratch[0 .. h-1] and keep their own
  // temporaries from scratch + h on, so a job needs at most 2h scratch entries
  // beside t0, t1, z0 and z1
  frame_t child;
  logic   child_right;

  always_comb begin
    child_right = (frame.step == STEP_RIGHT);
    child.logn = frame.logn - 4'd1;
    child.step = STEP_SPLIT_T1;
    child.node = child_right ? frame.node + half_size + left_size : frame.node + half_size;
    child.t0 = child_right ? frame.z1 : frame.z0;
    child.t1 = (child_right ? frame.z1 : frame.z0) + quarter_size;
    child.z0 = frame.scratch;
    child.z1 = frame.scratch + quarter_size;
    child.scratch = frame.scratch + half_size;
  end

  // pass of the current step
  pass_cmd_t next_pass;

  always_comb begin
    next_pass = '0;
    next_pass.logn = frame.logn;
    next_pass.src_a = rf_pkg::RF_SRC_WORK;
    next_pass.src_b = rf_pkg::RF_SRC_WORK;
    next_pass.src_c = rf_pkg::RF_SRC_WORK;
    next_pass.dst_sel = rf_pkg::RF_SRC_WORK;
    next_pass.tag = pass_tag;
    step_after = frame.step;
    case (frame.step)
      STEP_SPLIT_T1: begin
        next_pass.op = rf_pkg::RF_PASS_SPLIT;
        next_pass.a  = frame.t1;
        next_pass.y0 = frame.z1;
        next_pass.y1 = frame.z1 + quarter_size;
        step_after   = STEP_RIGHT;
      end
      STEP_MERGE_Z1: begin
        next_pass.op = rf_pkg::RF_PASS_MERGE;
        next_pass.a  = frame.scratch;
        next_pass.b  = frame.scratch + quarter_size;
        next_pass.y0 = frame.z1;
        step_after   = STEP_TB0;
      end
      STEP_TB0: begin
        next_pass.op = rf_pkg::RF_PASS_TB0;
        next_pass.src_c = rf_pkg::RF_SRC_REGION;
        next_pass.a = frame.t1;
        next_pass.b = frame.z1;
        next_pass.c = frame.node;
        next_pass.d = frame.t0;
        next_pass.y0 = frame.scratch;
        step_after = STEP_SPLIT_TB;
      end
      STEP_SPLIT_TB: begin
        next_pass.op = rf_pkg::RF_PASS_SPLIT;
        next_pass.a  = frame.scratch;
        next_pass.y0 = frame.z0;
        next_pass.y1 = frame.z0 + quarter_size;
        step_after   = STEP_LEFT;
      end
      STEP_MERGE_Z0: begin
        next_pass.op = rf_pkg::RF_PASS_MERGE;
        next_pass.a  = frame.scratch;
        next_pass.b  = frame.scratch + quarter_size;
        next_pass.y0 = frame.z0;
        step_after   = STEP_RETURN;
      end
      default: ;
    endcase
  end

  // stack of suspended frames, saved with the step to resume at
  logic   push;
  logic   pop;
  frame_t saved;
  frame_t stack_rdata;

  always_comb begin
    saved = frame;
    saved.step = (frame.step == STEP_RIGHT) ? STEP_MERGE_Z1 : STEP_MERGE_Z0;
  end

  // A flush clears the stack one frame a cycle. Reset holds both ports off,
  // because the walker state is not yet defined at the first edge of a reset
  // that was low from power-up.
  rf_ram_1r1w #(
      .WIDTH(FRAME_W),
      .DEPTH(FRAMES)
  ) u_stack (
      .clk  (clk),
      .write((push || wipe) && rst_n),
      .waddr(wipe ? wipe_index : $clog2(FRAMES)'(depth)),
      .wdata(wipe ? '0 : saved),
      .read (pop && rst_n),
      .raddr($clog2(FRAMES)'(depth - 1'b1)),
      .rdata(stack_rdata)
  );

  always_comb begin
    push = 1'b0;
    pop  = 1'b0;
    if (state == W_RUN) begin
      push = (frame.step inside {STEP_RIGHT, STEP_LEFT}) && (child.logn != 4'(LEAF_LOGN));
      pop  = (frame.step == STEP_RETURN) && (depth != '0);
    end
  end

  // walker
  // a pass is followed by the next as soon as rf_fft takes it, completions are only counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_open <= '0;
      done_tag <= '0;
    end else if (flush) begin
      passes_open <= '0;
      done_tag <= '0;
    end else begin
      passes_open <= passes_open + 4'(pass_valid && pass_ready) - 4'(pass_done_valid);
      if (pass_done_valid) done_tag <= done_tag + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe <= 1'b0;
      wipe_index <= '0;
    end else if (flush) begin
      wipe <= 1'b1;
      wipe_index <= '0;
    end else if (wipe) begin
      wipe <= 32'(wipe_index) != FRAMES - 1;
      wipe_index <= wipe_index + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= W_IDLE;
      depth <= '0;
      pass_valid <= 1'b0;
      pass_tag <= '0;
      done_valid <= 1'b0;
      done <= '0;
      finish_limit <= 1'b0;
      job_logn <= '0;
      frame <= '0;
      leaf_job <= '0;
      pass_cmd <= '0;
    end else if (flush) begin
      state <= W_IDLE;
      depth <= '0;
      pass_valid <= 1'b0;
      pass_tag <= '0;
      done_valid <= 1'b0;
      done <= '0;
      finish_limit <= 1'b0;
      job_logn <= '0;
      frame <= '0;
      leaf_job <= '0;
      pass_cmd <= '0;
    end else begin
      done_valid <= 1'b0;
      case (state)
        W_IDLE: begin
          if (cmd_valid && cmd_ready) begin
            job_logn <= cmd.logn;
            frame.logn <= cmd.logn;
            frame.node <= ADDR_W'(cmd.tree_row) << 1;
            frame.t0 <= cmd.t0;
            frame.t1 <= cmd.t1;
            frame.z0 <= cmd.z0;
            frame.z1 <= cmd.z1;
            frame.scratch <= cmd.scratch;
            depth <= '0;
            if (cmd.logn == 4'(LEAF_LOGN)) begin
              frame.step <= STEP_RETURN;
              leaf_job <= '{
                  node: ADDR_W'(cmd.tree_row) << 1,
                  t0: cmd.t0,
                  t1: cmd.t1,
                  z0: cmd.z0,
                  z1: cmd.z1
              };
              state <= W_LEAF;
            end else begin
              frame.step <= STEP_SPLIT_T1;
              state <= W_RUN;
            end
          end
        end

        W_RUN: begin
          case (frame.step)
            STEP_RIGHT, STEP_LEFT: begin
              if (child.logn == 4'(LEAF_LOGN)) begin
                leaf_job <= '{
                    node: child.node,
                    t0: child.t0,
                    t1: child.t1,
                    z0: child.z0,
                    z1: child.z1
                };
                frame.step <= (frame.step == STEP_RIGHT) ? STEP_MERGE_Z1 : STEP_MERGE_Z0;
                state <= W_LEAF;
              end else begin
                depth <= depth + 1'b1;
                frame <= child;
              end
            end
            STEP_RETURN: begin
              if (depth == '0) begin
                finish_limit <= 1'b0;
                state <= W_FINISH;
              end else begin
                depth <= depth - 1'b1;
                state <= W_POP;
              end
            end
            default: begin
              pass_cmd <= next_pass;
              pass_valid <= 1'b1;
              state <= W_PASS;
            end
          endcase
        end

        W_PASS: begin
          if (pass_ready) begin
            pass_valid <= 1'b0;
            pass_tag <= pass_tag + 1'b1;
            frame.step <= step_after;
            state <= W_RUN;
          end
        end

        // the job ends when the last merge has written its rows
        W_FINISH: begin
          if (passes_open == '0) begin
            done_valid <= 1'b1;
            done.limit <= finish_limit;
            state <= W_IDLE;
          end
        end

        W_LEAF: begin
          if (leaf_job_ready) state <= W_LEAF_WAIT;
        end

        W_LEAF_WAIT: begin
          if (leaf_done) begin
            if (leaf_limit) begin
              finish_limit <= 1'b1;
              state <= W_FINISH;
            end else begin
              state <= W_RUN;
            end
          end
        end

        W_POP: begin
          frame <= stack_rdata;
          state <= W_RUN;
        end

        default: state <= W_IDLE;
      endcase
    end
  end

  rf_tree_leaf #(
      .CFG(CFG),
      .mem_req_t(mem_req_t),
      .fpu_req_t(fpu_req_t),
      .fpu_rsp_t(fpu_rsp_t),
      .pair_req_t(pair_req_t),
      .pair_rsp_t(pair_rsp_t)
  ) u_leaf (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .invsqrt2(invsqrt2),
      .job_valid(state == W_LEAF),
      .job_ready(leaf_job_ready),
      .job(leaf_job),
      .done_valid(leaf_done),
      .done_limit(leaf_limit),
      .mem_valid(leaf_mem_valid),
      .mem_ready(leaf_mem_ready),
      .mem_req(leaf_mem_req),
      .mem_rsp_valid(leaf_mem_rsp_valid),
      .mem_rsp(leaf_mem_rsp),
      .fpu_valid(leaf_valid),
      .fpu_ready(leaf_ready),
      .fpu_req(leaf_req),
      .fpu_rsp_valid(rsp_valid),
      .fpu_rsp_leaf(rsp_leaf),
      .fpu_rsp(rsp),
      .pair_valid(pair_valid),
      .pair_ready(pair_ready),
      .pair_req(pair_req),
      .pair_rsp_valid(pair_rsp_valid),
      .pair_rsp(pair_rsp)
  );

`ifndef SYNTHESIS
  a_depth_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state != W_IDLE) |-> (32'(depth) + 1 <= 32'(job_logn) + 1) && (32'(depth) < FRAMES));
  a_logn_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready |-> (cmd.logn >= 4'(LEAF_LOGN)) && (32'(cmd.logn) <= CFG.max_logn));
  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pass_valid && !pass_ready |=> pass_valid && $stable(
      pass_cmd
  ));
  a_pass_done_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pass_done_valid |-> passes_open != '0 && pass_done.tag == done_tag);
  a_passes_bound :
  assert property (@(posedge clk) disable iff (!rst_n) passes_open != '1);
  a_idle_no_pass :
  assert property (@(posedge clk) disable iff (!rst_n) state == W_IDLE |-> passes_open == '0);
  a_frame_above_leaf :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == W_RUN) && (frame.step != STEP_RETURN) |-> frame.logn > 4'(LEAF_LOGN));
  a_wipe_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wipe |-> 32'(wipe_index) < FRAMES);
  a_wipe_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wipe |-> state == W_IDLE);
`endif

endmodule
