module rf_cover_points #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n
);

  import rf_pkg::*;

  localparam int unsigned QUEUES = RF_QUEUES;
  localparam int unsigned LANES = CFG.sampler_lanes;

  // opcode classes of the completion points, two more than the opcodes
  localparam logic [2:0] OPC_LOAD_KEY = 3'd0;
  localparam logic [2:0] OPC_SIGN = 3'd1;
  localparam logic [2:0] OPC_SIGN_DET = 3'd2;
  localparam logic [2:0] OPC_VERIFY = 3'd3;
  localparam logic [2:0] OPC_ZEROIZE = 3'd4;
  localparam logic [2:0] OPC_UNKNOWN = 3'd5;
  localparam logic [2:0] OPC_NO_FETCH = 3'd6;
  localparam logic [2:0] OPC_KEYGEN = 3'd7;

  function automatic logic [2:0] class_of(rf_opcode_e opcode);
    unique case (opcode)
      RF_OP_LOAD_KEY: return OPC_LOAD_KEY;
      RF_OP_SIGN: return OPC_SIGN;
      RF_OP_SIGN_DET: return OPC_SIGN_DET;
      RF_OP_VERIFY: return OPC_VERIFY;
      RF_OP_ZEROIZE: return OPC_ZEROIZE;
      RF_OP_KEYGEN: return OPC_KEYGEN;
      default: return OPC_UNKNOWN;
    endcase
  endfunction

  // opcode of every dispatched job, by queue and ring index
  logic [2:0] opcode_of[QUEUES][RF_RING_ENTRIES];

  always @(posedge clk) begin
    for (int c = 0; c < 3; c++) begin
      if (u_hostq.job_fire[c])
        opcode_of[u_hostq.job[c].queue_id][u_hostq.job[c].index] <= class_of(u_hostq.job[c].desc.opcode);
    end
  end

  // completions
  logic [2:0] cpl_class;
  rf_status_e cpl_status;
  logic [6:0] cpl_pair;
  logic cpl_restarted;

  always_comb begin
    if (!u_hostq.local_valid) cpl_class = opcode_of[u_hostq.done.queue_id][u_hostq.done.index];
    else if (u_hostq.head_err[u_hostq.local_pick]) cpl_class = OPC_NO_FETCH;
    else cpl_class = class_of(u_hostq.local_desc.opcode);
    cpl_status = u_hostq.cpl_in.status;
    cpl_pair = {cpl_class, cpl_status};
    cpl_restarted = u_hostq.cpl_in.restarts != '0;
  end

  covergroup cg_completion;
    cp_opcode_status: coverpoint cpl_pair {
      bins load_key_ok = {{OPC_LOAD_KEY, RF_ST_OK}};
      bins load_key_dma_error = {{OPC_LOAD_KEY, RF_ST_DMA_ERROR}};
      bins load_key_aborted = {{OPC_LOAD_KEY, RF_ST_ABORTED}};
      bins load_key_invalid = {{OPC_LOAD_KEY, RF_ST_INVALID}};
      bins sign_ok = {{OPC_SIGN, RF_ST_OK}};
      bins sign_verify_fail = {{OPC_SIGN, RF_ST_VERIFY_FAIL}};
      bins sign_dma_error = {{OPC_SIGN, RF_ST_DMA_ERROR}};
      bins sign_aborted = {{OPC_SIGN, RF_ST_ABORTED}};
      bins sign_invalid = {{OPC_SIGN, RF_ST_INVALID}};
      bins sign_limit = {{OPC_SIGN, RF_ST_LIMIT}};
      bins sign_det_ok = {{OPC_SIGN_DET, RF_ST_OK}};
      bins sign_det_verify_fail = {{OPC_SIGN_DET, RF_ST_VERIFY_FAIL}};
      bins sign_det_dma_error = {{OPC_SIGN_DET, RF_ST_DMA_ERROR}};
      bins sign_det_aborted = {{OPC_SIGN_DET, RF_ST_ABORTED}};
      bins sign_det_invalid = {{OPC_SIGN_DET, RF_ST_INVALID}};
      bins sign_det_limit = {{OPC_SIGN_DET, RF_ST_LIMIT}};
      bins verify_ok = {{OPC_VERIFY, RF_ST_OK}};
      bins verify_verify_fail = {{OPC_VERIFY, RF_ST_VERIFY_FAIL}};
      bins verify_dma_error = {{OPC_VERIFY, RF_ST_DMA_ERROR}};
      bins verify_aborted = {{OPC_VERIFY, RF_ST_ABORTED}};
      bins verify_invalid = {{OPC_VERIFY, RF_ST_INVALID}};
      bins zeroize_ok = {{OPC_ZEROIZE, RF_ST_OK}};
      bins zeroize_invalid = {{OPC_ZEROIZE, RF_ST_INVALID}};
      bins unknown_aborted = {{OPC_UNKNOWN, RF_ST_ABORTED}};
      bins unknown_invalid = {{OPC_UNKNOWN, RF_ST_INVALID}};
      bins failed_fetch_dma_error = {{OPC_NO_FETCH, RF_ST_DMA_ERROR}};
    }
    cp_restarts: coverpoint cpl_class iff (cpl_restarted) {
      bins sign = {OPC_SIGN};
      bins sign_det = {OPC_SIGN_DET};
    }
  endgroup

  cg_completion completion_points = new;

  always @(posedge clk) if (rst_n && u_hostq.cpl_in_valid && u_hostq.cpl_in_ready) completion_points.sample();

  // degree of every job that starts work
  logic [2:0] start_class;
  logic [3:0] start_logn;

  covergroup cg_degree;
    cp_class: coverpoint start_class {
      bins load_key = {OPC_LOAD_KEY};
      bins sign = {OPC_SIGN};
      bins sign_det = {OPC_SIGN_DET};
      bins verify = {OPC_VERIFY};
      bins zeroize = {OPC_ZEROIZE};
    }
    cp_logn: coverpoint start_logn {bins logn[] = {[2 : 10]};}
    x_class_logn: cross cp_class, cp_logn;
  endgroup

  cg_degree degree_points = new;

  // a ZEROIZE takes the degree of the key it wipes, and one of an empty region has none
  always @(posedge clk) begin
    if (rst_n && u_seq.f_start && u_seq.f_ready) begin
      start_class = class_of(u_seq.f_job.desc.opcode);
      start_logn = u_seq.f_job.logn;
      degree_points.sample();
    end
    if (rst_n && u_seq.u_vctx.v_start) begin
      start_class = OPC_VERIFY;
      start_logn = u_seq.u_vctx.v_job_q.desc.logn[3:0];
      degree_points.sample();
    end
    if (rst_n && u_seq.z_claim && u_seq.state[u_seq.z_named] != RF_REG_EMPTY) begin
      start_class = OPC_ZEROIZE;
      start_logn = u_seq.key_logn[u_seq.z_named];
      degree_points.sample();
    end
  end

  // sampler pairs
  logic pair_end;
  logic [6:0] pair_rounds;
  logic pair_limit;
  logic trial_discarded;
  logic [LANES-1:0] lane_pending;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lane_pending[l] = u_fctx.u_sampz.g_lane[l].u_lane.in_flight >
      (u_fctx.u_sampz.result_valid[l] ? 1 : 0);
  end

  assign pair_end = u_fctx.u_sampz.finish && !u_fctx.u_sampz.flush;
  assign pair_rounds = 7'(u_fctx.u_sampz.round) + 7'd1;
  assign pair_limit = !u_fctx.u_sampz.both;
  assign trial_discarded = lane_pending != '0;

  covergroup cg_sampler;
    cp_rounds: coverpoint pair_rounds iff (!pair_limit) {
      bins one = {1};
      bins two = {2};
      bins three_or_more = {[3 : 64]};
    }
    cp_limit: coverpoint pair_limit {bins limit = {1'b1};}
    cp_discard: coverpoint trial_discarded {bins speculative_trial_discarded = {1'b1};}
  endgroup

  cg_sampler sampler_points = new;

  always @(posedge clk) if (rst_n && pair_end) sampler_points.sample();

  // aborts by the step of the job they reach
  localparam logic [3:0] PH_HEAD = 4'd0;
  localparam logic [3:0] PH_FETCH = 4'd1;
  localparam logic [3:0] PH_KEY_READ = 4'd2;
  localparam logic [3:0] PH_KEY_EXPANSION = 4'd3;
  localparam logic [3:0] PH_MESSAGE_HASH = 4'd4;
  localparam logic [3:0] PH_SAMPLING = 4'd5;
  localparam logic [3:0] PH_SIGNATURE_WRITE = 4'd6;
  localparam logic [3:0] PH_VERIFY_MESSAGE = 4'd7;
  localparam logic [3:0] PH_OTHER = 4'd8;

  logic [3:0] abort_phase;
  logic [QUEUES-1:0] abort_fetching;
  logic [QUEUES-1:0] abort_in_head;
  logic f_abort_first;
  logic v_abort_first;

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    assign abort_fetching[q] = u_hostq.g_queue[q].fetching &&
      u_hostq.fetch_index[q] == u_hostq.abort_write_index && u_hostq.abort_write_queue == 2'(q);
    assign abort_in_head[q] = u_hostq.head_full[q] && !u_hostq.running[q] &&
      u_hostq.head_index[q] == u_hostq.abort_write_index && u_hostq.abort_write_queue == 2'(q);
  end

  assign f_abort_first = u_fctx.u_job.flow_abort && !u_fctx.u_job.abort_seen;
  assign v_abort_first = u_seq.u_vctx.v_abort && !u_seq.u_vctx.v_abort_req;

  covergroup cg_abort;
    cp_phase: coverpoint abort_phase {
      bins head_buffer = {PH_HEAD};
      bins descriptor_fetch = {PH_FETCH};
      bins key_read = {PH_KEY_READ};
      bins key_expansion = {PH_KEY_EXPANSION};
      bins message_hash = {PH_MESSAGE_HASH};
      bins ffsampling = {PH_SAMPLING};
      bins signature_write = {PH_SIGNATURE_WRITE};
      bins verify_message_read = {PH_VERIFY_MESSAGE};
    }
  endgroup

  cg_abort abort_points = new;

  // the step is read by its state name, because Verilator cannot compare with an enum item of another scope
  always @(posedge clk) begin
    if (rst_n && u_hostq.abort_accept && (abort_fetching != '0 || abort_in_head != '0)) begin
      abort_phase = abort_fetching != '0 ? PH_FETCH : PH_HEAD;
      abort_points.sample();
    end
    if (rst_n && f_abort_first && !u_fctx.kgen_busy) begin
      if (u_fctx.keyx_busy)
        abort_phase = u_fctx.u_keyx.state.name() == "ST_LOAD" ? PH_KEY_READ : PH_KEY_EXPANSION;
      else if (u_fctx.u_sign.state.name() inside {"ST_FRONT", "ST_TARGET"})
        abort_phase = PH_MESSAGE_HASH;
      else if (u_fctx.u_sign.state.name() == "ST_SAMPLE") abort_phase = PH_SAMPLING;
      else if (u_fctx.u_sign.state.name() == "ST_WRITE") abort_phase = PH_SIGNATURE_WRITE;
      else abort_phase = PH_OTHER;
      abort_points.sample();
    end
    if (rst_n && v_abort_first) begin
      abort_phase = u_seq.u_vctx.u_verify.phase.name() == "B_MSG" ? PH_VERIFY_MESSAGE : PH_OTHER;
      abort_points.sample();
    end
  end

  // bus errors and faults
  logic [2:0] error_client;
  rf_axi_ch_e timeout_channel;

  covergroup cg_slave_error;
    cp_client: coverpoint error_client {
      bins read_descriptor_fetch = {3'd0};
      bins read_f_context = {3'd1};
      bins read_v_context = {3'd2};
      bins write_completion = {3'd3};
      bins write_signature = {3'd4};
    }
  endgroup

  covergroup cg_timeout;
    cp_channel: coverpoint timeout_channel {
      bins ar = {RF_CH_AR};
      bins r = {RF_CH_R};
      bins aw = {RF_CH_AW};
      bins w = {RF_CH_W};
      bins b = {RF_CH_B};
    }
  endgroup

  cg_slave_error slave_error_points = new;
  cg_timeout timeout_points = new;

  always @(posedge clk) begin
    for (int c = 0; c < RF_DMA_RD_CLIENTS; c++) begin
      if (rst_n && u_dma.rd_beat_valid[c] && u_dma.rd_beat_ready[c] && u_dma.rd_beat[c].err) begin
        error_client = 3'(c);
        slave_error_points.sample();
      end
    end
    for (int c = 0; c < RF_DMA_WR_CLIENTS; c++) begin
      if (rst_n && u_dma.wr_resp_valid[c] && u_dma.wr_resp[c].err) begin
        error_client = 3'(RF_DMA_RD_CLIENTS + c);
        slave_error_points.sample();
      end
    end
    if (rst_n && u_dma.fault_valid) begin
      timeout_channel = u_dma.fault_channel;
      timeout_points.sample();
    end
  end

  // messages, queues and rings at dispatch
  logic message_signing;
  logic [3:0] message_offset;
  logic [31:0] message_length;
  logic [1:0] dispatch_queue;
  logic dispatch_weighted;

  covergroup cg_message;
    cp_context: coverpoint message_signing {
      bins verify = {1'b0};
      bins signing = {1'b1};
    }
    cp_offset: coverpoint message_offset {bins offset[] = {[0 : 15]};}
    cp_length: coverpoint message_length {
      bins zero = {0};
      bins one = {1};
      bins fifteen = {15};
      bins sixteen = {16};
      bins seventeen = {17};
      bins over_one_burst = {[257 : 32'hFFFF_FFFF]};
    }
    x_offset: cross cp_context, cp_offset;
    x_length: cross cp_context, cp_length;
  endgroup

  covergroup cg_dispatch;
    cp_queue: coverpoint dispatch_queue {bins queue[] = {[0 : 3]};}
    cp_mode: coverpoint dispatch_weighted {
      bins strict = {1'b0};
      bins weighted = {1'b1};
    }
    x_queue_mode: cross cp_queue, cp_mode;
  endgroup

  cg_message message_points = new;
  cg_dispatch dispatch_points = new;

  always @(posedge clk) begin
    for (int c = 0; c < 3; c++) begin
      if (rst_n && u_hostq.job_fire[c]) begin
        dispatch_queue = u_hostq.job[c].queue_id;
        dispatch_weighted = u_hostq.ctrl_weighted;
        dispatch_points.sample();
        if (u_hostq.job[c].desc.opcode inside {RF_OP_SIGN, RF_OP_SIGN_DET, RF_OP_VERIFY}) begin
          message_signing = u_hostq.job[c].desc.opcode != RF_OP_VERIFY;
          message_offset = u_hostq.job[c].desc.msg_addr[3:0];
          message_length = u_hostq.job[c].desc.msg_len;
          message_points.sample();
        end
      end
    end
  end

  logic [1:0] wrapped_queue;
  logic [QUEUES-1:0] ring_wrap;

  for (genvar q = 0; q < QUEUES; q++) begin : g_ring
    assign ring_wrap[q] = u_hostq.g_queue[q].fetching && u_hostq.fetch_done &&
      u_hostq.fetch_index[q] == 6'(RF_RING_ENTRIES - 1);
  end

  covergroup cg_ring;
    cp_descriptor_wrap: coverpoint wrapped_queue {bins queue[] = {[0 : 3]};}
  endgroup

  logic cpl_ring_event;

  covergroup cg_completion_ring;
    cp_event: coverpoint cpl_ring_event {
      bins wrap = {1'b0};
      bins full = {1'b1};
    }
  endgroup

  cg_ring ring_points = new;
  cg_completion_ring completion_ring_points = new;

  always @(posedge clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (rst_n && ring_wrap[q]) begin
        wrapped_queue = 2'(q);
        ring_points.sample();
      end
    end
    if (rst_n && u_hostq.cpl_written && u_hostq.u_cpl.ring_tail == 8'(RF_CPL_ENTRIES - 1)) begin
      cpl_ring_event = 1'b0;
      completion_ring_points.sample();
    end
    if (rst_n && u_hostq.u_cpl.head_valid && u_hostq.u_cpl.ring_full) begin
      cpl_ring_event = 1'b1;
      completion_ring_points.sample();
    end
  end

  // KEYGEN candidates rejected, by the first check that fails
  localparam logic [3:0] KG_RANGE = 4'd0;
  localparam logic [3:0] KG_PARITY = 4'd1;
  localparam logic [3:0] KG_NORM = 4'd2;
  localparam logic [3:0] KG_GRAM_SCHMIDT = 4'd3;
  localparam logic [3:0] KG_INVERTIBLE = 4'd4;
  localparam logic [3:0] KG_SOLVE_GCD = 4'd5;
  localparam logic [3:0] KG_SOLVE_SIZE = 4'd6;
  localparam logic [3:0] KG_SOLVE_RANGE = 4'd7;
  localparam logic [3:0] KG_SOLVE_REDUCTION = 4'd8;

  logic [3:0] keygen_reason;

  covergroup cg_keygen_reject;
    cp_reason: coverpoint keygen_reason {
      bins range = {KG_RANGE};
      bins parity = {KG_PARITY};
      bins norm = {KG_NORM};
      bins gram_schmidt = {KG_GRAM_SCHMIDT};
      bins invertible = {KG_INVERTIBLE};
      bins solve_gcd = {KG_SOLVE_GCD};
      bins solve_size = {KG_SOLVE_SIZE};
      bins solve_fg_range = {KG_SOLVE_RANGE};
      bins solve_reduction = {KG_SOLVE_REDUCTION};
    }
  endgroup

  cg_keygen_reject keygen_reject_points = new;

  always @(posedge clk) begin
    if (rst_n && u_fctx.u_kgen.sample_done_valid && u_fctx.u_kgen.sample_done.reason != rf_kgen_pkg::KGEN_PASS) begin
      unique case (u_fctx.u_kgen.sample_done.reason)
        rf_kgen_pkg::KGEN_RANGE: keygen_reason = KG_RANGE;
        rf_kgen_pkg::KGEN_PARITY: keygen_reason = KG_PARITY;
        default: keygen_reason = KG_NORM;
      endcase
      keygen_reject_points.sample();
    end
    if (rst_n && u_fctx.u_kgen.check_done_valid &&
        u_fctx.u_kgen.check_done.reason != rf_kgen_pkg::KGEN_CHECK_PASS) begin
      keygen_reason = u_fctx.u_kgen.check_done.reason == rf_kgen_pkg::KGEN_CHECK_GRAM_SCHMIDT ?
          KG_GRAM_SCHMIDT : KG_INVERTIBLE;
      keygen_reject_points.sample();
    end
    if (rst_n && u_fctx.u_kgen.solve_done_valid && u_fctx.u_kgen.solve_done.result != RF_SOLVE_OK) begin
      unique case (u_fctx.u_kgen.solve_done.result)
        RF_SOLVE_GCD: keygen_reason = KG_SOLVE_GCD;
        RF_SOLVE_SIZE: keygen_reason = KG_SOLVE_SIZE;
        RF_SOLVE_RANGE: keygen_reason = KG_SOLVE_RANGE;
        default: keygen_reason = KG_SOLVE_REDUCTION;
      endcase
      keygen_reject_points.sample();
    end
  end

  // KEYGEN completions; an INVALID of a job that started comes from the expansion checks
  logic kg_started[QUEUES][RF_RING_ENTRIES];
  logic kg_cpl_started;
  logic kg_cpl_rejected;

  always @(posedge clk) begin
    for (int c = 0; c < 3; c++) begin
      if (u_hostq.job_fire[c]) kg_started[u_hostq.job[c].queue_id][u_hostq.job[c].index] <= 1'b0;
    end
    if (u_seq.f_start && u_seq.f_ready) kg_started[u_seq.f_job_q.queue_id][u_seq.f_job_q.index] <= 1'b1;
  end

  always_comb begin
    kg_cpl_started  = !u_hostq.local_valid && kg_started[u_hostq.done.queue_id][u_hostq.done.index];
    kg_cpl_rejected = u_hostq.cpl_in.restarts != '0;
  end

  covergroup cg_keygen_completion;
    cp_status: coverpoint {
      cpl_status, kg_cpl_started
    } {
      bins ok = {{RF_ST_OK, 1'b1}};
      bins dma_error = {{RF_ST_DMA_ERROR, 1'b1}};
      bins aborted = {{RF_ST_ABORTED, 1'b0}, {RF_ST_ABORTED, 1'b1}};
      bins limit = {{RF_ST_LIMIT, 1'b1}};
      bins invalid_descriptor = {{RF_ST_INVALID, 1'b0}};
      bins invalid_expansion = {{RF_ST_INVALID, 1'b1}};
    }
    cp_ok_after_rejects: coverpoint kg_cpl_rejected iff (cpl_status == RF_ST_OK) {bins rejected = {1'b1};}
  endgroup

  cg_keygen_completion keygen_completion_points = new;

  always @(posedge clk) begin
    if (rst_n && u_hostq.cpl_in_valid && u_hostq.cpl_in_ready && cpl_class == OPC_KEYGEN)
      keygen_completion_points.sample();
  end

  // KEYGEN seed source and export at the start of the job
  logic [1:0] keygen_flags;

  covergroup cg_keygen_flags;
    cp_flags: coverpoint keygen_flags {
      bins trng_seed = {2'b00};
      bins memory_seed = {2'b01};
      bins trng_seed_export = {2'b10};
      bins memory_seed_export = {2'b11};
    }
  endgroup

  cg_keygen_flags keygen_flag_points = new;

  always @(posedge clk) begin
    if (rst_n && u_fctx.u_kgen.start) begin
      keygen_flags = {
        u_fctx.u_kgen.job.desc.flags[RF_KG_FLAG_EXPORT], u_fctx.u_kgen.job.desc.flags[RF_KG_FLAG_SEED_MEMORY]
      };
      keygen_flag_points.sample();
    end
  end

  // KEYGEN aborts by the phase of rf_kgen
  logic [2:0] keygen_abort_phase;

  covergroup cg_keygen_abort;
    cp_phase: coverpoint keygen_abort_phase {
      bins seed = {3'd0};
      bins candidate = {3'd1};
      bins ntru_solve = {3'd2};
      bins expansion = {3'd3};
      bins output_write = {3'd4};
    }
  endgroup

  cg_keygen_abort keygen_abort_points = new;

  always @(posedge clk) begin
    if (rst_n && f_abort_first && u_fctx.kgen_busy) begin
      unique case (u_fctx.u_kgen.phase)
        rf_kgen_pkg::KG_PH_SEED: keygen_abort_phase = 3'd0;
        rf_kgen_pkg::KG_PH_SAMPLE, rf_kgen_pkg::KG_PH_CHECK: keygen_abort_phase = 3'd1;
        rf_kgen_pkg::KG_PH_SOLVE: keygen_abort_phase = 3'd2;
        rf_kgen_pkg::KG_PH_EXPAND: keygen_abort_phase = 3'd3;
        rf_kgen_pkg::KG_PH_OUT_H, rf_kgen_pkg::KG_PH_OUT_IMAGE: keygen_abort_phase = 3'd4;
        default: keygen_abort_phase = 3'd7;
      endcase
      keygen_abort_points.sample();
    end
  end

endmodule

bind rf_falcon rf_cover_points #(.CFG(CFG)) u_cover_points (
    .clk(clk),
    .rst_n(rst_n_sync)
);
