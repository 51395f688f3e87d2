module rf_ntru_ctrl #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type solve_cmd_t = rf_pkg::rf_solve_cmd_t,
    parameter type solve_done_t = rf_pkg::rf_solve_done_t,
    parameter type beat_t = rf_pkg::rf_small_beat_t,
    parameter type prime_req_t = rf_pkg::rf_prime_req_t,
    parameter type prime_t = rf_pkg::rf_prime_t,
    parameter type sched_req_t = rf_pkg::rf_sched_req_t,
    parameter type sched_t = rf_pkg::rf_sched_t,
    parameter type cmd_t = rf_ntru_pkg::rf_ntru_cmd_t,
    parameter type done_t = rf_ntru_pkg::rf_ntru_done_t,
    parameter type gcd_req_t = rf_ntru_gcd_pkg::gcd_req_t,
    parameter type gcd_rsp_t = rf_ntru_gcd_pkg::gcd_rsp_t,
    parameter type reduce_t = rf_ntru_pkg::rf_ntru_reduce_t,
    parameter type reduce_done_t = rf_ntru_pkg::rf_ntru_reduce_done_t,
    parameter type trace_t = rf_ntru_pkg::rf_ntru_trace_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic wipe,
    output logic wipe_done,
    output logic busy,

    input  logic       solve_valid,
    output logic       solve_ready,
    input  solve_cmd_t solve_cmd,

    input  logic  small_in_valid,
    output logic  small_in_ready,
    input  beat_t small_in,

    output logic        solve_done_valid,
    output solve_done_t solve_done,

    input  logic  read_valid,
    output logic  read_ready,
    output logic  small_out_valid,
    input  logic  small_out_ready,
    output beat_t small_out,

    output logic       prime_req_valid,
    output prime_req_t prime_req,
    input  prime_t     prime,

    output logic       sched_req_valid,
    output sched_req_t sched_req,
    input  sched_t     sched,

    output logic core_cmd_valid,
    input logic core_cmd_ready,
    output cmd_t core_cmd,
    input logic core_done_valid,
    input done_t core_done,
    output logic core_row_valid,
    input logic core_row_ready,
    output logic core_row_write,
    output rf_ntru_pkg::row_addr_t core_row_addr,
    output rf_ntru_pkg::row_t core_row_wdata,
    input logic core_row_rvalid,
    input rf_ntru_pkg::row_t core_row_rdata,

    output logic gcd_start,
    output logic [rf_ntru_gcd_pkg::LOGN_W-1:0] gcd_logn,
    output logic gcd_wipe,
    input logic gcd_busy,
    input logic gcd_done,
    input logic gcd_ok,
    input logic gcd_req_valid,
    input gcd_req_t gcd_req,
    output logic gcd_rsp_valid,
    output gcd_rsp_t gcd_rsp,

    output logic reduce_valid,
    input logic reduce_ready,
    output reduce_t reduce,
    input logic reduce_done_valid,
    input reduce_done_t reduce_done,
    input logic reduce_cmd_valid,
    output logic reduce_cmd_ready,
    input cmd_t reduce_cmd,
    output logic reduce_cmd_done_valid,
    output done_t reduce_cmd_done,
    input logic reduce_row_valid,
    output logic reduce_row_ready,
    input logic reduce_row_write,
    input rf_ntru_pkg::row_addr_t reduce_row_addr,
    input rf_ntru_pkg::row_t reduce_row_wdata,
    output logic reduce_row_rvalid,
    output rf_ntru_pkg::row_t reduce_row_rdata,
    input logic reduce_trace_valid,
    input trace_t reduce_trace,

    output logic   trace_valid,
    output trace_t trace
);

  import rf_ntru_pkg::*;
  import rf_ntru_solve_pkg::*;
  import rf_ntru_map_pkg::*;

  step_e step_q;
  step_e step_d;

  // solve
  logic [3:0] logn_q;
  logic [7:0] tag_q;
  rf_pkg::rf_solve_result_e result_q;
  logic readable_q;
  logic size_q;
  logic issued_q;
  logic [1:0] wait_q;

  // position in the schedule
  depth_t depth_q;
  depth_t target_q;
  logic ascent_q;
  logic lifting_q;
  logic poly_q;
  prime_index_t index_q;
  row_addr_t plane_q;

  // schedule rows and the map of the depth
  descent_row_t dsched_q;
  logic [WORDS_W-1:0] dsrc_words_q;
  ascent_row_t asched_q;
  logic [WORDS_W-1:0] anear_words_q;
  gcd_row_t gsched_q;
  descent_map_t dmap_q;
  row_addr_t dsrc_f_q;
  row_addr_t dsrc_g_q;
  ascent_map_t amap_q;
  row_addr_t afg_f_q;
  row_addr_t afg_g_q;
  row_addr_t amove_f_q;
  row_addr_t amove_g_q;
  gcd_map_t gmap_q;
  row_addr_t grf_q;
  row_addr_t grg_q;
  row_addr_t gfp_q;
  row_addr_t ggp_q;
  row_addr_t final_f_q;
  row_addr_t final_g_q;

  logic core_wiped_q;
  logic gcd_wiped_q;
  logic parity_q;

  logic op_step;
  logic job_step;
  logic last_prime;
  prime_index_t crt_primes;
  logic advance;
  logic solve_fire;
  logic read_fire;
  logic [3:0] logm_in;
  logic [3:0] logm_lift;
  row_addr_t pr_out;
  row_addr_t pr_lift;
  row_addr_t pr_top;
  logic job_valid;
  row_job_e job_kind;
  row_addr_t job_base0;
  row_addr_t job_base1;
  row_addr_t job_dest0;
  row_addr_t job_dest1;
  row_addr_t job_rows;
  logic job_done;
  logic range_ok;
  logic gcd_serve;
  logic row_valid;
  logic row_write;
  row_addr_t row_addr;
  row_t row_wdata;
  logic reducing;
  logic own_trace_valid;
  trace_t own_trace;
  cmd_t cmd;
  logic scale_busy;

  function automatic logic [3:0] plane_shift(logic [3:0] logm);
    return (logm >= 4'd2) ? logm - 4'd2 : 4'd0;
  endfunction

  function automatic row_addr_t rows_of(logic [3:0] logm);
    return (logm >= 4'd2) ? row_addr_t'(1) << (logm - 4'd2) : row_addr_t'(1);
  endfunction

  assign logm_in = logn_q - 4'(depth_q) + 4'd1;
  assign logm_lift = logn_q - 4'(depth_q);
  assign pr_out = rows_of(logm_in - 4'd1);
  assign pr_lift = rows_of(logm_lift);
  assign pr_top = rows_of(logn_q);
  assign reducing = step_q == ST_R_START || step_q == ST_R_WAIT;

  assign op_step = step_q inside {ST_D_TWID, ST_D_RES_F, ST_D_FWD_F, ST_D_NORM_F, ST_D_INV_F,
                                  ST_D_RES_G, ST_D_FWD_G, ST_D_NORM_G, ST_D_INV_G, ST_C_CRT,
                                  ST_C_CENTER, ST_T_MSUB_F, ST_T_MSUB_G, ST_L_TWID, ST_L_RES_P,
                                  ST_L_FWD_P, ST_L_RES_S, ST_L_FWD_S, ST_L_LIFT, ST_L_TWR,
                                  ST_L_INV};
  assign job_step = step_q inside {ST_INTAKE, ST_T_FILL, ST_A_MOVE, ST_F_CHECK, ST_READ};

  // a step advances on the done of its op, job or fetch
  always_comb begin
    advance = 1'b0;
    unique case (step_q)
      ST_D_SCHED, ST_G_SCHED, ST_A_SCHED: advance = wait_q == 2'd3;
      ST_D_PRIME, ST_C_PRIME, ST_L_PRIME: advance = wait_q == 2'd2;
      ST_G_RUN: advance = issued_q && gcd_done;
      ST_D_END, ST_T_END, ST_L_END, ST_DONE: advance = 1'b1;
      ST_ALIGN: advance = !parity_q;
      ST_R_START: advance = reduce_ready;
      ST_R_WAIT: advance = reduce_done_valid;
      ST_WIPE: advance = core_wiped_q && gcd_wiped_q;
      default: begin
        if (op_step) advance = issued_q && core_done_valid;
        if (job_step) advance = issued_q && job_done;
      end
    endcase
  end

  assign last_prime = index_q + 1 == (step_q inside {ST_C_PRIME, ST_C_CRT} ? crt_primes :
                                      lifting_q ? asched_q.lift_primes :
                                      dsched_q.fg_primes);

  // next step
  always_comb begin
    step_d = step_q;
    unique case (step_q)
      ST_IDLE: begin
        if (solve_fire) step_d = ST_INTAKE;
        else if (read_fire) step_d = ST_READ;
        else if (wipe) step_d = ST_WIPE;
      end
      ST_INTAKE: step_d = ST_ALIGN;
      ST_ALIGN: step_d = ST_D_SCHED;
      ST_D_SCHED: step_d = ST_D_PRIME;
      ST_D_PRIME: step_d = ST_D_TWID;
      ST_D_TWID: step_d = ST_D_RES_F;
      ST_D_RES_F: step_d = ST_D_FWD_F;
      ST_D_FWD_F: step_d = ST_D_NORM_F;
      ST_D_NORM_F: step_d = ST_D_INV_F;
      ST_D_INV_F: step_d = ST_D_RES_G;
      ST_D_RES_G: step_d = ST_D_FWD_G;
      ST_D_FWD_G: step_d = ST_D_NORM_G;
      ST_D_NORM_G: step_d = ST_D_INV_G;
      ST_D_INV_G: step_d = last_prime ? ST_C_PRIME : ST_D_PRIME;
      ST_C_PRIME: step_d = ST_C_CRT;
      ST_C_CRT: step_d = last_prime ? ST_C_CENTER : ST_C_PRIME;
      ST_C_CENTER: begin
        if (!poly_q) step_d = lifting_q ? ST_L_PRIME : ST_C_PRIME;
        else step_d = lifting_q ? ST_L_END : ST_D_END;
      end
      ST_D_END: begin
        if (size_q) step_d = ST_DONE;
        else if (depth_q != target_q) step_d = ST_D_SCHED;
        else if (!ascent_q) step_d = ST_G_SCHED;
        else step_d = ST_L_PRIME;
      end
      ST_G_SCHED: step_d = ST_G_RUN;
      ST_G_RUN: step_d = gcd_ok ? ST_T_FILL : ST_DONE;
      ST_T_FILL: step_d = ST_T_MSUB_F;
      ST_T_MSUB_F: step_d = ST_T_MSUB_G;
      ST_T_MSUB_G: step_d = ST_T_END;
      ST_T_END: step_d = size_q ? ST_DONE : ST_A_SCHED;
      ST_A_SCHED: step_d = (4'(depth_q) + 4'd1 == logn_q) ? ST_L_PRIME : ST_A_MOVE;
      ST_A_MOVE: step_d = (depth_q != '0) ? ST_D_SCHED : ST_L_PRIME;
      ST_L_PRIME: step_d = ST_L_TWID;
      ST_L_TWID: step_d = ST_L_RES_P;
      ST_L_RES_P: step_d = (logm_lift >= 4'd2) ? ST_L_FWD_P : ST_L_RES_S;
      ST_L_FWD_P: step_d = ST_L_RES_S;
      ST_L_RES_S: step_d = ST_L_FWD_S;
      ST_L_FWD_S: step_d = ST_L_LIFT;
      ST_L_LIFT: step_d = (logm_lift >= 4'd3) ? ST_L_TWR : ST_L_INV;
      ST_L_TWR: step_d = ST_L_INV;
      ST_L_INV: step_d = last_prime ? ST_C_PRIME : ST_L_PRIME;
      ST_L_END: step_d = size_q ? ST_DONE : ST_R_START;
      ST_R_START: step_d = ST_R_WAIT;
      ST_R_WAIT: begin
        if (reduce_done.result != rf_pkg::RF_SOLVE_OK) step_d = ST_DONE;
        else if (depth_q == '0) step_d = ST_F_CHECK;
        else step_d = ST_A_SCHED;
      end
      ST_F_CHECK: step_d = ST_DONE;
      ST_DONE, ST_READ, ST_WIPE: step_d = ST_IDLE;
      default: step_d = ST_IDLE;
    endcase
  end

  assign solve_ready = step_q == ST_IDLE && !wipe;
  assign solve_fire = solve_valid && solve_ready;
  assign read_ready = step_q == ST_IDLE && readable_q && !solve_valid && !wipe;
  assign read_fire = read_valid && read_ready;
  assign busy = step_q != ST_IDLE;

  // schedule rows: two depths requested on consecutive cycles, served two cycles later
  always_comb begin
    sched_req_valid = 1'b0;
    sched_req.depth = '0;
    if (step_q inside {ST_D_SCHED, ST_G_SCHED, ST_A_SCHED} && wait_q < 2'd2) begin
      sched_req_valid = 1'b1;
      unique case (step_q)
        ST_D_SCHED: sched_req.depth = (wait_q == 2'd0) ? depth_q : depth_q - 1'b1;
        ST_A_SCHED: sched_req.depth = (wait_q == 2'd0) ? depth_q : depth_q + 1'b1;
        default: sched_req.depth = depth_t'(logn_q);
      endcase
    end
  end

  assign prime_req_valid = step_q inside {ST_D_PRIME, ST_C_PRIME, ST_L_PRIME} && wait_q == 2'd0;
  assign prime_req.index = index_q;

  // core commands of the controller, its prime and the scale of its inverse transforms
  rf_ntru_ctrl_op #(
      .CFG(CFG),
      .prime_t(prime_t),
      .cmd_t(cmd_t)
  ) u_op (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .step(step_q),
      .advance(advance),
      .wait_count(wait_q),
      .last_prime(last_prime),
      .logm_in(logm_in),
      .logm_lift(logm_lift),
      .lifting(lifting_q),
      .poly(poly_q),
      .index(index_q),
      .plane(plane_q),
      .fg_primes(dsched_q.fg_primes),
      .fg_hi(dsched_q.hi),
      .dsrc_words(dsrc_words_q),
      .dsrc_f(dsrc_f_q),
      .dsrc_g(dsrc_g_q),
      .dmap(dmap_q),
      .lift_fg_words(asched_q.fg_words),
      .lift_primes(asched_q.lift_primes),
      .lift_bits(asched_q.lift_bits),
      .anear_words(anear_words_q),
      .afg_f(afg_f_q),
      .afg_g(afg_g_q),
      .amap(amap_q),
      .gsched(gsched_q),
      .gmap(gmap_q),
      .gfp(gfp_q),
      .ggp(ggp_q),
      .prime(prime),
      .cmd(cmd),
      .crt_primes(crt_primes),
      .scale_busy(scale_busy)
  );

  // row jobs
  always_comb begin
    job_valid = job_step && !issued_q;
    job_kind  = JOB_NONE;
    job_base0 = '0;
    job_base1 = '0;
    job_dest0 = '0;
    job_dest1 = '0;
    job_rows  = pr_top;
    unique case (step_q)
      ST_INTAKE: begin
        job_kind  = JOB_INTAKE;
        job_base1 = pr_top;
      end
      ST_T_FILL: begin
        job_kind  = JOB_FILL;
        job_base0 = gfp_q;
        job_base1 = ggp_q;
        job_dest0 = gmap_q.kq;
        job_rows  = row_addr_t'(gsched_q.fg_big_words);
      end
      ST_A_MOVE: begin
        job_kind  = JOB_MOVE;
        job_base0 = amove_f_q;
        job_base1 = amove_g_q;
        job_dest0 = amap_q.fp;
        job_dest1 = amap_q.gp;
        job_rows  = row_addr_t'(anear_words_q) << plane_shift(logm_lift - 4'd1);
      end
      ST_F_CHECK: begin
        job_kind  = JOB_CHECK;
        job_base0 = final_f_q;
        job_base1 = final_g_q;
      end
      ST_READ: begin
        job_kind  = JOB_READ;
        job_base0 = final_f_q;
        job_base1 = final_g_q;
      end
      default: ;
    endcase
  end

  assign gcd_serve = step_q == ST_G_RUN;
  assign gcd_start = step_q == ST_G_RUN && !issued_q;
  assign gcd_logn  = logn_q;
  assign gcd_wipe  = step_q == ST_WIPE && !issued_q;

  rf_ntru_ctrl_rows #(
      .beat_t(beat_t),
      .gcd_req_t(gcd_req_t),
      .gcd_rsp_t(gcd_rsp_t)
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .job_valid(job_valid),
      .job_kind(job_kind),
      .job_base0(job_base0),
      .job_base1(job_base1),
      .job_dest0(job_dest0),
      .job_dest1(job_dest1),
      .job_rows(job_rows),
      .job_done(job_done),
      .range_ok(range_ok),
      .small_in_valid(small_in_valid),
      .small_in_ready(small_in_ready),
      .small_in(small_in),
      .small_out_valid(small_out_valid),
      .small_out_ready(small_out_ready),
      .small_out(small_out),
      .gcd_serve(gcd_serve),
      .gcd_rf(grf_q),
      .gcd_rg(grg_q),
      .gcd_u(gmap_q.u),
      .gcd_v(gmap_q.v),
      .gcd_req_valid(gcd_req_valid),
      .gcd_req(gcd_req),
      .gcd_rsp_valid(gcd_rsp_valid),
      .gcd_rsp(gcd_rsp),
      .row_valid(row_valid),
      .row_ready(core_row_ready),
      .row_write(row_write),
      .row_addr(row_addr),
      .row_wdata(row_wdata),
      .row_rvalid(core_row_rvalid),
      .row_rdata(core_row_rdata)
  );

  // the core ports follow the reduction while it runs
  always_comb begin
    core_cmd_valid = op_step && !issued_q || step_q == ST_WIPE && !issued_q;
    core_cmd = cmd;
    core_row_valid = row_valid;
    core_row_write = row_write;
    core_row_addr = row_addr;
    core_row_wdata = row_wdata;
    if (reducing) begin
      core_cmd_valid = reduce_cmd_valid;
      core_cmd = reduce_cmd;
      core_row_valid = reduce_row_valid;
      core_row_write = reduce_row_write;
      core_row_addr = reduce_row_addr;
      core_row_wdata = reduce_row_wdata;
    end
  end

  assign reduce_cmd_ready = reducing && core_cmd_ready;
  assign reduce_cmd_done_valid = reducing && core_done_valid;
  assign reduce_cmd_done = core_done;
  assign reduce_row_ready = reducing && core_row_ready;
  assign reduce_row_rvalid = reducing && core_row_rvalid;
  assign reduce_row_rdata = core_row_rdata;

  always_comb begin
    reduce = '0;
    reduce.logn = logn_q;
    reduce.depth = 4'(depth_q);
    reduce.base_f = afg_f_q;
    reduce.base_g = afg_g_q;
    reduce.fg_words = asched_q.fg_words;
    reduce.base_F = amap_q.out_f;
    reduce.base_G = amap_q.out_g;
    reduce.base_k = amap_q.k;
    reduce.lift_bits = asched_q.lift_bits;
    reduce.lo = asched_q.lo;
    reduce.hi = asched_q.hi;
    reduce.steps = asched_q.steps;
  end
  assign reduce_valid = step_q == ST_R_START;

  // checkpoints
  always_comb begin
    own_trace_valid = 1'b0;
    own_trace = '0;
    own_trace.depth = 4'(depth_q);
    unique case (step_q)
      ST_D_END: begin
        own_trace_valid  = 1'b1;
        own_trace.kind   = TRACE_FG;
        own_trace.base_f = dmap_q.res_f;
        own_trace.base_g = dmap_q.res_g;
        own_trace.words  = dsched_q.fg_words;
      end
      ST_T_END: begin
        own_trace_valid  = 1'b1;
        own_trace.kind   = TRACE_FG_TOP;
        own_trace.base_f = gfp_q;
        own_trace.base_g = ggp_q;
        own_trace.words  = gsched_q.fg_big_words;
      end
      ST_L_END: begin
        own_trace_valid  = 1'b1;
        own_trace.kind   = TRACE_LIFT;
        own_trace.base_f = amap_q.out_f;
        own_trace.base_g = amap_q.out_g;
        own_trace.words  = asched_q.lift_words;
      end
      default: ;
    endcase
  end

  assign trace_valid = own_trace_valid || reducing && reduce_trace_valid;
  assign trace = own_trace_valid ? own_trace : reduce_trace;

  // completion
  assign solve_done_valid = step_q == ST_DONE;
  assign solve_done.result = result_q;
  assign solve_done.tag = tag_q;
  assign wipe_done = step_q == ST_WIPE && advance;

  // rf_fft issues butterflies on the parity of a toggle that runs from reset, so the descent
  // starts on an even cycle of the same toggle, and every later step keeps its parity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) parity_q <= 1'b0;
    else parity_q <= !parity_q;
  end

  // sequencer registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= ST_IDLE;
      issued_q <= 1'b0;
      wait_q <= '0;
      logn_q <= '0;
      tag_q <= '0;
      result_q <= rf_pkg::RF_SOLVE_OK;
      readable_q <= 1'b0;
      size_q <= 1'b0;
      depth_q <= '0;
      target_q <= '0;
      ascent_q <= 1'b0;
      lifting_q <= 1'b0;
      poly_q <= 1'b0;
      index_q <= '0;
      plane_q <= '0;
      core_wiped_q <= 1'b0;
      gcd_wiped_q <= 1'b0;
    end else if (flush) begin
      step_q <= ST_IDLE;
      issued_q <= 1'b0;
      wait_q <= '0;
      tag_q <= '0;
      result_q <= rf_pkg::RF_SOLVE_OK;
      size_q <= 1'b0;
      depth_q <= '0;
      target_q <= '0;
      ascent_q <= 1'b0;
      lifting_q <= 1'b0;
      poly_q <= 1'b0;
      index_q <= '0;
      plane_q <= '0;
      core_wiped_q <= 1'b0;
      gcd_wiped_q <= 1'b0;
      if (step_q != ST_IDLE && step_q != ST_READ) readable_q <= 1'b0;
    end else begin
      if (advance || step_q == ST_IDLE) step_q <= step_d;
      if (advance) begin
        issued_q <= 1'b0;
        wait_q   <= '0;
      end else if (op_step || job_step || step_q inside {ST_G_RUN, ST_WIPE}) begin
        issued_q <= 1'b1;
      end else if (step_q inside {ST_D_SCHED, ST_G_SCHED, ST_A_SCHED, ST_D_PRIME, ST_C_PRIME,
                                  ST_L_PRIME}) begin
        wait_q <= wait_q + 1'b1;
      end

      if (op_step && issued_q && core_done_valid && step_q inside {ST_C_CENTER, ST_T_MSUB_F,
                                                                  ST_T_MSUB_G}) begin
        size_q <= size_q || core_done.size;
      end

      if (step_q == ST_WIPE) begin
        if (issued_q && core_done_valid) core_wiped_q <= 1'b1;
        if (issued_q && gcd_done) gcd_wiped_q <= 1'b1;
      end else begin
        core_wiped_q <= 1'b0;
        gcd_wiped_q  <= 1'b0;
      end

      unique case (step_q)
        ST_IDLE: begin
          if (solve_fire) begin
            logn_q <= solve_cmd.logn;
            tag_q <= solve_cmd.tag;
            readable_q <= 1'b0;
            result_q <= rf_pkg::RF_SOLVE_OK;
          end
          size_q <= 1'b0;
          depth_q <= '0;
          target_q <= '0;
          ascent_q <= 1'b0;
          lifting_q <= 1'b0;
          poly_q <= 1'b0;
          index_q <= '0;
          plane_q <= '0;
        end
        ST_INTAKE: begin
          if (advance) begin
            depth_q  <= depth_t'(1);
            target_q <= depth_t'(logn_q);
          end
        end
        ST_D_INV_G: begin
          if (advance) begin
            if (last_prime) begin
              index_q <= '0;
              plane_q <= '0;
              poly_q  <= 1'b0;
            end else begin
              index_q <= index_q + 1'b1;
              plane_q <= plane_q + pr_out;
            end
          end
        end
        ST_C_CRT: if (advance) index_q <= last_prime ? '0 : index_q + 1'b1;
        ST_C_CENTER: begin
          if (advance) begin
            poly_q  <= !poly_q;
            index_q <= '0;
            plane_q <= '0;
          end
        end
        ST_D_END: begin
          if (advance) begin
            size_q <= 1'b0;
            if (size_q) result_q <= rf_pkg::RF_SOLVE_SIZE;
            else if (depth_q != target_q) depth_q <= depth_q + 1'b1;
            else if (ascent_q) lifting_q <= 1'b1;
          end
        end
        ST_G_RUN: if (advance && !gcd_ok) result_q <= rf_pkg::RF_SOLVE_GCD;
        ST_T_END: begin
          if (advance) begin
            size_q <= 1'b0;
            if (size_q) result_q <= rf_pkg::RF_SOLVE_SIZE;
            depth_q  <= depth_t'(logn_q - 4'd1);
            ascent_q <= 1'b1;
          end
        end
        ST_A_SCHED: begin
          if (advance && 4'(depth_q) + 4'd1 == logn_q) lifting_q <= 1'b1;
        end
        ST_A_MOVE: begin
          if (advance) begin
            if (depth_q != '0) begin
              target_q <= depth_q;
              depth_q  <= depth_t'(1);
            end else begin
              lifting_q <= 1'b1;
            end
          end
        end
        ST_L_INV: begin
          if (advance) begin
            if (last_prime) begin
              index_q <= '0;
              plane_q <= '0;
            end else begin
              index_q <= index_q + 1'b1;
              plane_q <= plane_q + pr_lift;
            end
          end
        end
        ST_L_END: begin
          if (advance) begin
            size_q <= 1'b0;
            lifting_q <= 1'b0;
            if (size_q) result_q <= rf_pkg::RF_SOLVE_SIZE;
          end
        end
        ST_R_WAIT: begin
          if (advance) begin
            if (reduce_done.result != rf_pkg::RF_SOLVE_OK) result_q <= reduce_done.result;
            else if (depth_q != '0) depth_q <= depth_q - 1'b1;
          end
        end
        ST_F_CHECK: begin
          if (advance && !range_ok) result_q <= rf_pkg::RF_SOLVE_RANGE;
        end
        ST_DONE:  readable_q <= result_q == rf_pkg::RF_SOLVE_OK;
        ST_WIPE:  if (advance) readable_q <= 1'b0;
        default:  ;
      endcase
    end
  end

  // schedule rows and map of the step, cleared while idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsched_q <= '0;
      dsrc_words_q <= '0;
      asched_q <= '0;
      anear_words_q <= '0;
      gsched_q <= '0;
      dmap_q <= '0;
      dsrc_f_q <= '0;
      dsrc_g_q <= '0;
      amap_q <= '0;
      afg_f_q <= '0;
      afg_g_q <= '0;
      amove_f_q <= '0;
      amove_g_q <= '0;
      gmap_q <= '0;
      grf_q <= '0;
      grg_q <= '0;
      gfp_q <= '0;
      ggp_q <= '0;
    end else if (flush || step_q == ST_IDLE && !readable_q || step_q == ST_WIPE) begin
      dsched_q <= '0;
      dsrc_words_q <= '0;
      asched_q <= '0;
      anear_words_q <= '0;
      gsched_q <= '0;
      dmap_q <= '0;
      dsrc_f_q <= '0;
      dsrc_g_q <= '0;
      amap_q <= '0;
      afg_f_q <= '0;
      afg_g_q <= '0;
      amove_f_q <= '0;
      amove_g_q <= '0;
      gmap_q <= '0;
      grf_q <= '0;
      grg_q <= '0;
      gfp_q <= '0;
      ggp_q <= '0;
    end else begin
      unique case (step_q)
        ST_D_SCHED: begin
          if (wait_q == 2'd2) begin
            dsched_q.fg_primes <= PRIME_W'(sched.fg_primes);
            dsched_q.fg_words <= WORDS_W'(sched.fg_words);
            dsched_q.hi <= BITS_W'(sched.hi);
          end
          if (wait_q == 2'd3) dsrc_words_q <= WORDS_W'(sched.fg_words);
          if (wait_q == 2'd0) begin
            dmap_q <= descent_map(logn_q, 4'(depth_q));
            if (depth_q == depth_t'(1)) begin
              dsrc_f_q <= '0;
              dsrc_g_q <= pr_top;
            end else begin
              dsrc_f_q <= dmap_q.res_f;
              dsrc_g_q <= dmap_q.res_g;
            end
          end
        end
        ST_G_SCHED: begin
          if (wait_q == 2'd2) begin
            gsched_q.fg_words <= WORDS_W'(sched.fg_words);
            gsched_q.fg_big_bits <= BITS_W'(sched.fg_big_bits);
            gsched_q.fg_big_words <= WORDS_W'(sched.fg_big_words);
          end
          if (wait_q == 2'd0) begin
            gmap_q <= gcd_map(logn_q);
            grf_q  <= dmap_q.res_f;
            grg_q  <= dmap_q.res_g;
            gfp_q  <= ascent_map(logn_q, logn_q - 4'd1).fp;
            ggp_q  <= ascent_map(logn_q, logn_q - 4'd1).gp;
          end
        end
        ST_A_SCHED: begin
          if (wait_q == 2'd2) begin
            asched_q.lo <= BITS_W'(sched.lo);
            asched_q.hi <= BITS_W'(sched.hi);
            asched_q.fg_words <= WORDS_W'(sched.fg_words);
            asched_q.lift_bits <= BITS_W'(sched.lift_bits);
            asched_q.lift_words <= WORDS_W'(sched.lift_words);
            asched_q.lift_primes <= PRIME_W'(sched.lift_primes);
            asched_q.steps <= 10'(sched.steps);
            asched_q.fg_big_words <= WORDS_W'(sched.fg_big_words);
          end
          if (wait_q == 2'd3) anear_words_q <= WORDS_W'(sched.fg_big_words);
          if (wait_q == 2'd0) begin
            amap_q <= ascent_map(logn_q, 4'(depth_q));
            amove_f_q <= amap_q.out_f;
            amove_g_q <= amap_q.out_g;
            if (depth_q == '0) begin
              afg_f_q <= '0;
              afg_g_q <= pr_top;
            end else begin
              afg_f_q <= descent_map(logn_q, 4'(depth_q)).res_f;
              afg_g_q <= descent_map(logn_q, 4'(depth_q)).res_g;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // rows of F and G of depth 0, kept for the reads until a wipe or the next solve
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_f_q <= '0;
      final_g_q <= '0;
    end else if (step_q == ST_WIPE || solve_fire) begin
      final_f_q <= '0;
      final_g_q <= '0;
    end else if (step_q == ST_A_SCHED && wait_q == 2'd0 && depth_q == '0) begin
      final_f_q <= ascent_map(logn_q, 4'd0).out_f;
      final_g_q <= ascent_map(logn_q, 4'd0).out_g;
    end
  end

`ifndef SYNTHESIS
  // cycles of the solve outside the reduction, from the cycle after the last beat of g
  int unsigned solve_count;
  logic counting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_count <= 0;
      counting <= 1'b0;
    end else if (flush || step_q == ST_DONE) begin
      solve_count <= 0;
      counting <= 1'b0;
    end else begin
      if (small_in_valid && small_in_ready && small_in.last) counting <= 1'b1;
      if (counting && !reducing && step_q != ST_ALIGN) solve_count <= solve_count + 1;
    end
  end

  // cycles of each phase, ended by the step that closes it
  int unsigned phase_count;
  logic phase_end;
  int unsigned phase_expect;

  assign phase_end = advance && step_q inside {ST_INTAKE, ST_ALIGN, ST_D_END, ST_T_END, ST_A_SCHED, ST_A_MOVE,
                                               ST_L_END, ST_R_WAIT, ST_DONE};

  always_comb begin
    phase_expect = 0;
    unique case (step_q)
      ST_D_END: phase_expect = descent_step_cycles(32'(logn_q), 32'(depth_q));
      ST_T_END: phase_expect = gcd_phase_cycles(32'(logn_q)) + top_cycles(32'(logn_q));
      ST_A_SCHED: phase_expect = SCHED_COST;
      ST_A_MOVE: phase_expect = move_cycles(32'(logn_q), 32'(depth_q));
      ST_L_END: phase_expect = lift_cycles(32'(logn_q), 32'(depth_q));
      ST_DONE:
      phase_expect = (result_q == rf_pkg::RF_SOLVE_OK || result_q == rf_pkg::RF_SOLVE_RANGE) ? final_cycles(
          32'(logn_q)) + 1 : 0;
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_count <= 0;
    else if (flush || step_q == ST_IDLE || phase_end) phase_count <= 0;
    else if (!reducing && step_q != ST_ALIGN) phase_count <= phase_count + 1;
  end

  a_phase_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) phase_end && phase_expect != 0 |-> phase_count + 1 == phase_expect)
  else
    $error(
        "phase ending in step %0d took %0d cycles, not %0d", step_q, phase_count + 1, phase_expect
    );

  a_solve_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) step_q == ST_DONE && result_q inside {rf_pkg::RF_SOLVE_OK, rf_pkg::RF_SOLVE_RANGE} |-> solve_count + 1 == solve_cycles(
      32'(logn_q)
  ))
  else
    $error(
        "solve of logn %0d took %0d cycles, not %0d",
        logn_q,
        solve_count + 1,
        solve_cycles(
            32'(logn_q)
        )
    );
  a_gcd_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) step_q == ST_DONE && result_q == rf_pkg::RF_SOLVE_GCD |-> solve_count + 1 == gcd_end_cycles(
      32'(logn_q)
  ));
  a_core_ready :
  assert property (@(posedge clk) disable iff (!rst_n) core_cmd_valid && !reducing && !flush |-> core_cmd_ready);
  a_row_ready :
  assert property (@(posedge clk) disable iff (!rst_n) core_row_valid && !reducing |-> core_row_ready);
  a_scale_ready :
  assert property (@(posedge clk) disable iff (!rst_n) core_cmd_valid && !reducing && core_cmd.op == NTRU_INV |-> !scale_busy);
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) core_done_valid && !reducing |-> issued_q && (op_step || step_q == ST_WIPE));
  a_gcd_words :
  assert property (@(posedge clk) disable iff (!rst_n) gcd_start |-> 32'(gsched_q.fg_words) == rf_ntru_gcd_pkg::gcd_words(
      32'(logn_q)
  ));
  a_gcd_idle :
  assert property (@(posedge clk) disable iff (!rst_n) gcd_start || gcd_wipe |-> !gcd_busy);
  // the row is that of the logn held at the request, because a solve taken in the cycle after a
  // flush replaces logn_q before the rows of a fetch cut off arrive
  a_sched_table :
  assert property (@(posedge clk) disable iff (!rst_n) sched_req_valid |-> ##2 sched == sched_of(
      32'($past(logn_q, 2)), 32'($past(sched_req.depth, 2))
  ));
  a_solve_logn :
  assert property (@(posedge clk) disable iff (!rst_n) solve_fire |-> solve_cmd.logn >= 4'(rf_pkg::RF_MIN_LOGN) && 32'(solve_cmd.logn) <= CFG.max_logn);
  a_reduce_words :
  assert property (@(posedge clk) disable iff (!rst_n) step_q == ST_R_WAIT && reduce_done_valid && reduce_done.result == rf_pkg::RF_SOLVE_OK |-> reduce_done.words == asched_q.fg_big_words);
  a_wipe_alone :
  assert property (@(posedge clk) disable iff (!rst_n) wipe |-> step_q == ST_IDLE && !solve_valid);
  // a flush abandons the wipe, so only a wipe with no flush before its last cycle is timed
  a_wipe_length :
  assert property (@(posedge clk) disable iff (!rst_n) step_q == ST_IDLE && wipe && !flush ##1 !flush [* wipe_cycles(
      CFG.max_logn
  ) - 1] |=> wipe_done);
  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) solve_done_valid |=> !solve_done_valid);
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !busy && !core_cmd_valid && !core_row_valid && !gcd_start);
`endif

endmodule
