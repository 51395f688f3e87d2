module rf_formal_seq #(
  parameter rf_pkg::rf_cfg_t CFG = '{sampler_lanes: 1, fp_pipes: 1, key_slots: 1, max_logn: 9},
  parameter int unsigned LOGN = 2
) (
  input logic clk,
  input logic rst_n,

  // host queues
  input logic [2:0] job_valid,
  input rf_pkg::rf_job_t job_in[3],
  input logic abort_valid,
  input logic [1:0] abort_queue,
  input logic [5:0] abort_index,
  input logic fault,
  input logic done_ready,
  input logic wipe_regions,

  // F context engine
  input logic f_ready,
  input logic f_busy,
  input logic f_halted,
  input logic f_done_valid,
  input rf_pkg::rf_f_done_t f_done,
  input logic f_req_valid,
  input rf_pkg::rf_region_req_t f_req,

  // VERIFY side
  input logic [rf_pkg::RF_Q_W-1:0] q_v,
  input logic [15:0] hash_kq_v,
  input logic v_dma_cmd_ready,
  input logic v_dma_beat_valid,
  input rf_pkg::rf_dma_rbeat_t v_dma_beat,
  input logic v_dma_idle,
  input logic v_spg_cmd_ready,
  input logic v_spg_cmd_done,
  input logic v_spg_absorb_ready,
  input logic v_spg_coef_valid,
  input logic [15:0] v_spg_coef,
  input logic v_ntt_cmd_ready,
  input logic v_ntt_done_valid,
  input rf_pkg::rf_ntt_done_t v_ntt_done,
  input logic v_ntt_load_ready
);

  import rf_pkg::*;

  localparam int unsigned CONTEXTS = 3;
  localparam int unsigned REGIONS = rf_regions(CFG);
  localparam int unsigned REGION_W = $clog2(RF_REGION_LIMIT);

  rf_job_t job[CONTEXTS];
  logic [CONTEXTS-1:0] job_ready;
  logic done_valid;
  rf_job_done_t done;
  logic wipe_done;
  logic idle;
  logic [CONTEXTS-1:0] ctx_busy;
  logic f_start;
  rf_f_job_t f_job;
  logic f_abort;
  logic f_wipe;
  rf_region_owner_e [REGIONS-1:0] region_owner;
  logic [REGIONS-1:0] region_wipe_start;
  logic [REGIONS-1:0] region_wipe_busy;
  logic [REGIONS-1:0] region_wipe_done;
  logic [REGION_W-1:0] f_region;
  logic [REGIONS-1:0] region_max_key;
  logic [REGIONS-1:0] zeroize_hold;
  logic [3:0] logn_v;
  logic v_dma_cmd_valid;
  rf_dma_cmd_t v_dma_cmd;
  logic v_dma_beat_ready;
  logic v_dma_cancel;
  logic v_ntt_flush;
  logic v_spg_flush;
  logic v_spg_cmd_valid;
  rf_spg_cmd_t v_spg_cmd;
  logic v_spg_absorb_valid;
  rf_byte_beat_t v_spg_absorb;
  logic v_spg_coef_ready;
  logic v_ntt_cmd_valid;
  rf_ntt_cmd_t v_ntt_cmd;
  logic v_ntt_load_valid;
  logic [15:0] v_ntt_load;
  logic f_rsp_valid;
  rf_region_rsp_t f_rsp;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_job
    assign job[c] = job_in[c];
  end

  rf_seq #(
    .CFG(CFG)
  ) u_seq (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job(job),
    .abort_valid(abort_valid),
    .abort_queue(abort_queue),
    .abort_index(abort_index),
    .fault(fault),
    .done_valid(done_valid),
    .done_ready(done_ready),
    .done(done),
    .wipe_done(wipe_done),
    .idle(idle),
    .ctx_busy(ctx_busy),
    .wipe_regions(wipe_regions),
    .f_start(f_start),
    .f_ready(f_ready),
    .f_job(f_job),
    .f_busy(f_busy),
    .f_halted(f_halted),
    .f_done_valid(f_done_valid),
    .f_done(f_done),
    .f_abort(f_abort),
    .f_wipe(f_wipe),
    .region_owner(region_owner),
    .region_wipe_start(region_wipe_start),
    .region_wipe_done(region_wipe_done),
    .f_region(f_region),
    .region_max_key(region_max_key),
    .zeroize_hold(zeroize_hold),
    .logn_v(logn_v),
    .q_v(q_v),
    .hash_kq_v(hash_kq_v),
    .v_dma_cmd_valid(v_dma_cmd_valid),
    .v_dma_cmd_ready(v_dma_cmd_ready),
    .v_dma_cmd(v_dma_cmd),
    .v_dma_beat_valid(v_dma_beat_valid),
    .v_dma_beat_ready(v_dma_beat_ready),
    .v_dma_beat(v_dma_beat),
    .v_dma_cancel(v_dma_cancel),
    .v_dma_idle(v_dma_idle),
    .v_spg_flush(v_spg_flush),
    .v_spg_cmd_valid(v_spg_cmd_valid),
    .v_spg_cmd_ready(v_spg_cmd_ready),
    .v_spg_cmd(v_spg_cmd),
    .v_spg_cmd_done(v_spg_cmd_done),
    .v_spg_absorb_valid(v_spg_absorb_valid),
    .v_spg_absorb_ready(v_spg_absorb_ready),
    .v_spg_absorb(v_spg_absorb),
    .v_spg_coef_valid(v_spg_coef_valid),
    .v_spg_coef_ready(v_spg_coef_ready),
    .v_spg_coef(v_spg_coef),
    .v_ntt_flush(v_ntt_flush),
    .v_ntt_cmd_valid(v_ntt_cmd_valid),
    .v_ntt_cmd_ready(v_ntt_cmd_ready),
    .v_ntt_cmd(v_ntt_cmd),
    .v_ntt_done_valid(v_ntt_done_valid),
    .v_ntt_done(v_ntt_done),
    .v_ntt_load_valid(v_ntt_load_valid),
    .v_ntt_load_ready(v_ntt_load_ready),
    .v_ntt_load(v_ntt_load)
  );

  rf_key_regions #(
    .CFG(CFG)
  ) u_regions (
    .clk(clk),
    .rst_n(rst_n),
    .owner(region_owner),
    .wipe_start(region_wipe_start),
    .wipe_busy(region_wipe_busy),
    .wipe_done(region_wipe_done),
    .f_region(f_region),
    .f_req_valid(f_req_valid),
    .f_req(f_req),
    .f_rsp_valid(f_rsp_valid),
    .f_rsp(f_rsp)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // jobs of one logn, naming the one slot of this build
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_job_rules
    always_comb begin
      assume (job[c].desc.logn == 8'(LOGN));
      assume (job[c].desc.slot == 8'd0);
      assume (job[c].desc.half <= 8'd1);
    end
  end

  // the F engine keeps its requests inside the slot
  always_comb begin
    if (f_req_valid) assume (32'(f_region) + 32'(f_req.row[RF_RADDR_W-1:$clog2(rf_region_rows(CFG))]) < REGIONS);
    if (f_req_valid) assume (32'(f_req.row) < 2 * rf_region_rows(CFG));
  end

  // the constant window takes a write only while no context holds a job
  logic busy_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_before <= 1'b0;
    else busy_before <= ctx_busy != '0;
  end

  always_comb begin
    if (wipe_regions) assume (ctx_busy == '0 && !busy_before);
  end

  // previous cycle of the table
  logic [REGIONS-1:0] z_took_f;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) z_took_f <= '0;
    else z_took_f <= u_seq.z_claim_mask & u_seq.f_own;
  end

  // F states of rf_seq by their codes, because read_slang does not reach an enum member through
  // a hierarchical name
  localparam logic [2:0] F_RUN = 3'd4;
  localparam logic [2:0] F_POSTWIPE = 3'd5;
  localparam logic [2:0] F_DONE = 3'd6;
  localparam logic [2:0] F_HALT = 3'd7;

  // key jobs in the F context
  logic f_expander;
  logic f_keygen;
  logic f_handover;
  logic f_ok_handover;

  assign f_expander = u_seq.f_job_q.desc.opcode inside {RF_OP_LOAD_KEY, RF_OP_KEYGEN};
  assign f_keygen = u_seq.f_job_q.desc.opcode == RF_OP_KEYGEN;
  assign f_handover = u_seq.f_state == F_RUN && f_done_valid;
  assign f_ok_handover = f_handover && f_expander && f_done.status == RF_ST_OK && !u_seq.f_cut_now;

  // regions claimed by the F job, and a cut-off owed an entry before the ZEROIZE
  logic [REGIONS-1:0] f_claimed;
  logic cut_pending;
  logic cut_keygen;
  logic cut_before_handover;
  logic f_handed_over;

  // a ZEROIZE in the cycle of the hand-over or later stops no job
  assign f_handed_over = u_seq.f_state inside {F_POSTWIPE, F_DONE, F_HALT};
  logic [REGIONS-1:0] ok_regions;
  logic [REGIONS-1:0] state_valid_q;
  logic [REGIONS-1:0] state_in_use_q;
  logic [REGIONS-1:0] own_at_ok_q;
  logic [REGIONS-1:0] z_claim_q;
  logic [REGIONS-1:0] pending_q;
  logic keygen_cut_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_claimed <= '0;
      cut_pending <= 1'b0;
      cut_keygen <= 1'b0;
      cut_before_handover <= 1'b0;
      state_valid_q <= '0;
      state_in_use_q <= '0;
      own_at_ok_q <= '0;
      z_claim_q <= '0;
      pending_q <= '0;
      keygen_cut_done <= 1'b0;
    end else begin
      if (u_seq.take[0]) f_claimed <= '0;
      else if (u_seq.f_claim_mask != '0) f_claimed <= u_seq.f_claim_mask;
      if ((u_seq.z_claim_mask & u_seq.f_own) != '0) begin
        cut_pending <= 1'b1;
        cut_keygen <= f_keygen && !f_handed_over;
        cut_before_handover <= !f_handed_over;
      end else if (u_seq.done_pop[0]) begin
        cut_pending <= 1'b0;
        cut_before_handover <= 1'b0;
      end
      for (int r = 0; r < REGIONS; r++) begin
        state_valid_q[r] <= u_seq.state[r] == RF_REG_VALID;
        state_in_use_q[r] <= u_seq.state[r] == RF_REG_IN_USE;
      end
      own_at_ok_q <= f_ok_handover ? u_seq.f_own : '0;
      z_claim_q <= u_seq.z_claim_mask;
      pending_q <= u_seq.pending;
      if (u_seq.done_pop[0] && cut_pending && cut_keygen) keygen_cut_done <= 1'b1;
      else if (u_seq.done_pop[2]) keygen_cut_done <= 1'b0;
    end
  end

  logic [REGIONS-1:0] empty_regions;

  for (genvar r = 0; r < REGIONS; r++) begin : g_region_view
    assign ok_regions[r] = u_seq.state[r] == RF_REG_VALID;
    assign empty_regions[r] = u_seq.state[r] == RF_REG_EMPTY;
  end

  // checks
  always_comb begin
    if (started && rst_n) begin
      for (int r = 0; r < REGIONS; r++) begin
        if (u_regions.f_enable[r]) begin
          assert (region_owner[r] == RF_OWN_F);
          assert (!region_wipe_busy[r]);
          assert (u_seq.f_own[r]);
          assert (!u_seq.z_mask[r]);
          assert (u_seq.state[r] == RF_REG_IN_USE || u_seq.state[r] == RF_REG_EXPANDING);
        end
        if (region_wipe_busy[r] || region_wipe_start[r]) assert (region_owner[r] == RF_OWN_WIPE);
        if (u_seq.z_mask[r]) assert (region_owner[r] != RF_OWN_F);
        if (u_seq.state[r] == RF_REG_ZEROIZING) assert (region_owner[r] == RF_OWN_WIPE);
        if (z_took_f[r]) assert (region_owner[r] == RF_OWN_WIPE && !u_seq.f_own[r]);

        // only the expanding job reaches a region being expanded, and a SIGN only one in use
        if (u_regions.f_enable[r] && u_seq.state[r] == RF_REG_EXPANDING) assert (f_expander && u_seq.f_key[r]);
        if (u_seq.f_own[r] && !f_expander) assert (u_seq.state[r] == RF_REG_IN_USE);
        if (u_seq.f_own[r] && f_expander) assert (u_seq.state[r] == RF_REG_EXPANDING);

        // VALID only from a SIGN's release or an OK hand-over of the expanding job
        if (u_seq.state[r] == RF_REG_VALID && !state_valid_q[r]) assert (state_in_use_q[r] || own_at_ok_q[r]);
        if (own_at_ok_q[r] && !z_claim_q[r] && !pending_q[r]) assert (u_seq.state[r] == RF_REG_VALID);
      end

      // a cut-off F job completes ABORTED, ahead of the ZEROIZE that cut it
      if (u_seq.done_pop[2]) assert (!cut_pending);
      if (u_seq.done_pop[0] && cut_before_handover) assert (u_seq.f_status == RF_ST_ABORTED);

      // an expanding job that fails leaves its regions empty or to a ZEROIZE
      if (u_seq.done_pop[0] && f_expander && u_seq.f_status != RF_ST_OK) begin
        for (int r = 0; r < REGIONS; r++) begin
          if (f_claimed[r]) assert (u_seq.state[r] == RF_REG_EMPTY || u_seq.state[r] == RF_REG_ZEROIZING);
        end
      end
    end
  end

  // induction invariants: the region table, the F and ZEROIZE masks and the wipe sequencers agree
  always_comb begin
    if (started && rst_n) begin
      for (int r = 0; r < REGIONS; r++) begin
        if (region_owner[r] == RF_OWN_F) assert (u_seq.f_own[r]);
        assert (!(u_seq.z_mask[r] && u_seq.f_own[r]));
        assert (u_seq.z_mask[r] == (u_seq.state[r] == RF_REG_ZEROIZING));
        if (u_seq.f_own[r]) assert (u_seq.state[r] == RF_REG_IN_USE || u_seq.state[r] == RF_REG_EXPANDING);
        if (u_seq.state[r] == RF_REG_IN_USE) assert (region_owner[r] == RF_OWN_F);
        if (u_seq.state[r] == RF_REG_VALID) assert (region_owner[r] == RF_OWN_NONE);
        if (u_seq.state[r] == RF_REG_EXPANDING) assert (region_owner[r] == RF_OWN_F || region_owner[r] == RF_OWN_WIPE);
        if (region_owner[r] == RF_OWN_WIPE) assert (region_wipe_start[r] || region_wipe_busy[r] || region_wipe_done[r]);
        if (region_wipe_done[r]) assert (!region_wipe_busy[r]);
        assert (region_owner[r] != RF_OWN_V);
        if (u_seq.f_key[r]) assert (u_seq.f_own[r]);
        if (u_seq.pending[r]) assert (u_seq.state[r] != RF_REG_VALID);
      end
    end
  end

  // covers
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (u_regions.f_enable != '0);
      cover (z_took_f != '0);
      cover (f_abort && z_took_f != '0);
      cover (f_abort && u_seq.f_abort_req);
      for (int r = 0; r < REGIONS; r++) begin
        cover (u_seq.state[r] == RF_REG_EXPANDING && region_owner[r] == RF_OWN_F);
        cover (u_seq.state[r] == RF_REG_IN_USE && u_regions.f_enable[r]);
        cover (u_seq.state[r] == RF_REG_ZEROIZING && u_seq.z_mask[r]);
      end

      // KEYGEN dispatched, completed OK and otherwise, and cut off by a ZEROIZE
      cover (f_start && f_ready && f_job.desc.opcode == RF_OP_KEYGEN);
      cover (u_seq.done_pop[0] && f_keygen && u_seq.f_status == RF_ST_OK && f_claimed != '0 &&
        (f_claimed & ~ok_regions) == '0);
      cover (u_seq.done_pop[0] && f_keygen && u_seq.f_status != RF_ST_OK && f_claimed != '0 &&
        (f_claimed & ~empty_regions) == '0);
      cover (u_seq.f_state == F_RUN && f_keygen && (u_seq.z_claim_mask & u_seq.f_own) != '0);
      cover (u_seq.done_pop[2] && keygen_cut_done);
    end
  end

endmodule
