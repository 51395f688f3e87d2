module rf_kgen_check
  import rf_kgen_pkg::*;
#(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type cmd_t = rf_kgen_pkg::rf_kgen_check_cmd_t,
    parameter type done_t = rf_kgen_pkg::rf_kgen_check_done_t,
    parameter type read_req_t = rf_kgen_pkg::rf_kgen_read_req_t,
    parameter type read_rsp_t = rf_kgen_pkg::rf_kgen_read_rsp_t,
    parameter type pass_cmd_t = rf_pkg::rf_pass_cmd_t,
    parameter type pass_done_t = rf_pkg::rf_pass_done_t,
    parameter type coef_t = rf_pkg::rf_coef_beat_t,
    parameter type ntt_cmd_t = rf_pkg::rf_ntt_cmd_t,
    parameter type ntt_done_t = rf_pkg::rf_ntt_done_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic flush,
    input  logic wipe,
    output logic wipe_done,
    output logic busy,

    // the checks use the Gram-Schmidt bound and q^2 only
    /* verilator lint_off UNUSEDSIGNAL */
    input rf_pkg::rf_kg_scalars_t scalars,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic start_valid,
    output logic start_ready,
    input  cmd_t start,

    output logic  done_valid,
    output done_t done,

    // candidate store of rf_kgen_sample
    output logic      read_valid,
    input  logic      read_ready,
    output read_req_t read_req,
    input  logic      read_rvalid,
    input  read_rsp_t read_rsp,

    // rf_fft passes and coefficient stream
    output logic       pass_valid,
    input  logic       pass_ready,
    output pass_cmd_t  pass_cmd,
    input  logic       pass_done_valid,
    input  pass_done_t pass_done,
    output logic       coef_valid,
    input  logic       coef_ready,
    output coef_t      coef,

    // F partition of rf_ntt
    output logic ntt_cmd_valid,
    input logic ntt_cmd_ready,
    output ntt_cmd_t ntt_cmd,
    input logic ntt_done_valid,
    // the load, transform and store carry no result in their done beat
    /* verilator lint_off UNUSEDSIGNAL */
    input ntt_done_t ntt_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ntt_load_valid,
    input logic ntt_load_ready,
    output logic [rf_pkg::RF_COEF_W-1:0] ntt_load,
    input logic ntt_store_valid,
    output logic ntt_store_ready,
    input logic [rf_pkg::RF_COEF_W-1:0] ntt_store
);

  import rf_pkg::*;

  localparam int unsigned COUNT_W = CFG.max_logn + 2;
  localparam int unsigned AW = RF_WADDR_W;
  localparam int unsigned PASSES = 7;
  localparam int unsigned PASS_W = $clog2(PASSES + 1);
  localparam logic [PASS_W-1:0] LAST_PASS = PASS_W'(PASSES - 1);
  // a read is answered KGEN_READ_LATENCY cycles later, and two more entries keep one read a
  // cycle going
  localparam int unsigned FIFO_DEPTH = KGEN_READ_LATENCY + 2;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(KGEN_READ_LATENCY + 1);

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_PASSES,
    CHECK_NTT
  } state_e;

  typedef enum logic [1:0] {
    NTT_LOAD,
    NTT_FORWARD,
    NTT_STORE
  } ntt_step_e;

  typedef logic [COUNT_W-1:0] count_t;

  state_e state;
  ntt_step_e ntt_step;
  logic [KGEN_LOGN_W-1:0] logn;
  count_t index_mask;
  logic [AW-1:0] half_n;

  logic start_take;
  logic wipe_take;
  logic clear;
  logic finish;
  rf_kgen_check_reason_e finish_reason;

  assign start_ready = (state == CHECK_IDLE) && !flush && !wipe;
  assign start_take = start_valid && start_ready;
  assign wipe_take = wipe && (state == CHECK_IDLE) && !flush;
  assign clear = flush || wipe_take;

  // candidate size
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logn <= '0;
      index_mask <= '0;
      half_n <= '0;
    end else if (clear || finish) begin
      logn <= '0;
      index_mask <= '0;
      half_n <= '0;
    end else if (start_take) begin
      logn <= start.logn;
      index_mask <= COUNT_W'((1 << start.logn) - 1);
      half_n <= AW'(1 << (start.logn - 1'b1));
    end
  end

  // store feed
  // f and g go to rf_fft in one run of 2n reads, f alone to rf_ntt
  logic feed_on;
  logic feed_to_ntt;
  count_t feed_total;
  count_t feed_issued;
  count_t feed_taken;
  logic [KGEN_READ_LATENCY-1:0] read_pending;
  logic [FLIGHT_W-1:0] in_flight;
  logic read_take;
  logic fifo_push;
  logic fifo_in_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic [RF_COEF_W-1:0] fifo_data;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic fifo_clear;
  logic ntt_feed_start;

  assign read_valid = feed_on && (feed_issued != feed_total) &&
    (32'(in_flight) + 32'(fifo_count) < FIFO_DEPTH);
  assign read_take = read_valid && read_ready;

  always_comb begin
    read_req = '0;
    read_req.g = (feed_issued & ~index_mask) != '0;
    read_req.index = RF_LOGN_LIMIT'(feed_issued & index_mask);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= '0;
      in_flight <= '0;
    end else if (clear) begin
      read_pending <= '0;
      in_flight <= '0;
    end else begin
      read_pending <= {read_pending[KGEN_READ_LATENCY-2:0], read_take};
      in_flight <= in_flight + FLIGHT_W'(read_take) - FLIGHT_W'(read_pending[KGEN_READ_LATENCY-1]);
    end
  end

  // a response is taken by the pending bit of its request, so that answers to reads made
  // before a flush are dropped
  assign fifo_push  = read_pending[KGEN_READ_LATENCY-1];
  assign fifo_clear = clear || finish;

  rf_fifo #(
      .data_t(logic [RF_COEF_W-1:0]),
      .DEPTH(FIFO_DEPTH),
      .CLEAR_ON_FLUSH(1'b1)
  ) u_feed (
      .clk(clk),
      .rst_n(rst_n),
      .flush(fifo_clear),
      .in_valid(fifo_push),
      .in_ready(fifo_in_ready),
      .in_data(read_rsp.value),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data(fifo_data),
      .count(fifo_count)
  );

  // coefficient beats
  assign coef_valid = feed_on && !feed_to_ntt && fifo_valid;
  assign ntt_load_valid = feed_on && feed_to_ntt && fifo_valid;
  assign ntt_load = ntt_load_valid ? fifo_data : '0;
  assign fifo_pop = (coef_valid && coef_ready) || (ntt_load_valid && ntt_load_ready);

  always_comb begin
    coef = '0;
    if (coef_valid) begin
      coef.value = 32'($signed(fifo_data));
      coef.last  = (feed_taken & index_mask) == index_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_on <= 1'b0;
      feed_to_ntt <= 1'b0;
      feed_total <= '0;
      feed_issued <= '0;
      feed_taken <= '0;
    end else if (clear || finish) begin
      feed_on <= 1'b0;
      feed_to_ntt <= 1'b0;
      feed_total <= '0;
      feed_issued <= '0;
      feed_taken <= '0;
    end else if (start_take || ntt_feed_start) begin
      feed_on <= 1'b1;
      feed_to_ntt <= ntt_feed_start;
      feed_total <= ntt_feed_start ? index_mask + 1'b1 : COUNT_W'(2) << start.logn;
      feed_issued <= '0;
      feed_taken <= '0;
    end else if (feed_on) begin
      if (read_take) feed_issued <= feed_issued + 1'b1;
      if (fifo_pop) feed_taken <= feed_taken + 1'b1;
      if (fifo_pop && feed_taken + 1'b1 == feed_total) feed_on <= 1'b0;
    end
  end

  // pass chain
  function automatic pass_cmd_t pass_step(logic [PASS_W-1:0] index, logic [KGEN_LOGN_W-1:0] size,
                                          logic [AW-1:0] hn, rf_f64_t q_squared, rf_f64_t gs_bound);
    pass_cmd_t cmd;
    cmd = '0;
    cmd.logn = size;
    cmd.tag = 8'(index);
    unique case (index)
      PASS_W'(0): cmd.op = RF_PASS_LOAD_INT;
      PASS_W'(1): begin
        cmd.op = RF_PASS_LOAD_INT;
        cmd.a  = hn;
        cmd.y0 = hn;
      end
      PASS_W'(2): cmd.op = RF_PASS_FFT;
      PASS_W'(3): begin
        cmd.op = RF_PASS_FFT;
        cmd.a  = hn;
      end
      PASS_W'(4): begin
        cmd.op = RF_PASS_NORM2;
        cmd.b  = hn;
        cmd.y0 = hn << 1;
      end
      PASS_W'(5): begin
        cmd.op = RF_PASS_GS_SUM;
        cmd.a = hn << 1;
        cmd.y0 = hn * AW'(3);
        cmd.scalar = q_squared;
      end
      default: begin
        cmd.op = RF_PASS_CMP_LE;
        cmd.a = hn * AW'(3);
        cmd.scalar = gs_bound;
      end
    endcase
    return cmd;
  endfunction

  logic [PASS_W-1:0] passes_sent;
  logic [PASS_W-1:0] passes_done;
  logic last_pass_done;

  assign pass_valid = (state == CHECK_PASSES) && (32'(passes_sent) < PASSES);
  assign pass_cmd = pass_valid ? pass_step(
      passes_sent, logn, half_n, scalars.q_squared, scalars.gs_bound
  ) : '0;
  assign last_pass_done = (state == CHECK_PASSES) && pass_done_valid && (passes_done == LAST_PASS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_sent <= '0;
      passes_done <= '0;
    end else if (clear || start_take || last_pass_done) begin
      passes_sent <= '0;
      passes_done <= '0;
    end else if (state == CHECK_PASSES) begin
      if (pass_valid && pass_ready) passes_sent <= passes_sent + 1'b1;
      if (pass_done_valid) passes_done <= passes_done + 1'b1;
    end
  end

  // NTT of f mod q
  logic   ntt_sent;
  logic   zero_seen;
  count_t stored;

  assign ntt_feed_start  = last_pass_done && pass_done.flag;
  assign ntt_cmd_valid   = (state == CHECK_NTT) && !ntt_sent;
  assign ntt_store_ready = (state == CHECK_NTT) && (ntt_step == NTT_STORE);

  always_comb begin
    ntt_cmd = '0;
    if (ntt_cmd_valid) begin
      ntt_cmd.logn = logn;
      unique case (ntt_step)
        NTT_LOAD: begin
          ntt_cmd.op = RF_NTT_LOAD;
          ntt_cmd.signed_load = 1'b1;
        end
        NTT_FORWARD: ntt_cmd.op = RF_NTT_FWD;
        default: ntt_cmd.op = RF_NTT_STORE;
      endcase
    end
  end

  // every coefficient is tested as it leaves, whatever was seen before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ntt_step <= NTT_LOAD;
      ntt_sent <= 1'b0;
      zero_seen <= 1'b0;
      stored <= '0;
    end else if (clear || finish) begin
      ntt_step <= NTT_LOAD;
      ntt_sent <= 1'b0;
      zero_seen <= 1'b0;
      stored <= '0;
    end else if (state == CHECK_NTT) begin
      if (ntt_cmd_valid && ntt_cmd_ready) ntt_sent <= 1'b1;
      if (ntt_sent && ntt_done_valid) begin
        ntt_sent <= 1'b0;
        ntt_step <= (ntt_step == NTT_LOAD) ? NTT_FORWARD : NTT_STORE;
      end
      if (ntt_store_valid && ntt_store_ready) begin
        stored <= stored + 1'b1;
        if (ntt_store == '0) zero_seen <= 1'b1;
      end
    end
  end

  // control state
  always_comb begin
    finish = 1'b0;
    finish_reason = KGEN_CHECK_PASS;
    if (last_pass_done && !pass_done.flag) begin
      finish = 1'b1;
      finish_reason = KGEN_CHECK_GRAM_SCHMIDT;
    end
    if ((state == CHECK_NTT) && (ntt_step == NTT_STORE) && ntt_sent && ntt_done_valid) begin
      finish = 1'b1;
      finish_reason = zero_seen ? KGEN_CHECK_INVERTIBLE : KGEN_CHECK_PASS;
    end
    if (flush) finish = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= CHECK_IDLE;
      wipe_done <= 1'b0;
    end else begin
      wipe_done <= wipe_take;
      if (flush) begin
        state <= CHECK_IDLE;
      end else begin
        unique case (state)
          CHECK_IDLE: if (start_take) state <= CHECK_PASSES;
          CHECK_PASSES: begin
            if (finish) state <= CHECK_IDLE;
            else if (ntt_feed_start) state <= CHECK_NTT;
          end
          CHECK_NTT: if (finish) state <= CHECK_IDLE;
          default: state <= CHECK_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      done_valid <= finish;
      done <= '0;
      if (finish) done.reason <= finish_reason;
    end
  end

  assign busy = (state != CHECK_IDLE) || (read_pending != '0);

`ifndef SYNTHESIS
  // handshakes
  a_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    start_valid && !start_ready |=> start_valid && $stable(
      start
  ));
  a_start_logn :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_take |-> start.logn >= KGEN_LOGN_W'(RF_MIN_LOGN) &&
      start.logn <= KGEN_LOGN_W'(CFG.max_logn));
  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pass_valid && !pass_ready |=> pass_valid && $stable(
      pass_cmd
  ));
  a_ntt_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    ntt_cmd_valid && !ntt_cmd_ready |=> ntt_cmd_valid && $stable(
      ntt_cmd
  ));
  a_coef_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    coef_valid && !coef_ready |=> coef_valid && $stable(
      coef
  ));
  a_ntt_load_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    ntt_load_valid && !ntt_load_ready |=> ntt_load_valid && $stable(
      ntt_load
  ));
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid);
  a_wipe_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wipe |-> !busy && !flush && !start_valid);

  // store reads
  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_pending[KGEN_READ_LATENCY-1] |-> read_rvalid);
  a_feed_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready);
  a_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_take |-> 32'(read_req.index) < (1 << logn));

  // completions come in command order, and only the comparison raises the flag
  a_pass_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pass_done_valid |-> state == CHECK_PASSES && passes_done < passes_sent);
  a_pass_done_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pass_done_valid |-> pass_done.tag == 8'(passes_done));
  a_pass_flag :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pass_done_valid && passes_done != LAST_PASS |-> !pass_done.flag);
  a_ntt_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    ntt_done_valid |-> state == CHECK_NTT && ntt_sent);

  // the NTT load and the store take exactly n coefficients
  a_ntt_fed :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    ntt_sent && ntt_done_valid && ntt_step == NTT_LOAD |-> !feed_on);
  a_all_stored :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    finish && state == CHECK_NTT |-> stored == index_mask + 1'b1);
  a_store_only :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    ntt_store_valid |-> ntt_store_ready);
  a_done_of_check :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> $past(state != CHECK_IDLE));
  a_ntt_state_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    state != CHECK_NTT |-> !zero_seen && stored == '0 && ntt_step == NTT_LOAD);
`endif

endmodule
