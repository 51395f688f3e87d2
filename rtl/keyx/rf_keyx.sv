module rf_keyx #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type job_t = rf_pkg::rf_f_job_t,
    parameter type done_t = rf_pkg::rf_f_done_t,
    parameter type dma_cmd_t = rf_pkg::rf_dma_cmd_t,
    parameter type dma_rbeat_t = rf_pkg::rf_dma_rbeat_t,
    parameter type spg_cmd_t = rf_pkg::rf_spg_cmd_t,
    parameter type byte_beat_t = rf_pkg::rf_byte_beat_t,
    parameter type pass_cmd_t = rf_pkg::rf_pass_cmd_t,
    parameter type coef_t = rf_pkg::rf_coef_beat_t,
    parameter type leaf_req_t = rf_pkg::rf_leaf_mem_req_t,
    parameter type region_req_t = rf_pkg::rf_region_req_t,
    parameter type ntt_cmd_t = rf_pkg::rf_ntt_cmd_t,
    parameter type ntt_done_t = rf_pkg::rf_ntt_done_t
) (
    input logic clk,
    input logic rst_n,

    // job
    input logic start,
    input job_t job,
    input logic job_abort,
    input logic kill,
    output logic busy,
    output logic done_valid,
    output done_t done,
    // the leaf checks use three of the scalars
    /* verilator lint_off UNUSEDSIGNAL */
    input rf_pkg::rf_scalars_t scalars,
    /* verilator lint_on UNUSEDSIGNAL */

    // DMA read client
    output logic dma_cmd_valid,
    input logic dma_cmd_ready,
    output dma_cmd_t dma_cmd,
    input logic dma_beat_valid,
    output logic dma_beat_ready,
    input dma_rbeat_t dma_beat,
    input logic dma_idle,

    // sponge 2
    output logic spg_flush,
    output logic spg_cmd_valid,
    input logic spg_cmd_ready,
    output spg_cmd_t spg_cmd,
    input logic spg_cmd_done,
    output logic spg_absorb_valid,
    input logic spg_absorb_ready,
    output byte_beat_t spg_absorb,
    input logic spg_state_valid,
    input logic [rf_pkg::RF_KECCAK_W-1:0] spg_state,
    input logic [7:0] spg_state_pos,

    // rf_fft passes, coefficient stream and leaf access
    output logic pass_valid,
    input logic pass_ready,
    output pass_cmd_t pass_cmd,
    input logic pass_done,
    input logic [7:0] pass_done_tag,
    output logic coef_valid,
    input logic coef_ready,
    output coef_t coef,
    output logic leaf_valid,
    input logic leaf_ready,
    output leaf_req_t leaf_req,
    input logic leaf_rsp_valid,
    input rf_pkg::rf_cplx_t leaf_rsp,

    // key region rows
    output logic region_valid,
    output region_req_t region_req,

    // F partition of rf_ntt
    output logic ntt_cmd_valid,
    input logic ntt_cmd_ready,
    output ntt_cmd_t ntt_cmd,
    input logic ntt_done_valid,
    // only the flag of a check is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ntt_done_t ntt_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ntt_load_valid,
    input logic ntt_load_ready,
    output logic [15:0] ntt_load,
    input logic ntt_store_valid,
    output logic ntt_store_ready,
    input logic [15:0] ntt_store
);

  import rf_pkg::*;
  import rf_keyx_pkg::*;

  localparam int unsigned PK_COEFS = RF_ROW_W / RF_COEF_W;
  // cycles from an abort seen with the DMA client idle to the completion
  localparam int unsigned ABORT_CYCLES = 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_TREE,
    ST_NTT,
    ST_CLEAR,
    ST_ABORT,
    ST_FINISH
  } state_e;

  state_e state;
  // the key address is the only descriptor field used after the start
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  rf_status_e status;
  logic [LOGN_W-1:0] logn;
  logic [AW-1:0] n;
  logic [AW-1:0] half_n;
  logic aborted;
  logic abort_q;
  logic abort_start;
  logic side_clear;
  logic key_bad;
  issue_e ntt_state;
  logic [4:0] step;
  logic [7:0] pass_tag;
  logic passes_idle;

  // image, prefix and tree sides
  logic load_start;
  logic load_done;
  logic load_error;
  logic load_pass_valid;
  pass_cmd_t load_pass_cmd;
  logic load_ntt_valid;
  ntt_cmd_t load_ntt_cmd;
  logic load_region_valid;
  region_req_t load_region_req;
  logic load_beat_ready;
  logic load_dma_valid;
  logic load_spg_cmd_valid;
  logic load_absorb_valid;
  logic load_coef_valid;
  logic load_ntt_load_valid;
  logic tree_start;
  logic tree_done;
  logic leaf_fail;
  logic tree_pass_valid;
  pass_cmd_t tree_pass_cmd;
  logic tree_region_valid;
  region_req_t tree_region_req;
  logic tree_leaf_valid;

  assign load_start = state == ST_IDLE && start;

  // The abort is taken from a register, as it is decoded from the sequencer state two units
  // away. The context flushes the receivers in the cycle it raises the abort, so every command
  // is held back in the cycle after, before the state catches up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_q <= 1'b0;
    else abort_q <= job_abort && !kill;
  end

  assign abort_start = abort_q && state inside {ST_LOAD, ST_TREE, ST_NTT, ST_CLEAR};
  assign side_clear = kill || abort_start;

  always_comb begin
    dma_cmd = '0;
    dma_cmd.addr = job_q.desc.key_addr;
    dma_cmd.len = 32'(n) << 3;
  end

  rf_keyx_load #(
      .CFG(CFG),
      .dma_rbeat_t(dma_rbeat_t),
      .spg_cmd_t(spg_cmd_t),
      .byte_beat_t(byte_beat_t),
      .pass_cmd_t(pass_cmd_t),
      .coef_t(coef_t),
      .region_req_t(region_req_t),
      .ntt_cmd_t(ntt_cmd_t)
  ) u_load (
      .clk(clk),
      .rst_n(rst_n),
      .start(load_start),
      .clear(side_clear),
      .logn(logn),
      .n(n),
      .half_n(half_n),
      .done(load_done),
      .read_error(load_error),
      .dma_cmd_valid(load_dma_valid),
      .dma_cmd_ready(dma_cmd_ready),
      .dma_beat_valid(dma_beat_valid),
      .dma_beat_ready(load_beat_ready),
      .dma_beat(dma_beat),
      .spg_cmd_valid(load_spg_cmd_valid),
      .spg_cmd_ready(spg_cmd_ready),
      .spg_cmd(spg_cmd),
      .spg_cmd_done(spg_cmd_done),
      .spg_absorb_valid(load_absorb_valid),
      .spg_absorb_ready(spg_absorb_ready),
      .spg_absorb(spg_absorb),
      .spg_state_valid(spg_state_valid),
      .spg_state(spg_state),
      .spg_state_pos(spg_state_pos),
      .pass_valid(load_pass_valid),
      .pass_ready(pass_ready),
      .pass_cmd(load_pass_cmd),
      .passes_idle(passes_idle),
      .coef_valid(load_coef_valid),
      .coef_ready(coef_ready),
      .coef(coef),
      .ntt_cmd_valid(load_ntt_valid),
      .ntt_cmd_ready(ntt_cmd_ready),
      .ntt_cmd(load_ntt_cmd),
      .ntt_done_valid(ntt_done_valid),
      .ntt_load_valid(load_ntt_load_valid),
      .ntt_load_ready(ntt_load_ready),
      .ntt_load(ntt_load),
      .region_valid(load_region_valid),
      .region_req(load_region_req)
  );

  assign dma_cmd_valid = load_dma_valid && !abort_start;
  assign spg_cmd_valid = load_spg_cmd_valid && !abort_start;
  assign spg_absorb_valid = load_absorb_valid && !abort_start;
  assign coef_valid = load_coef_valid && !abort_start;
  assign ntt_load_valid = load_ntt_load_valid && !abort_start;

  // after an abort the rest of the image is dropped, so the client drains even where the
  // context cancels it late
  assign dma_beat_ready = load_beat_ready || state == ST_ABORT;

  assign tree_start = state == ST_LOAD && load_done && !load_error && !abort_start;

  rf_keyx_tree #(
      .CFG(CFG),
      .pass_cmd_t(pass_cmd_t),
      .leaf_req_t(leaf_req_t),
      .region_req_t(region_req_t)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .start(tree_start),
      .clear(side_clear),
      .logn(logn),
      .half_n(half_n),
      .scalars(scalars),
      .done(tree_done),
      .leaf_fail(leaf_fail),
      .pass_valid(tree_pass_valid),
      .pass_ready(pass_ready),
      .pass_cmd(tree_pass_cmd),
      .passes_idle(passes_idle),
      .leaf_valid(tree_leaf_valid),
      .leaf_ready(leaf_ready),
      .leaf_req(leaf_req),
      .leaf_rsp_valid(leaf_rsp_valid),
      .leaf_rsp(leaf_rsp),
      .region_valid(tree_region_valid),
      .region_req(tree_region_req)
  );

  assign leaf_valid = tree_leaf_valid && !abort_start;

  // commands of the NTT checks and the final clear
  pass_cmd_t clear_pass_cmd;
  ntt_cmd_t ntt_cmd_d;
  logic clear_pass_valid;
  logic ntt_want;

  assign clear_pass_cmd = pass_op(RF_PASS_CLEAR, LOGN_W'(CFG.max_logn + 2), '0, '0, '0);
  assign clear_pass_valid = state == ST_CLEAR && !step[0];

  always_comb begin
    ntt_want  = 1'b0;
    ntt_cmd_d = '0;
    case (state)
      ST_NTT: begin
        ntt_want  = 1'b1;
        ntt_cmd_d = ntt_step(step, logn, n);
      end
      ST_CLEAR: begin
        ntt_want = !step[1];
        ntt_cmd_d.op = RF_NTT_CLEAR;
        ntt_cmd_d.logn = LOGN_W'(CFG.max_logn);
      end
      default: ;
    endcase
  end

  // outstanding passes by tag, where passes left behind by an abort may still report until the
  // context flushes rf_fft
  rf_pass_track u_passes (
      .clk(clk),
      .rst_n(rst_n),
      .clear(side_clear || load_start),
      .issue(pass_valid && pass_ready),
      .done_valid(pass_done && !(state inside {ST_IDLE, ST_ABORT, ST_FINISH})),
      .done_tag(pass_done_tag),
      .issue_tag(pass_tag),
      .idle(passes_idle)
  );

  assign pass_valid = (load_pass_valid || tree_pass_valid || clear_pass_valid) && !abort_start;
  always_comb begin
    pass_cmd = load_pass_valid ? load_pass_cmd : tree_pass_valid ? tree_pass_cmd : clear_pass_cmd;
    pass_cmd.tag = pass_tag;
  end
  assign ntt_cmd_valid = (load_ntt_valid || (ntt_state == ISSUE_IDLE && ntt_want)) && !abort_start;
  assign ntt_cmd = load_ntt_valid ? load_ntt_cmd : ntt_cmd_d;

  // NTT(h) into the public key rows
  logic [RF_ROW_W-1:0] pk_data;
  logic [$clog2(PK_COEFS+1)-1:0] pk_count;
  logic [AW-1:0] pk_index;
  logic pk_write;
  logic [AW-1:0] store_count;
  logic [AW-1:0] pk_row;

  assign pk_row = AW'(rf_key_pk_row(32'(logn)));
  assign ntt_store_ready = state == ST_NTT && !pk_write;

  always_comb begin
    region_valid = 1'b0;
    region_req = '0;
    region_req.write = 1'b1;
    if (load_region_valid) begin
      region_valid = 1'b1;
      region_req = load_region_req;
    end else if (tree_region_valid) begin
      region_valid = 1'b1;
      region_req = tree_region_req;
    end else if (pk_write) begin
      region_valid = 1'b1;
      region_req.row = RF_RADDR_W'(pk_row + pk_index);
      region_req.wdata = pk_data;
    end
    if (abort_start) region_valid = 1'b0;
  end

  // sequencer
  assign busy = state != ST_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      job_q <= '0;
      status <= RF_ST_OK;
      logn <= '0;
      n <= '0;
      half_n <= '0;
      aborted <= 1'b0;
      key_bad <= 1'b0;
      ntt_state <= ISSUE_IDLE;
      step <= '0;
      pk_data <= '0;
      pk_count <= '0;
      pk_index <= '0;
      pk_write <= 1'b0;
      store_count <= '0;
      spg_flush <= 1'b0;
      done_valid <= 1'b0;
      done <= '0;
    end else if (kill) begin
      state <= ST_IDLE;
      job_q <= '0;
      status <= RF_ST_OK;
      logn <= '0;
      n <= '0;
      half_n <= '0;
      aborted <= 1'b0;
      key_bad <= 1'b0;
      ntt_state <= ISSUE_IDLE;
      step <= '0;
      pk_data <= '0;
      pk_count <= '0;
      pk_index <= '0;
      pk_write <= 1'b0;
      store_count <= '0;
      spg_flush <= 1'b0;
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      spg_flush  <= 1'b0;
      done_valid <= 1'b0;
      if (leaf_fail) key_bad <= 1'b1;

      if (ntt_cmd_valid && !load_ntt_valid && ntt_cmd_ready) ntt_state <= ISSUE_WAIT;
      if (ntt_state == ISSUE_WAIT && ntt_done_valid) ntt_state <= ISSUE_DONE;

      // region write of a full public key row
      if (pk_write) begin
        pk_write <= 1'b0;
        pk_index <= pk_index + 1'b1;
        pk_data  <= '0;
      end

      unique case (state)
        ST_IDLE: begin
          if (start) begin
            job_q <= job;
            logn <= job.logn;
            n <= AW'(1) << job.logn;
            half_n <= AW'(1) << (job.logn - 1'b1);
            status <= RF_ST_OK;
            aborted <= 1'b0;
            key_bad <= 1'b0;
            step <= '0;
            pk_index <= '0;
            pk_count <= '0;
            pk_data <= '0;
            store_count <= '0;
            state <= ST_LOAD;
          end
        end

        // image into the sponge, the work memory and the NTT partition, then the prefix rows
        ST_LOAD: begin
          if (load_done) begin
            step  <= '0;
            state <= load_error ? ST_CLEAR : ST_TREE;
          end
        end

        // basis, Gram matrix and the LDL tree into the region
        ST_TREE: begin
          if (tree_done) begin
            step  <= '0;
            state <= ST_NTT;
          end
        end

        // NTT checks, then NTT(h) into the public key rows
        ST_NTT: begin
          if (ntt_store_valid && ntt_store_ready) begin
            pk_data[RF_COEF_W*pk_count+:RF_COEF_W] <= ntt_store;
            store_count <= store_count + 1'b1;
            if (32'(pk_count) == PK_COEFS - 1 || store_count == n - 1'b1) begin
              pk_count <= '0;
              pk_write <= 1'b1;
            end else begin
              pk_count <= pk_count + 1'b1;
            end
          end
          if (ntt_state == ISSUE_DONE && !pk_write && (step != NTT_LAST || store_count == n)) begin
            ntt_state <= ISSUE_IDLE;
            step <= step + 1'b1;
            // both checks raise the flag on a bad key, for a nonzero point or a zero of NTT(f)
            if ((step == NTT_ZERO_STEP || step == NTT_INV_STEP) && ntt_done.flag) key_bad <= 1'b1;
            if (step == NTT_LAST || key_bad ||
                ((step == NTT_ZERO_STEP || step == NTT_INV_STEP) && ntt_done.flag)) begin
              step  <= '0;
              state <= ST_CLEAR;
            end
          end
        end

        // clear the work memory and the NTT partition, drop the sponge state
        ST_CLEAR: begin
          if (clear_pass_valid && pass_ready) step[0] <= 1'b1;
          if (ntt_cmd_valid && ntt_cmd_ready) step[1] <= 1'b1;
          if (step[1:0] == 2'b11 && passes_idle && ntt_state == ISSUE_DONE) begin
            ntt_state <= ISSUE_IDLE;
            spg_flush <= 1'b1;
            state <= ST_FINISH;
          end
        end

        // only the DMA is waited for, the rest is flushed and wiped by the context
        ST_ABORT: begin
          if (dma_idle) begin
            spg_flush <= 1'b1;
            state <= ST_FINISH;
          end
        end

        default: begin
          done_valid <= 1'b1;
          done.restarts <= '0;
          if (aborted) done.status <= RF_ST_ABORTED;
          else if (load_error) done.status <= RF_ST_DMA_ERROR;
          else if (key_bad) done.status <= RF_ST_INVALID;
          else done.status <= status;
          state <= ST_IDLE;
        end
      endcase

      if (abort_start) begin
        aborted <= 1'b1;
        ntt_state <= ISSUE_IDLE;
        pk_write <= 1'b0;
        pk_data <= '0;
        step <= '0;
        state <= ST_ABORT;
      end
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE);
  // an abort or a kill withdraws commands on purpose, as their receivers are flushed
  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n || side_clear)
    pass_valid && !pass_ready |=> pass_valid && $stable(pass_cmd));
  a_ntt_hold :
  assert property (@(posedge clk) disable iff (!rst_n || side_clear)
    ntt_cmd_valid && !ntt_cmd_ready |=> ntt_cmd_valid && $stable(ntt_cmd));
  // an abort completes within ABORT_CYCLES cycles of DMA idle, counted from the abort or from
  // the cycle the DMA drains, whichever is later
  logic [2:0] abort_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_cycles <= '0;
    else if (!(busy && job_abort && dma_idle) || kill) abort_cycles <= '0;
    else if (abort_cycles != '1) abort_cycles <= abort_cycles + 1'b1;
  end

  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(abort_cycles) <= ABORT_CYCLES);
  a_abort_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && aborted |-> done.status == RF_ST_ABORTED);
  a_bad_leaf_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == ST_FINISH && key_bad && !aborted && !load_error |=> done.status == RF_ST_INVALID);
  a_kill_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) kill |=> !busy && !done_valid);
  a_one_pass_issuer :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({load_pass_valid, tree_pass_valid, clear_pass_valid}));
`endif

endmodule
