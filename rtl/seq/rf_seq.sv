module rf_seq #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type job_t = rf_pkg::rf_job_t,
    parameter type done_t = rf_pkg::rf_job_done_t,
    parameter type f_job_t = rf_pkg::rf_f_job_t,
    parameter type f_done_t = rf_pkg::rf_f_done_t,
    parameter type dma_cmd_t = rf_pkg::rf_dma_cmd_t,
    parameter type dma_rbeat_t = rf_pkg::rf_dma_rbeat_t,
    parameter type spg_cmd_t = rf_pkg::rf_spg_cmd_t,
    parameter type byte_beat_t = rf_pkg::rf_byte_beat_t,
    parameter type ntt_cmd_t = rf_pkg::rf_ntt_cmd_t,
    parameter type ntt_done_t = rf_pkg::rf_ntt_done_t,
    localparam int unsigned CONTEXTS = 3,
    localparam int unsigned REGIONS = rf_pkg::rf_regions(CFG),
    localparam int unsigned REGION_W = $clog2(rf_pkg::RF_REGION_LIMIT)
) (
    input logic clk,
    input logic rst_n,

    // host queues
    input logic [CONTEXTS-1:0] job_valid,
    output logic [CONTEXTS-1:0] job_ready,
    input job_t job[CONTEXTS],
    input logic abort_valid,
    input logic [1:0] abort_queue,
    input logic [5:0] abort_index,
    input logic fault,
    output logic done_valid,
    input logic done_ready,
    output done_t done,
    output logic wipe_done,
    output logic idle,
    output logic [CONTEXTS-1:0] ctx_busy,

    // constant store
    input logic wipe_regions,

    // F context flow
    output logic f_start,
    input logic f_ready,
    output f_job_t f_job,
    input logic f_busy,
    input logic f_halted,
    input logic f_done_valid,
    input f_done_t f_done,
    output logic f_abort,
    output logic f_wipe,

    // key regions
    output rf_pkg::rf_region_owner_e [REGIONS-1:0] region_owner,
    output logic [REGIONS-1:0] region_wipe_start,
    input logic [REGIONS-1:0] region_wipe_done,
    output logic [REGION_W-1:0] f_region,
    output logic [REGIONS-1:0] region_max_key,
    output logic [REGIONS-1:0] zeroize_hold,

    // constants of the VERIFY logn
    output logic [3:0] logn_v,
    input logic [rf_pkg::RF_Q_W-1:0] q_v,
    input logic [15:0] hash_kq_v,

    // VERIFY DMA read client
    output logic v_dma_cmd_valid,
    input logic v_dma_cmd_ready,
    output dma_cmd_t v_dma_cmd,
    input logic v_dma_beat_valid,
    output logic v_dma_beat_ready,
    input dma_rbeat_t v_dma_beat,
    output logic v_dma_cancel,
    input logic v_dma_idle,

    // sponge 1
    output logic v_spg_flush,
    output logic v_spg_cmd_valid,
    input logic v_spg_cmd_ready,
    output spg_cmd_t v_spg_cmd,
    input logic v_spg_cmd_done,
    output logic v_spg_absorb_valid,
    input logic v_spg_absorb_ready,
    output byte_beat_t v_spg_absorb,
    input logic v_spg_coef_valid,
    output logic v_spg_coef_ready,
    input logic [15:0] v_spg_coef,

    // V partition of rf_ntt
    output logic v_ntt_flush,
    output logic v_ntt_cmd_valid,
    input logic v_ntt_cmd_ready,
    output ntt_cmd_t v_ntt_cmd,
    input logic v_ntt_done_valid,
    input ntt_done_t v_ntt_done,
    output logic v_ntt_load_valid,
    input logic v_ntt_load_ready,
    output logic [15:0] v_ntt_load
);

  import rf_pkg::*;

  localparam int unsigned MAX_LOGN = CFG.max_logn;
  localparam int unsigned SLOTS = CFG.key_slots;
  localparam int unsigned CTX_F = 0;
  localparam int unsigned CTX_V = 1;
  localparam int unsigned CTX_Z = 2;

  localparam int unsigned INDEX_W = $clog2(REGIONS);

  typedef logic [REGIONS-1:0] region_mask_t;
  typedef logic [INDEX_W-1:0] region_index_t;

  // descriptor checks that need no region state
  /* verilator lint_off UNUSEDSIGNAL */
  // the checks read a few descriptor fields only
  function automatic logic static_invalid(rf_desc_t desc, rf_ctx_e ctx);
    logic names_key;
    logic checks_logn;
    logic builds_key;
    logic exports;
    logic bad;
    builds_key = rf_builds_key(desc.opcode);
    names_key = builds_key || desc.opcode inside {RF_OP_SIGN, RF_OP_SIGN_DET, RF_OP_ZEROIZE};
    checks_logn = builds_key || desc.opcode == RF_OP_VERIFY;
    exports = desc.opcode == RF_OP_KEYGEN && desc.flags[RF_KG_FLAG_EXPORT];
    unique case (ctx)
      RF_CTX_F: bad = !(builds_key || desc.opcode inside {RF_OP_SIGN, RF_OP_SIGN_DET});
      default:  bad = desc.opcode != RF_OP_ZEROIZE;
    endcase
    if (checks_logn && (desc.logn < 8'(RF_MIN_LOGN) || desc.logn > 8'(MAX_LOGN))) bad = 1'b1;
    if (names_key && (desc.slot >= 8'(SLOTS) || desc.half > 8'd1)) bad = 1'b1;
    if (builds_key && desc.logn == 8'(MAX_LOGN) && desc.half == 8'd1) bad = 1'b1;
    if (checks_logn && desc.key_addr[3:0] != '0) bad = 1'b1;
    if (exports && desc.export_addr[3:0] != '0) bad = 1'b1;
    if (desc.opcode inside {RF_OP_SIGN, RF_OP_SIGN_DET, RF_OP_VERIFY} && desc.sig_addr[3:0] != '0)
      bad = 1'b1;
    return bad;
  endfunction

  function automatic region_index_t named_region(rf_desc_t desc);
    return INDEX_W'({desc.slot[1:0], desc.half[0]});
  endfunction

  function automatic region_index_t partner_region(region_index_t region);
    return region ^ INDEX_W'(1);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic region_mask_t region_bit(region_index_t region);
    return region_mask_t'(1) << region;
  endfunction

  // region table
  rf_region_state_e state[REGIONS];
  logic [3:0] key_logn[REGIONS];
  rf_region_owner_e owner[REGIONS];
  region_mask_t pending;
  region_mask_t f_own;
  region_mask_t f_key;
  region_mask_t z_mask;
  region_mask_t region_wiping;
  region_mask_t region_free;
  region_mask_t max_key;

  for (genvar r = 0; r < REGIONS; r++) begin : g_view
    assign region_owner[r] = owner[r];
    assign region_wiping[r] = owner[r] == RF_OWN_WIPE;
    assign region_free[r] = owner[r] == RF_OWN_NONE;
    assign max_key[r] = state[r] != RF_REG_EMPTY && key_logn[r] == 4'(MAX_LOGN);
  end

  // context state
  typedef enum logic [2:0] {
    F_IDLE,
    F_CHECK,
    F_PREWIPE,
    F_START,
    F_RUN,
    F_POSTWIPE,
    F_DONE,
    F_HALT
  } f_state_e;

  typedef enum logic [1:0] {
    Z_IDLE,
    Z_CHECK,
    Z_WIPE,
    Z_DONE
  } z_state_e;

  f_state_e f_state;
  z_state_e z_state;
  job_t f_job_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // a ZEROIZE runs even when its descriptor was aborted
  job_t z_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  rf_status_e f_status;
  rf_status_e z_status;
  logic [15:0] f_restarts;
  logic f_abort_req;
  logic f_cut;
  logic v_idle;
  logic v_wiping;
  logic v_halted;
  logic v_done_request;
  done_t v_done_entry;
  logic z_wait_f;
  logic dispatch_open;
  logic [CONTEXTS-1:0] take;
  logic load_meets_zeroize;

  // context wipes after reset, beside the key-region wipes
  typedef enum logic [1:0] {
    BOOT_REQUEST,
    BOOT_START,
    BOOT_WIPE,
    BOOT_DONE
  } boot_state_e;

  boot_state_e boot_state;
  logic v_wipe;

  assign f_wipe = boot_state == BOOT_REQUEST;
  assign v_wipe = boot_state == BOOT_REQUEST;

  // rf_fctx registers the request, so its busy rises two cycles later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_state <= BOOT_REQUEST;
    end else begin
      unique case (boot_state)
        BOOT_REQUEST: boot_state <= BOOT_START;
        BOOT_START: if (f_busy) boot_state <= BOOT_WIPE;
        BOOT_WIPE: if (!f_busy && v_idle) boot_state <= BOOT_DONE;
        default: ;
      endcase
    end
  end

  assign dispatch_open = wipe_done;
  // a context takes its next job only once the host has taken its last done, so
  // the queue of that job competes for the context again in the same cycle
  logic [CONTEXTS-1:0] done_from;

  assign job_ready[CTX_F] = dispatch_open && f_state == F_IDLE && !f_busy &&
    !(done_valid && done_from[CTX_F]) && !load_meets_zeroize;
  assign job_ready[CTX_V] = dispatch_open && v_idle && !(done_valid && done_from[CTX_V]);
  assign job_ready[CTX_Z] = dispatch_open && z_state == Z_IDLE && !(done_valid && done_from[CTX_Z]);
  assign take = job_valid & job_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  // an abort matches on queue and index only
  function automatic logic abort_hits(job_t held);
    return abort_valid && abort_queue == held.queue_id && abort_index == held.index;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // F context decisions on the held descriptor
  region_index_t f_named;
  region_index_t f_first;
  logic f_load;
  logic f_static_bad;
  logic f_slot_free;
  logic f_claim;
  logic f_sign_ok;
  region_mask_t f_key_mask;
  region_mask_t f_wipe_mask;
  logic [3:0] f_logn;

  always_comb begin
    f_named = named_region(f_job_q.desc);
    f_load = rf_builds_key(f_job_q.desc.opcode);
    f_static_bad = static_invalid(f_job_q.desc, RF_CTX_F);
    f_slot_free = region_free[f_named] && region_free[partner_region(f_named)];
    f_claim = f_state == F_CHECK && !f_static_bad && !f_job_q.aborted && f_slot_free &&
      z_state != Z_CHECK;
    if (f_load) begin
      f_logn = f_job_q.desc.logn[3:0];
      f_first = (f_logn == 4'(MAX_LOGN)) ? (f_named & ~INDEX_W'(1)) : f_named;
      f_key_mask = (f_logn == 4'(MAX_LOGN)) ?
          (region_bit(f_named) | region_bit(partner_region(f_named))) : region_bit(f_named);
      f_wipe_mask = f_key_mask;
      if (max_key[f_named]) f_wipe_mask = f_wipe_mask | region_bit(partner_region(f_named));
      f_sign_ok = 1'b1;
    end else begin
      f_logn = key_logn[f_named];
      f_first = f_named;
      f_key_mask = max_key[f_named] ? (region_bit(f_named) | region_bit(partner_region(f_named))) :
          region_bit(f_named);
      f_wipe_mask = '0;
      f_sign_ok = state[f_named] == RF_REG_VALID && !(max_key[f_named] && f_job_q.desc.half[0]);
    end
  end

  // Z context decisions on the held descriptor
  region_index_t z_named;
  logic z_bad;
  logic z_claim;
  region_mask_t z_key_mask;

  always_comb begin
    z_named = named_region(z_job_q.desc);
    z_bad = static_invalid(z_job_q.desc, RF_CTX_Z) || (max_key[z_named] && z_job_q.desc.half[0]);
    z_claim = z_state == Z_CHECK && !z_bad;
    z_key_mask = max_key[z_named] ? (region_bit(z_named) | region_bit(partner_region(z_named))) :
        region_bit(z_named);
  end

  // a LOAD_KEY or KEYGEN offered with a ZEROIZE of one of its regions waits, so it never
  // starts beside it
  logic offer_builds_key;
  region_index_t offer_z_named;
  region_mask_t offer_load_mask;
  region_mask_t offer_zeroize_mask;

  always_comb begin
    offer_builds_key = rf_builds_key(job[CTX_F].desc.opcode);
    offer_z_named = named_region(job[CTX_Z].desc);
    offer_load_mask =
        region_mask_t'(rf_job_regions(CFG, job[CTX_F].desc, rf_region_mask_t'(max_key)));
    offer_zeroize_mask =
        region_mask_t'(rf_job_regions(CFG, job[CTX_Z].desc, rf_region_mask_t'(max_key)));
    if (static_invalid(job[CTX_Z].desc, RF_CTX_Z) ||
        (max_key[offer_z_named] && job[CTX_Z].desc.half[0])) begin
      offer_zeroize_mask = '0;
    end
  end

  assign load_meets_zeroize = take[CTX_Z] && offer_builds_key &&
    (offer_load_mask & offer_zeroize_mask) != '0;

  // background wipes after reset and constant writes
  region_mask_t f_claim_mask;
  region_mask_t z_claim_mask;
  region_mask_t bg_start;
  logic f_cut_now;

  assign f_claim_mask = !(f_claim && f_sign_ok) ? '0 : f_load ? f_wipe_mask : f_key_mask;
  assign z_claim_mask = z_claim ? z_key_mask : '0;
  assign bg_start = pending & region_free & ~f_own & ~z_mask & ~f_claim_mask & ~z_claim_mask;
  assign f_cut_now = f_cut || (z_claim_mask & f_own) != '0;

  // a ZEROIZE of the last F key completes only once the F context has wiped after that job
  region_mask_t f_used;
  logic z_wait_wipe;

  assign z_wait_wipe = f_busy && f_state != F_RUN && (z_key_mask & f_used) != '0;

  // done sources and the single done port
  logic [CONTEXTS-1:0] done_request;
  logic [CONTEXTS-1:0] done_grant;
  logic done_load;
  done_t ctx_done[CONTEXTS];

  assign done_request[CTX_F] = f_state == F_DONE;
  assign done_request[CTX_V] = v_done_request;
  assign done_request[CTX_Z] = z_state == Z_DONE && !z_wait_f && !z_wait_wipe;
  assign done_load = !done_valid || done_ready;

  always_comb begin
    ctx_done[CTX_F] = '0;
    ctx_done[CTX_F].status = f_status;
    ctx_done[CTX_F].restarts = f_restarts;
    ctx_done[CTX_F].queue_id = f_job_q.queue_id;
    ctx_done[CTX_F].index = f_job_q.index;
    ctx_done[CTX_F].tag = f_job_q.desc.tag;
    ctx_done[CTX_V] = v_done_entry;
    ctx_done[CTX_Z] = '0;
    ctx_done[CTX_Z].status = z_status;
    ctx_done[CTX_Z].queue_id = z_job_q.queue_id;
    ctx_done[CTX_Z].index = z_job_q.index;
    ctx_done[CTX_Z].tag = z_job_q.desc.tag;
  end

  rf_rr_arb #(
      .N(CONTEXTS)
  ) u_done_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(done_request),
      .advance(done_load),
      .grant(done_grant)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done <= '0;
      done_from <= '0;
    end else if (done_load) begin
      done_valid <= |done_request;
      done_from <= done_grant;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (done_grant[c]) done <= ctx_done[c];
      end
    end
  end

  logic [CONTEXTS-1:0] done_pop;
  assign done_pop = done_load ? done_grant : '0;

  // regions a ZEROIZE holds against LOAD_KEY and KEYGEN dispatch until its entry leaves the
  // context
  region_mask_t z_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) z_hold_q <= '0;
    else if (done_pop[CTX_Z]) z_hold_q <= '0;
    else if (z_claim) z_hold_q <= z_key_mask;
  end

  assign zeroize_hold = z_hold_q | (z_claim ? z_key_mask : '0);
  assign region_max_key = max_key;

  // F context
  logic f_wipes_left;
  assign f_wipes_left = |(f_own & region_wiping);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_state <= F_IDLE;
      f_job_q <= '0;
      f_status <= RF_ST_OK;
      f_restarts <= '0;
      f_abort_req <= 1'b0;
      f_cut <= 1'b0;
      f_start <= 1'b0;
      f_job <= '0;
      f_region <= '0;
    end else begin
      if (f_state != F_IDLE && f_state != F_DONE && abort_hits(f_job_q)) f_abort_req <= 1'b1;
      if ((z_claim_mask & f_own) != '0) f_cut <= 1'b1;

      unique case (f_state)
        F_IDLE: begin
          if (take[CTX_F]) begin
            f_job_q <= job[CTX_F];
            f_abort_req <= 1'b0;
            f_cut <= 1'b0;
            f_restarts <= '0;
            f_state <= F_CHECK;
          end
        end

        F_CHECK: begin
          if (f_job_q.aborted) begin
            f_status <= RF_ST_ABORTED;
            f_state  <= F_DONE;
          end else if (f_static_bad) begin
            f_status <= RF_ST_INVALID;
            f_state  <= F_DONE;
          end else if (f_claim) begin
            f_job.desc <= f_job_q.desc;
            f_job.region <= REGION_W'(f_first);
            f_job.logn <= f_logn;
            f_region <= REGION_W'(f_first);
            if (!f_sign_ok) begin
              f_status <= RF_ST_INVALID;
              f_state  <= F_DONE;
            end else if (f_load) begin
              f_state <= F_PREWIPE;
            end else begin
              f_state <= F_START;
            end
          end
        end

        F_PREWIPE: begin
          if (!f_wipes_left) begin
            if (f_cut || f_abort_req) begin
              f_status <= RF_ST_ABORTED;
              f_state  <= F_DONE;
            end else begin
              f_state <= F_START;
            end
          end
        end

        F_START: begin
          // a raised start is never withdrawn, a cut job is aborted once it runs
          if (f_start && f_ready) begin
            f_start <= 1'b0;
            f_state <= F_RUN;
          end else if (f_cut && !f_start) begin
            f_status <= RF_ST_ABORTED;
            f_state  <= F_DONE;
          end else if (!f_busy) begin
            f_start <= 1'b1;
          end
        end

        F_RUN: begin
          if (f_done_valid) begin
            f_restarts <= (f_job_q.desc.opcode == RF_OP_LOAD_KEY) ? '0 : f_done.restarts;
            f_status   <= f_cut_now ? RF_ST_ABORTED : f_done.status;
            if (f_cut_now || (f_load && f_done.status != RF_ST_OK)) f_state <= F_POSTWIPE;
            else f_state <= F_DONE;
          end
        end

        // rf_fctx wipes a job cut at its hand-over after the entry, so that entry waits for it
        F_POSTWIPE: begin
          if ((!f_load || (!f_wipes_left && !(|(f_own & region_wipe_start)))) &&
              !(f_status == RF_ST_ABORTED && f_busy)) begin
            f_state <= F_DONE;
          end
        end

        F_DONE: begin
          if (done_pop[CTX_F]) f_state <= F_IDLE;
        end

        F_HALT: ;

        default: f_state <= F_IDLE;
      endcase

      // a bus fault drops the job without an entry, rf_fctx wipes and halts on its own
      if (fault && f_state != F_IDLE) f_state <= F_HALT;
    end
  end

  assign f_abort = (f_state == F_RUN) && (f_abort_req || f_cut);

  assign ctx_busy[CTX_F] = f_state != F_IDLE;
  // a constant-window write is refused during a job, not during the partition wipe
  assign ctx_busy[CTX_V] = !v_idle && !v_wiping;
  assign ctx_busy[CTX_Z] = z_state != Z_IDLE;

  // V context
  rf_seq_vctx #(
      .CFG(CFG),
      .job_t(job_t),
      .done_t(done_t),
      .dma_cmd_t(dma_cmd_t),
      .dma_rbeat_t(dma_rbeat_t),
      .spg_cmd_t(spg_cmd_t),
      .byte_beat_t(byte_beat_t),
      .ntt_cmd_t(ntt_cmd_t),
      .ntt_done_t(ntt_done_t)
  ) u_vctx (
      .clk(clk),
      .rst_n(rst_n),
      .take(take[CTX_V]),
      .job(job[CTX_V]),
      .wipe(v_wipe),
      .idle(v_idle),
      .wiping(v_wiping),
      .halted(v_halted),
      .abort_valid(abort_valid),
      .abort_queue(abort_queue),
      .abort_index(abort_index),
      .fault(fault),
      .done_request(v_done_request),
      .done_entry(v_done_entry),
      .done_pop(done_pop[CTX_V]),
      .logn_v(logn_v),
      .q_v(q_v),
      .hash_kq_v(hash_kq_v),
      .dma_cmd_valid(v_dma_cmd_valid),
      .dma_cmd_ready(v_dma_cmd_ready),
      .dma_cmd(v_dma_cmd),
      .dma_beat_valid(v_dma_beat_valid),
      .dma_beat_ready(v_dma_beat_ready),
      .dma_beat(v_dma_beat),
      .dma_cancel(v_dma_cancel),
      .dma_idle(v_dma_idle),
      .spg_flush(v_spg_flush),
      .spg_cmd_valid(v_spg_cmd_valid),
      .spg_cmd_ready(v_spg_cmd_ready),
      .spg_cmd(v_spg_cmd),
      .spg_cmd_done(v_spg_cmd_done),
      .spg_absorb_valid(v_spg_absorb_valid),
      .spg_absorb_ready(v_spg_absorb_ready),
      .spg_absorb(v_spg_absorb),
      .spg_coef_valid(v_spg_coef_valid),
      .spg_coef_ready(v_spg_coef_ready),
      .spg_coef(v_spg_coef),
      .ntt_flush(v_ntt_flush),
      .ntt_cmd_valid(v_ntt_cmd_valid),
      .ntt_cmd_ready(v_ntt_cmd_ready),
      .ntt_cmd(v_ntt_cmd),
      .ntt_done_valid(v_ntt_done_valid),
      .ntt_done(v_ntt_done),
      .ntt_load_valid(v_ntt_load_valid),
      .ntt_load_ready(v_ntt_load_ready),
      .ntt_load(v_ntt_load)
  );

  // Z context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_state  <= Z_IDLE;
      z_job_q  <= '0;
      z_status <= RF_ST_OK;
      z_wait_f <= 1'b0;
    end else begin
      if (done_pop[CTX_F]) z_wait_f <= 1'b0;

      unique case (z_state)
        Z_IDLE: begin
          if (take[CTX_Z]) begin
            z_job_q <= job[CTX_Z];
            z_state <= Z_CHECK;
          end
        end

        Z_CHECK: begin
          if (z_bad) begin
            z_status <= RF_ST_INVALID;
            z_state  <= Z_DONE;
          end else begin
            z_status <= RF_ST_OK;
            z_wait_f <= |(z_key_mask & f_own);
            z_state  <= Z_WIPE;
          end
        end

        Z_WIPE: begin
          if (!(|(z_mask & region_wiping)) && !(|(z_mask & region_wipe_start))) z_state <= Z_DONE;
        end

        Z_DONE: begin
          if (done_pop[CTX_Z]) z_state <= Z_IDLE;
        end

        default: z_state <= Z_IDLE;
      endcase
    end
  end

  // region table updates, ZEROIZE claims last so they override
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < REGIONS; r++) begin
        state[r] <= RF_REG_EMPTY;
        key_logn[r] <= '0;
        owner[r] <= RF_OWN_NONE;
      end
      pending <= '1;
      f_own <= '0;
      f_key <= '0;
      f_used <= '0;
      z_mask <= '0;
      region_wipe_start <= '0;
    end else begin
      region_wipe_start <= '0;

      // constant store rewritten
      if (wipe_regions) begin
        pending <= '1;
        for (int r = 0; r < REGIONS; r++) begin
          if (state[r] == RF_REG_VALID) state[r] <= RF_REG_EMPTY;
        end
      end

      // wipe sequencer finished
      for (int r = 0; r < REGIONS; r++) begin
        if (region_wipe_done[r] && region_wiping[r] && !region_wipe_start[r]) begin
          if (f_own[r] && f_state == F_PREWIPE && f_key[r]) begin
            owner[r] <= RF_OWN_F;
          end else begin
            owner[r]  <= RF_OWN_NONE;
            state[r]  <= RF_REG_EMPTY;
            f_own[r]  <= 1'b0;
            f_key[r]  <= 1'b0;
            z_mask[r] <= 1'b0;
          end
        end
      end

      // background wipe start
      for (int r = 0; r < REGIONS; r++) begin
        if (bg_start[r]) begin
          owner[r] <= RF_OWN_WIPE;
          region_wipe_start[r] <= 1'b1;
          if (!wipe_regions) pending[r] <= 1'b0;
        end
      end

      // F claims
      if (f_claim_mask != '0) begin
        f_used <= f_claim_mask;
        if (f_load) begin
          f_own <= f_wipe_mask;
          f_key <= f_key_mask;
          for (int r = 0; r < REGIONS; r++) begin
            if (f_wipe_mask[r]) begin
              owner[r] <= RF_OWN_WIPE;
              state[r] <= RF_REG_EXPANDING;
              key_logn[r] <= f_logn;
              region_wipe_start[r] <= 1'b1;
            end
          end
        end else begin
          f_own <= f_key_mask;
          f_key <= f_key_mask;
          for (int r = 0; r < REGIONS; r++) begin
            if (f_key_mask[r]) begin
              owner[r] <= RF_OWN_F;
              state[r] <= RF_REG_IN_USE;
            end
          end
        end
      end

      // F releases
      if (f_state == F_RUN && f_done_valid) begin
        for (int r = 0; r < REGIONS; r++) begin
          if (f_own[r] && !z_claim_mask[r]) begin
            if (f_load && (f_cut_now || f_done.status != RF_ST_OK)) begin
              owner[r] <= RF_OWN_WIPE;
              region_wipe_start[r] <= 1'b1;
            end else begin
              owner[r] <= RF_OWN_NONE;
              state[r] <= pending[r] ? RF_REG_EMPTY : RF_REG_VALID;
              f_own[r] <= 1'b0;
              f_key[r] <= 1'b0;
            end
          end
        end
      end
      if (f_state == F_PREWIPE && !f_wipes_left && (f_cut || f_abort_req)) begin
        for (int r = 0; r < REGIONS; r++) begin
          if (f_own[r] && !z_claim_mask[r]) begin
            owner[r] <= RF_OWN_NONE;
            state[r] <= RF_REG_EMPTY;
          end
        end
        f_own <= '0;
        f_key <= '0;
      end
      if (f_state == F_START && f_cut && !f_start) begin
        for (int r = 0; r < REGIONS; r++) begin
          if (f_own[r] && !z_claim_mask[r]) begin
            owner[r] <= RF_OWN_NONE;
            state[r] <= f_load ? RF_REG_EMPTY : RF_REG_VALID;
          end
        end
        f_own <= '0;
        f_key <= '0;
      end

      // ZEROIZE takes every region of the key, from the F job too
      if (z_claim) begin
        for (int r = 0; r < REGIONS; r++) begin
          if (z_key_mask[r]) begin
            owner[r] <= RF_OWN_WIPE;
            state[r] <= RF_REG_ZEROIZING;
            region_wipe_start[r] <= 1'b1;
            z_mask[r] <= 1'b1;
            f_own[r] <= 1'b0;
            f_key[r] <= 1'b0;
            if (!wipe_regions) pending[r] <= 1'b0;
          end
        end
      end
    end
  end

  // status
  logic run_idle;
  logic halt_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_done <= 1'b0;
      run_idle  <= 1'b0;
      halt_idle <= 1'b0;
    end else begin
      wipe_done <= boot_state == BOOT_DONE && pending == '0 &&
        (region_wiping & ~f_own & ~z_mask) == '0 && !wipe_regions;
      run_idle <= boot_state == BOOT_DONE && f_state == F_IDLE && !f_busy && v_idle &&
        z_state == Z_IDLE && !done_valid && pending == '0 && region_wiping == '0;
      halt_idle <= f_halted && v_halted;
    end
  end

  // after a bus fault the engine is idle once both contexts have finished their fault wipes.
  // Both terms are registered, so the cycle that records the fault never shows the idle state
  // of the cycle before it.
  assign idle = fault ? halt_idle : run_idle;

`ifndef SYNTHESIS
  logic [REGIONS-1:0] owner_f;
  for (genvar r = 0; r < REGIONS; r++) begin : g_owner_f
    assign owner_f[r] = owner[r] == RF_OWN_F;
  end

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && !done_ready |=> done_valid && $stable(
      done
  ));
  a_f_owner_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) (owner_f & ~f_own) == '0);
  a_z_excludes_f :
  assert property (@(posedge clk) disable iff (!rst_n) (z_mask & f_own) == '0);
  a_f_halt_holds :
  assert property (@(posedge clk) disable iff (!rst_n) f_state == F_HALT |=> f_state == F_HALT);
  a_idle_after_fault_wipes :
  assert property (@(posedge clk) disable iff (!rst_n) fault |-> idle == $past(
      f_halted && v_halted
  ));
  a_no_idle_at_fault :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(fault) |-> !idle);
  a_no_dispatch_before_wipe :
  assert property (@(posedge clk) disable iff (!rst_n) |take |-> wipe_done);
  a_no_job_during_boot :
  assert property (@(posedge clk) disable iff (!rst_n)
    boot_state != BOOT_DONE |-> !f_start && f_state == F_IDLE && z_state == Z_IDLE);
  a_f_start_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    f_start && !f_cut |-> (f_own != '0) && ((f_own & ~owner_f) == '0));
  a_f_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n) f_start && !f_ready |=> f_start && $stable(
      f_job
  ));

  // region state and owner agree
  for (genvar r = 0; r < REGIONS; r++) begin : g_table_check
    a_in_use_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[r] == RF_REG_IN_USE |-> owner[r] == RF_OWN_F);
    a_valid_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[r] == RF_REG_VALID |-> owner[r] == RF_OWN_NONE);
    a_zeroizing_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[r] == RF_REG_ZEROIZING |-> owner[r] == RF_OWN_WIPE);
    a_expanding_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[r] == RF_REG_EXPANDING |-> owner[r] inside {RF_OWN_F, RF_OWN_WIPE});
  end
`endif

endmodule
