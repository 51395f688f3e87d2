module rf_fctx_job #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type job_t = rf_pkg::rf_f_job_t,
    parameter type done_t = rf_pkg::rf_f_done_t
) (
    input logic clk,
    input logic rst_n,

    // job from rf_seq
    input logic job_valid,
    output logic job_ready,
    input job_t job,
    output logic busy,
    input logic job_abort,
    input logic fault,
    output logic done_valid,
    output done_t done,
    input logic wipe_request,

    // flows
    output job_t job_q,
    output logic tw_first,
    input rf_pkg::rf_f64_t tw_re,
    output rf_pkg::rf_f64_t invsqrt2,
    output logic keyx_start,
    output logic sign_start,
    output logic kgen_start,
    input logic keyx_done_valid,
    input done_t keyx_done,
    input logic sign_done_valid,
    input done_t sign_done,
    input logic kgen_done_valid,
    input done_t kgen_done,
    output logic flows_on,
    output logic flow_abort,
    output logic halting,
    output logic halted,
    output logic job_flush,
    output logic unit_flush,
    output logic datapath_clear,

    // context wipe
    output logic wiping,
    output logic wipe_pass_valid,
    input logic pass_ready,
    input logic pass_done,
    output logic wipe_ntt_valid,
    output logic [1:0] wipe_part,
    input logic ntt_ready,
    input logic ntt_done,
    input logic tape_full,
    input logic rd_clean,
    output logic kgen_wipe,
    input logic kgen_wipe_done,
    output logic kgen_wiping,

    // DMA clients of the context, for the abort bound
    input logic rd_idle,
    input logic wr_idle
);

  import rf_pkg::*;

  localparam int unsigned MAX_N = rf_max_n(CFG);
  localparam int unsigned WIPE_LIMIT = 2 * MAX_N;
  localparam int unsigned STOP_LIMIT = 64;
  // a KEYGEN stops at the end of a solver step, 2^(MAX_LOGN+2) cycles at most
  localparam int unsigned KGEN_STOP_LIMIT = (1 << (CFG.max_logn + 3)) + 192;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_CONST,
    JOB_RUN,
    JOB_FLUSH,
    JOB_WIPE,
    JOB_HALT
  } job_state_e;

  job_state_e job_state;
  logic key_job;
  logic kgen_job;
  logic [RF_TW_LATENCY:0] tw_pipe;
  logic abort_seen;
  done_t stop_done;
  logic wipe_pass_sent;
  logic wipe_pass_done;
  logic wipe_ntt_sent;
  logic wipe_ntt_done;
  logic wipe_tape_full;
  logic kgen_wipe_sent;
  logic wipe_kgen_done;
  logic wipe_finished;
  logic wipe_end;
  logic post_wipe;
  logic wipe_request_q;

  rf_status_e flow_status;
  logic flow_done_valid;
  done_t flow_done;

  always_comb begin
    flow_done_valid = keyx_done_valid || sign_done_valid || kgen_done_valid;
    flow_done = sign_done;
    if (keyx_done_valid) flow_done = keyx_done;
    if (kgen_done_valid) flow_done = kgen_done;
    flow_status = flow_done.status;
  end

  assign job_ready = job_state == JOB_IDLE && !fault && !wipe_request_q;
  assign busy = job_state != JOB_IDLE;
  assign tw_first = tw_pipe[0];
  assign flows_on = job_state == JOB_CONST || job_state == JOB_RUN;
  assign flow_abort = (job_abort || abort_seen) && flows_on;
  // the flows drop their command valids the cycle after the abort, so the units
  // they drive are flushed in the cycle the abort arrives
  assign unit_flush = job_state == JOB_FLUSH || wipe_end || (flow_abort && !abort_seen);
  assign wiping = job_state == JOB_WIPE;
  assign halted = job_state == JOB_HALT;
  // the datapath registers are held at zero whenever no flow runs, wipes included,
  // so they read zero from the first cycle of any wipe
  assign datapath_clear = !flows_on;
  assign kgen_wipe = wiping && !kgen_wipe_sent;
  assign wipe_finished = wipe_pass_done && wipe_ntt_done && wipe_tape_full && wipe_kgen_done &&
    rd_clean;
  assign wipe_pass_valid = wiping && !wipe_pass_sent;
  assign wipe_ntt_valid = wiping && !wipe_ntt_sent && !wipe_ntt_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state <= JOB_IDLE;
      job_q <= '0;
      key_job <= 1'b0;
      kgen_job <= 1'b0;
      keyx_start <= 1'b0;
      sign_start <= 1'b0;
      kgen_start <= 1'b0;
      kgen_wipe_sent <= 1'b0;
      kgen_wiping <= 1'b0;
      tw_pipe <= '0;
      invsqrt2 <= '0;
      job_flush <= 1'b0;
      done_valid <= 1'b0;
      done <= '0;
      abort_seen <= 1'b0;
      halting <= 1'b0;
      stop_done <= '0;
      wipe_pass_sent <= 1'b0;
      wipe_pass_done <= 1'b0;
      wipe_ntt_sent <= 1'b0;
      wipe_part <= '0;
      wipe_ntt_done <= 1'b0;
      wipe_tape_full <= 1'b0;
      wipe_kgen_done <= 1'b0;
      wipe_end <= 1'b0;
      post_wipe <= 1'b0;
      wipe_request_q <= 1'b0;
    end else begin
      wipe_request_q <= wipe_request;
      wipe_end <= 1'b0;
      keyx_start <= 1'b0;
      sign_start <= 1'b0;
      kgen_start <= 1'b0;
      job_flush <= 1'b0;
      done_valid <= 1'b0;
      tw_pipe <= {tw_pipe[RF_TW_LATENCY-1:0], 1'b0};
      if (flow_abort) abort_seen <= 1'b1;
      if (kgen_wipe) kgen_wiping <= 1'b1;
      else if (kgen_wipe_done) kgen_wiping <= 1'b0;

      unique case (job_state)
        // the wipe after reset leaves like the wipe after a completed job, without an entry
        JOB_IDLE: begin
          if (wipe_request_q) begin
            abort_seen <= 1'b0;
            post_wipe  <= 1'b1;
            job_state  <= JOB_FLUSH;
          end else if (job_valid && !fault) begin
            job_q <= job;
            key_job <= job.desc.opcode == RF_OP_LOAD_KEY;
            kgen_job <= job.desc.opcode == RF_OP_KEYGEN;
            tw_pipe <= {{RF_TW_LATENCY{1'b0}}, 1'b1};
            job_flush <= 1'b1;
            abort_seen <= 1'b0;
            post_wipe <= 1'b0;
            job_state <= JOB_CONST;
          end
        end

        JOB_CONST: begin
          if (tw_pipe[RF_TW_LATENCY]) begin
            invsqrt2   <= tw_re;
            keyx_start <= key_job;
            kgen_start <= kgen_job;
            sign_start <= !key_job && !kgen_job;
            job_state  <= JOB_RUN;
          end
        end

        JOB_RUN: begin
          if (flow_done_valid) begin
            // an aborted job and one ended by a slave error leave through the context wipe
            if (abort_seen || flow_abort || flow_status == RF_ST_DMA_ERROR) begin
              stop_done <= flow_done;
              if (flow_status != RF_ST_DMA_ERROR) stop_done.status <= RF_ST_ABORTED;
              job_state <= JOB_FLUSH;
            end else begin
              // the entry leaves now and the context wipes before it takes the next job
              done_valid <= 1'b1;
              done <= flow_done;
              post_wipe <= 1'b1;
              job_state <= JOB_FLUSH;
            end
          end
        end

        JOB_FLUSH: begin
          wipe_pass_sent <= 1'b0;
          wipe_pass_done <= 1'b0;
          wipe_ntt_sent <= 1'b0;
          wipe_part <= '0;
          wipe_ntt_done <= 1'b0;
          wipe_tape_full <= 1'b0;
          wipe_kgen_done <= 1'b0;
          // a wipe of rf_kgen cut by a fault runs on unkilled and is waited for, not restarted
          kgen_wipe_sent <= kgen_wiping && !kgen_wipe_done;
          job_state <= JOB_WIPE;
        end

        // work memory clear pass, four NTT clears, tape buffer refill with zeros
        JOB_WIPE: begin
          if (wipe_pass_valid && pass_ready) wipe_pass_sent <= 1'b1;
          if (wipe_pass_sent && pass_done) wipe_pass_done <= 1'b1;
          if (wipe_ntt_valid && ntt_ready) wipe_ntt_sent <= 1'b1;
          if (wipe_ntt_sent && ntt_done) begin
            wipe_ntt_sent <= 1'b0;
            wipe_part <= wipe_part + 1'b1;
            if (wipe_part == 2'd3) wipe_ntt_done <= 1'b1;
          end
          if (tape_full) wipe_tape_full <= 1'b1;
          kgen_wipe_sent <= 1'b1;
          if (kgen_wipe_done) wipe_kgen_done <= 1'b1;
          if (wipe_finished) begin
            job_flush <= 1'b1;
            wipe_end <= 1'b1;
            if (halting) begin
              job_state <= JOB_HALT;
            end else if (post_wipe) begin
              job_state <= JOB_IDLE;
            end else begin
              done_valid <= 1'b1;
              done <= stop_done;
              job_state <= JOB_IDLE;
            end
          end
        end

        default: ;
      endcase

      // a bus fault drops the job, wipes the context once and holds until reset
      if (fault && !halting) begin
        halting <= 1'b1;
        done_valid <= 1'b0;
        job_state <= JOB_FLUSH;
      end
    end
  end

`ifndef SYNTHESIS
  // abort and wipe bounds
  logic [$clog2(WIPE_LIMIT+2)-1:0] wipe_cycles;
  logic [$clog2(KGEN_STOP_LIMIT+2)-1:0] stop_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_cycles <= '0;
      stop_cycles <= '0;
    end else begin
      if (!wiping) wipe_cycles <= '0;
      else if (32'(wipe_cycles) <= WIPE_LIMIT) wipe_cycles <= wipe_cycles + 1'b1;
      if (!(job_state == JOB_RUN && abort_seen && rd_idle && wr_idle)) stop_cycles <= '0;
      else if (stop_cycles != '1) stop_cycles <= stop_cycles + 1'b1;
    end
  end

  a_wipe_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wipe_cycles) <= WIPE_LIMIT);
  a_abort_stop_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(stop_cycles) <= (kgen_job ? KGEN_STOP_LIMIT : STOP_LIMIT));
  a_aborted_never_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    wiping && wipe_finished && !halting && !post_wipe && !fault |=>
      done_valid && done.status != RF_ST_OK);
  a_one_done_per_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    wiping && wipe_finished && post_wipe |=> !done_valid);
  a_kgen_wipe_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    wiping && !wipe_kgen_done |-> 32'(wipe_cycles) <= MAX_N + 10);
  a_kgen_wipe_once :
  assert property (@(posedge clk) disable iff (!rst_n) kgen_wipe |-> !kgen_wiping);
  a_kgen_wipe_ends :
  assert property (@(posedge clk) disable iff (!rst_n) kgen_wipe_done |-> kgen_wiping);
  a_one_flow_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {keyx_start, sign_start, kgen_start}
  ));
  a_wipe_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    wipe_request_q |-> job_state == JOB_IDLE || halting);
  a_halt_holds :
  assert property (@(posedge clk) disable iff (!rst_n) job_state == JOB_HALT |=> job_state == JOB_HALT);
`endif

endmodule
