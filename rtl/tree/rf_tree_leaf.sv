module rf_tree_leaf
  import rf_tree_pkg::*;
#(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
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
    // job from the walker
    input logic job_valid,
    output logic job_ready,
    input leaf_job_t job,
    output logic done_valid,
    output logic done_limit,
    // work memory and key region through rf_fft
    output logic mem_valid,
    input logic mem_ready,
    output mem_req_t mem_req,
    input logic mem_rsp_valid,
    input rf_pkg::rf_cplx_t mem_rsp,
    // rf_fpu leaf ports
    output logic [CFG.fp_pipes-1:0] fpu_valid,
    input logic [CFG.fp_pipes-1:0] fpu_ready,
    output fpu_req_t fpu_req[CFG.fp_pipes],
    input logic [CFG.fp_pipes-1:0] fpu_rsp_valid,
    input logic [CFG.fp_pipes-1:0] fpu_rsp_leaf,
    input fpu_rsp_t fpu_rsp[CFG.fp_pipes],
    // sampler pairs
    output logic pair_valid,
    input logic pair_ready,
    output pair_req_t pair_req,
    input logic pair_rsp_valid,
    // the round count of a pair is statistics only
    /* verilator lint_off UNUSEDSIGNAL */
    input pair_rsp_t pair_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned PIPES = CFG.fp_pipes;
  localparam int unsigned READS = 10;
  localparam int unsigned READ_W = $clog2(READS + 1);
  localparam int unsigned WRITES = 4;

  // reads in order of use
  localparam int unsigned RD_T1 = 0;
  localparam int unsigned RD_RIGHT_L10 = 2;
  localparam int unsigned RD_RIGHT_LEAF = 3;
  localparam int unsigned RD_T0 = 4;
  localparam int unsigned RD_L10 = 6;
  localparam int unsigned RD_LEFT_L10 = 8;
  localparam int unsigned RD_LEFT_LEAF = 9;

  typedef enum logic [3:0] {
    LS_IDLE,
    LS_ADDSUB,
    LS_LSPLIT,
    LS_PAIR_B,
    LS_TB0_CHILD,
    LS_PAIR_A,
    LS_LMERGE,
    LS_TB0_FIRST,
    LS_TB0_SECOND,
    LS_DRAIN
  } leaf_step_e;

  leaf_step_e step;
  logic waiting;
  logic side;
  logic limit_q;
  leaf_job_t job_q;
  logic [63:0] invsqrt8;

  assign invsqrt8  = {invsqrt2[63], invsqrt2[62:52] - 11'd1, invsqrt2[51:0]};
  assign job_ready = (step == LS_IDLE) && !flush;

  // leaf registers
  rf_pkg::rf_cplx_t operand_q[READS];
  rf_pkg::rf_cplx_t sum_q;
  rf_pkg::rf_cplx_t diff_q;
  rf_pkg::rf_cplx_t w23_q;
  rf_pkg::rf_cplx_t w01_q;
  rf_pkg::rf_cplx_t y23_q;
  rf_pkg::rf_cplx_t y01_q;
  rf_pkg::rf_cplx_t x01_q;
  rf_pkg::rf_cplx_t tb_q[2];
  rf_pkg::rf_cplx_t z_q[WRITES];

  // results that belong to the leaf engine
  logic [PIPES-1:0] result_valid;
  leaf_step_e result_step[PIPES];
  logic step_result;

  // a flush starts a new epoch, so results of operations issued before it are ignored
  logic [3:0] epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) epoch <= '0;
    else if (flush) epoch <= epoch + 1'b1;
  end

  always_comb begin
    step_result = 1'b0;
    for (int p = 0; p < PIPES; p++) begin
      result_valid[p] = fpu_rsp_valid[p] && fpu_rsp_leaf[p] && (fpu_rsp[p].tag[15:12] == epoch);
      result_step[p] = leaf_step_e'(fpu_rsp[p].tag[3:0]);
      step_result |= result_valid[p] && result_step[p] == step;
    end
  end

  // memory reads in a fixed order, writes of z1 and z0 as they appear
  logic [READ_W-1:0] read_issued;
  logic [READ_W-1:0] read_returned;
  logic [WRITES-1:0] write_pending;
  logic [$clog2(WRITES)-1:0] write_index;
  logic read_want;
  logic read_stalled;
  logic write_turn;
  logic mem_fire;

  // a read that was offered keeps the port until it is taken
  always_comb begin
    read_want   = (step != LS_IDLE) && !limit_q && (read_issued != READ_W'(READS));
    write_turn  = (write_pending != '0) && !read_stalled;
    write_index = '0;
    for (int w = WRITES - 1; w >= 0; w--) begin
      if (write_pending[w]) write_index = 2'(w);
    end
    mem_valid = write_turn || read_want;
    mem_req   = '0;
    if (write_turn) begin
      mem_req.write = 1'b1;
      mem_req.src   = rf_pkg::RF_SRC_WORK;
      case (write_index)
        2'd0: mem_req.addr = job_q.z1;
        2'd1: mem_req.addr = job_q.z1 + 1'b1;
        2'd2: mem_req.addr = job_q.z0;
        default: mem_req.addr = job_q.z0 + 1'b1;
      endcase
      mem_req.data = z_q[write_index];
    end else begin
      mem_req.write = 1'b0;
      case (32'(read_issued))
        RD_T1: mem_req.addr = job_q.t1;
        RD_T1 + 1: mem_req.addr = job_q.t1 + 1'b1;
        RD_T0: mem_req.addr = job_q.t0;
        RD_T0 + 1: mem_req.addr = job_q.t0 + 1'b1;
        RD_RIGHT_L10: mem_req.addr = job_q.node + ADDR_W'(4);
        RD_RIGHT_LEAF: mem_req.addr = job_q.node + ADDR_W'(5);
        RD_L10: mem_req.addr = job_q.node;
        RD_L10 + 1: mem_req.addr = job_q.node + ADDR_W'(1);
        RD_LEFT_L10: mem_req.addr = job_q.node + ADDR_W'(2);
        default: mem_req.addr = job_q.node + ADDR_W'(3);
      endcase
      mem_req.src = (read_issued < READ_W'(RD_RIGHT_L10)) ||
        (read_issued inside {READ_W'(RD_T0), READ_W'(RD_T0 + 1)}) ?
        rf_pkg::RF_SRC_WORK : rf_pkg::RF_SRC_REGION;
    end
  end

  assign mem_fire = mem_valid && mem_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_stalled <= 1'b0;
    else if (flush) read_stalled <= 1'b0;
    else read_stalled <= mem_valid && !mem_ready && !mem_req.write;
  end

  logic [WRITES-1:0] write_pending_next;

  always_comb begin
    write_pending_next = write_pending;
    if (mem_fire && mem_req.write) write_pending_next[write_index] = 1'b0;
    if (result_valid[0] && result_step[0] == LS_LMERGE && step == LS_LMERGE) begin
      write_pending_next = write_pending_next | (side ? 4'b1100 : 4'b0011);
    end
  end

  logic [READ_W-1:0] need_reads;
  logic operands_ready;

  // reads that each step waits for
  always_comb begin
    need_reads = '0;
    case (step)
      LS_ADDSUB: need_reads = side ? '0 : READ_W'(RD_T1 + 2);
      LS_PAIR_B, LS_TB0_CHILD, LS_PAIR_A:
      need_reads = side ? READ_W'(RD_LEFT_LEAF + 1) : READ_W'(RD_RIGHT_LEAF + 1);
      LS_TB0_FIRST, LS_TB0_SECOND: need_reads = READ_W'(RD_L10 + 2);
      default: need_reads = '0;
    endcase
    operands_ready = read_returned >= need_reads;
  end

  // floating-point operation of a step; the two tb0 entries are independent and
  // take pipes 0 and 1 together where the build has two
  logic fpu_issue;
  logic pair_pipes;

  function automatic fpu_req_t step_op(leaf_step_e at);
    fpu_req_t req;
    req = '0;
    req.tag = {epoch, 8'd0, 4'(at)};
    case (at)
      LS_ADDSUB: begin
        req.op = rf_pkg::RF_FPU_ADDSUB;
        req.x0 = side ? tb_q[0] : operand_q[RD_T1];
        req.x1 = side ? tb_q[1] : operand_q[RD_T1+1];
      end
      LS_LSPLIT: begin
        req.op = rf_pkg::RF_FPU_LSPLIT;
        req.x0 = diff_q;
        req.x1 = sum_q;
        req.x2.re = invsqrt8;
      end
      LS_TB0_CHILD: begin
        req.op = rf_pkg::RF_FPU_TB0;
        req.x0 = w23_q;
        req.x1 = y23_q;
        req.x2 = side ? operand_q[RD_LEFT_L10] : operand_q[RD_RIGHT_L10];
        req.x3 = w01_q;
      end
      LS_LMERGE: begin
        req.op = rf_pkg::RF_FPU_LMERGE;
        req.x0 = y01_q;
        req.x1 = y23_q;
        req.x2.re = invsqrt2;
      end
      LS_TB0_FIRST, LS_TB0_SECOND: begin
        req.op = rf_pkg::RF_FPU_TB0;
        req.x0 = (at == LS_TB0_SECOND) ? operand_q[RD_T1+1] : operand_q[RD_T1];
        req.x1 = (at == LS_TB0_SECOND) ? z_q[1] : z_q[0];
        req.x2 = (at == LS_TB0_SECOND) ? operand_q[RD_L10+1] : operand_q[RD_L10];
        req.x3 = (at == LS_TB0_SECOND) ? operand_q[RD_T0+1] : operand_q[RD_T0];
      end
      default: req.op = rf_pkg::RF_FPU_PASS;
    endcase
    return req;
  endfunction

  assign pair_pipes = (PIPES > 1) && (step == LS_TB0_FIRST);
  assign fpu_issue = !waiting && operands_ready &&
      (step inside {LS_ADDSUB, LS_LSPLIT, LS_TB0_CHILD, LS_LMERGE, LS_TB0_FIRST, LS_TB0_SECOND});

  always_comb begin
    fpu_valid = '0;
    fpu_valid[0] = fpu_issue;
    fpu_req[0] = step_op(step);
    for (int p = 1; p < PIPES; p++) begin
      fpu_valid[p] = fpu_issue && pair_pipes && p == 1;
      fpu_req[p] = step_op(LS_TB0_SECOND);
    end
  end

  // sampler pair of the current step
  logic pair_issue;

  always_comb begin
    pair_req = '0;
    pair_req.tag = {7'd0, side};
    if (step == LS_PAIR_B) begin
      pair_req.center0 = w23_q.re;
      pair_req.center1 = w23_q.im;
      pair_req.leaf = side ? operand_q[RD_LEFT_LEAF].im : operand_q[RD_RIGHT_LEAF].im;
    end else begin
      pair_req.center0 = x01_q.re;
      pair_req.center1 = x01_q.im;
      pair_req.leaf = side ? operand_q[RD_LEFT_LEAF].re : operand_q[RD_RIGHT_LEAF].re;
    end
    pair_issue = !waiting && operands_ready && (step inside {LS_PAIR_B, LS_PAIR_A});
  end

  assign pair_valid = pair_issue;

  rf_pkg::rf_cplx_t pair_floats;

  assign pair_floats = '{re: int_to_f64(32'(pair_rsp.z0)), im: int_to_f64(32'(pair_rsp.z1))};

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= LS_IDLE;
      waiting <= 1'b0;
      side <= 1'b0;
      limit_q <= 1'b0;
      done_valid <= 1'b0;
      read_issued <= '0;
      read_returned <= '0;
      write_pending <= '0;
    end else if (flush) begin
      step <= LS_IDLE;
      waiting <= 1'b0;
      side <= 1'b0;
      limit_q <= 1'b0;
      done_valid <= 1'b0;
      read_issued <= '0;
      read_returned <= '0;
      write_pending <= '0;
    end else begin
      done_valid <= 1'b0;
      if (mem_fire && !mem_req.write) read_issued <= read_issued + 1'b1;
      write_pending <= write_pending_next;
      if (mem_rsp_valid && step != LS_IDLE) read_returned <= read_returned + 1'b1;

      case (step)
        LS_IDLE: begin
          if (job_valid) begin
            step <= LS_ADDSUB;
            side <= 1'b0;
            limit_q <= 1'b0;
            read_issued <= '0;
            read_returned <= '0;
          end
        end

        LS_ADDSUB, LS_LSPLIT, LS_TB0_CHILD, LS_LMERGE, LS_TB0_SECOND: begin
          if (fpu_issue) waiting <= 1'b1;
          if (step_result) begin
            waiting <= 1'b0;
            case (step)
              LS_ADDSUB: step <= LS_LSPLIT;
              LS_LSPLIT: step <= LS_PAIR_B;
              LS_TB0_CHILD: step <= LS_PAIR_A;
              LS_LMERGE: step <= side ? LS_DRAIN : LS_TB0_FIRST;
              default: begin
                side <= 1'b1;
                step <= LS_ADDSUB;
              end
            endcase
          end
        end

        LS_TB0_FIRST: begin
          if (fpu_issue) begin
            waiting <= pair_pipes;
            step <= LS_TB0_SECOND;
          end
        end

        LS_PAIR_B, LS_PAIR_A: begin
          if (pair_issue && pair_ready) waiting <= 1'b1;
          if (pair_rsp_valid && waiting) begin
            waiting <= 1'b0;
            if (pair_rsp.limit) begin
              limit_q <= 1'b1;
              step <= LS_DRAIN;
            end else begin
              step <= (step == LS_PAIR_B) ? LS_TB0_CHILD : LS_LMERGE;
            end
          end
        end

        LS_DRAIN: begin
          if (read_returned == read_issued && write_pending == '0 && !mem_valid) begin
            done_valid <= 1'b1;
            step <= LS_IDLE;
          end
        end

        default: step <= LS_IDLE;
      endcase
    end
  end

  assign done_limit = limit_q;

  // the leaf registers hold key and target material, so a flush clears them
  always_ff @(posedge clk) begin
    if (flush) begin
      job_q <= '0;
      operand_q <= '{default: '0};
      sum_q <= '0;
      diff_q <= '0;
      w23_q <= '0;
      w01_q <= '0;
      y23_q <= '0;
      y01_q <= '0;
      x01_q <= '0;
      tb_q <= '{default: '0};
      z_q <= '{default: '0};
    end else begin
      if (job_valid && job_ready) job_q <= job;
      if (mem_rsp_valid && step != LS_IDLE) operand_q[read_returned] <= mem_rsp;
      for (int p = 0; p < PIPES; p++) begin
        if (result_valid[p]) begin
          case (result_step[p])
            LS_ADDSUB: begin
              sum_q  <= fpu_rsp[p].y0;
              diff_q <= fpu_rsp[p].y1;
            end
            LS_LSPLIT: begin
              w23_q <= fpu_rsp[p].y0;
              w01_q <= fpu_rsp[p].y1;
            end
            LS_TB0_CHILD: x01_q <= fpu_rsp[p].y0;
            LS_LMERGE: begin
              z_q[side?2 : 0] <= fpu_rsp[p].y0;
              z_q[side?3 : 1] <= fpu_rsp[p].y1;
            end
            LS_TB0_FIRST: tb_q[0] <= fpu_rsp[p].y0;
            LS_TB0_SECOND: tb_q[1] <= fpu_rsp[p].y0;
            default: ;
          endcase
        end
      end
      if (pair_rsp_valid && waiting) begin
        if (step == LS_PAIR_B) y23_q <= pair_floats;
        else y01_q <= pair_floats;
      end
    end
  end

`ifndef SYNTHESIS
  a_fpu_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (fpu_valid & ~fpu_ready) == '0);
  a_second_pipe_tb0_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fpu_valid & ~PIPES'(1)) != '0 |-> step == LS_TB0_FIRST && fpu_valid[0]);
  a_pair_tag :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pair_rsp_valid |-> pair_rsp.tag == {7'd0, side});
  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n || flush) result_valid != '0 |-> step != LS_IDLE);
  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_returned <= read_issued && 32'(read_issued) <= READS);
  a_mem_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    mem_valid && !mem_ready |=> mem_valid);
  a_pair_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pair_valid && !pair_ready |=> pair_valid && $stable(
      pair_req
  ));
  a_no_pair_response_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pair_rsp_valid |-> waiting && (step inside {LS_PAIR_B, LS_PAIR_A}));
`endif

endmodule
