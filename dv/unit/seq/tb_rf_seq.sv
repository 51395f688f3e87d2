module tb_rf_seq;

  import rf_pkg::*;

  localparam rf_cfg_t CFG = '{sampler_lanes: 2, fp_pipes: 2, key_slots: 2, max_logn: 9};
  localparam int unsigned REGIONS = rf_regions(CFG);
  localparam int unsigned ROWS = rf_region_rows(CFG);
  localparam int unsigned MAX_LOGN = CFG.max_logn;
  localparam int unsigned Q = 12289;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int errors = 0;

  task automatic fail(input string text);
    errors++;
    $display("ERROR %0t: %s", $time, text);
  endtask

  // control state of the VERIFY flow as every reset ends
  always @(posedge rst_n) begin
    if (u_seq.u_vctx.u_verify.gear_full || u_seq.u_vctx.u_verify.split_sent ||
        u_seq.u_vctx.u_verify.lasts_seen != '0 || u_seq.u_vctx.u_verify.gear_lane != '0 ||
        u_seq.u_vctx.u_verify.salt_beat != '0 || u_seq.u_vctx.u_verify.phase != '0) begin
      fail("VERIFY flow control state not cleared by reset");
    end
  end

  // DUT
  logic [2:0] job_valid;
  logic [2:0] job_ready;
  rf_job_t job[3];
  logic abort_valid;
  logic [1:0] abort_queue;
  logic [5:0] abort_index;
  logic done_valid;
  logic done_ready;
  rf_job_done_t done;
  logic wipe_done;
  logic idle;
  logic [2:0] ctx_busy;
  logic wipe_regions;
  logic f_start;
  logic f_ready;
  rf_f_job_t f_job;
  logic f_busy;
  logic f_done_valid;
  rf_f_done_t f_done;
  logic f_abort;
  logic f_wipe;
  rf_region_owner_e [REGIONS-1:0] region_owner;
  logic [REGIONS-1:0] region_wipe_start;
  logic [REGIONS-1:0] region_wipe_busy;
  logic [REGIONS-1:0] region_wipe_done;
  logic [2:0] f_region;
  logic [REGIONS-1:0] region_max_key;
  logic [REGIONS-1:0] zeroize_hold;
  logic f_req_valid;
  rf_region_req_t f_req;
  logic f_rsp_valid;
  rf_region_rsp_t f_rsp;
  logic [3:0] logn_v;
  logic dma_cmd_valid;
  logic dma_cmd_ready;
  rf_dma_cmd_t dma_cmd;
  logic dma_beat_valid;
  logic dma_beat_ready;
  rf_dma_rbeat_t dma_beat;
  logic spg_flush;
  logic spg_cmd_valid;
  logic spg_cmd_ready;
  rf_spg_cmd_t spg_cmd;
  logic spg_cmd_done;
  logic spg_absorb_valid;
  logic spg_absorb_ready;
  rf_byte_beat_t spg_absorb;
  logic spg_coef_valid;
  logic spg_coef_ready;
  logic [15:0] spg_coef;
  logic fault = 1'b0;
  logic dma_cancel;
  logic dma_idle;
  logic ntt_flush;
  logic ntt_cmd_valid;
  logic ntt_cmd_ready;
  rf_ntt_cmd_t ntt_cmd;
  logic ntt_done_valid;
  rf_ntt_done_t ntt_done;
  logic ntt_load_valid;
  logic ntt_load_ready;
  logic [15:0] ntt_load;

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
    .q_v(14'(Q)),
    .hash_kq_v(16'd61445),
    .v_dma_cmd_valid(dma_cmd_valid),
    .v_dma_cmd_ready(dma_cmd_ready),
    .v_dma_cmd(dma_cmd),
    .v_dma_beat_valid(dma_beat_valid),
    .v_dma_beat_ready(dma_beat_ready),
    .v_dma_beat(dma_beat),
    .v_dma_cancel(dma_cancel),
    .v_dma_idle(dma_idle),
    .v_spg_flush(spg_flush),
    .v_spg_cmd_valid(spg_cmd_valid),
    .v_spg_cmd_ready(spg_cmd_ready),
    .v_spg_cmd(spg_cmd),
    .v_spg_cmd_done(spg_cmd_done),
    .v_spg_absorb_valid(spg_absorb_valid),
    .v_spg_absorb_ready(spg_absorb_ready),
    .v_spg_absorb(spg_absorb),
    .v_spg_coef_valid(spg_coef_valid),
    .v_spg_coef_ready(spg_coef_ready),
    .v_spg_coef(spg_coef),
    .v_ntt_flush(ntt_flush),
    .v_ntt_cmd_valid(ntt_cmd_valid),
    .v_ntt_cmd_ready(ntt_cmd_ready),
    .v_ntt_cmd(ntt_cmd),
    .v_ntt_done_valid(ntt_done_valid),
    .v_ntt_done(ntt_done),
    .v_ntt_load_valid(ntt_load_valid),
    .v_ntt_load_ready(ntt_load_ready),
    .v_ntt_load(ntt_load)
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

  // region contents seen from the testbench
  function automatic logic [255:0] peek(int region, int row);
    case (region)
      0: return u_regions.g_region[0].u_ram.g_flops.array[row];
      1: return u_regions.g_region[1].u_ram.g_flops.array[row];
      2: return u_regions.g_region[2].u_ram.g_flops.array[row];
      default: return u_regions.g_region[3].u_ram.g_flops.array[row];
    endcase
  endfunction

  task automatic fill_regions_with_garbage();
    for (int row = 0; row < ROWS; row++) begin
      u_regions.g_region[0].u_ram.g_flops.array[row] = {8{$urandom()}};
      u_regions.g_region[1].u_ram.g_flops.array[row] = {8{$urandom()}};
      u_regions.g_region[2].u_ram.g_flops.array[row] = {8{$urandom()}};
      u_regions.g_region[3].u_ram.g_flops.array[row] = {8{$urandom()}};
    end
  endtask

  function automatic bit region_is_zero(int region);
    for (int row = 0; row < ROWS; row++) begin
      if (peek(region, row) != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // completions, collected with random back-pressure, or held back by a test
  bit done_hold = 1'b0;
  rf_job_done_t dones[$];

  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) dones.push_back(done);
    done_ready <= ($urandom_range(3, 0) != 0) && !done_hold;
  end

  // ---------------------------------------------------------------------
  // F flow stand-in: writes a pattern at LOAD_KEY and checks it at SIGN
  int f_load_delay = 200;
  int f_sign_delay = 200;
  int f_abort_delay = 0;
  rf_status_e f_load_status = RF_ST_OK;
  int f_starts = 0;
  rf_f_job_t f_last_job;
  bit f_saw_abort;
  int sign_mismatch = 0;

  function automatic logic [255:0] pattern(logic [31:0] tag, int row);
    return {tag, 32'(row), 192'h5a5a_0000_1111_2222_3333_4444_5555_6666_7777_8888_9999_aaaa};
  endfunction

  function automatic int key_rows(int logn);
    return (logn == MAX_LOGN) ? 2 * ROWS : ROWS;
  endfunction

  // sample rows at both ends of every region the key spans
  function automatic int probe_row(int k, int logn);
    int span = key_rows(logn);
    case (k)
      0: return 0;
      1: return 1;
      2: return span / 2 - 1;
      3: return span / 2;
      4: return span - 2;
      default: return span - 1;
    endcase
  endfunction

  logic [31:0] key_tag[REGIONS];

  always @(posedge clk) f_ready <= $urandom_range(1, 0);

  logic f_run_busy;
  logic f_boot_busy = 1'b0;
  int f_boot_wipes = 0;

  assign f_busy = f_run_busy || f_boot_busy;

  // rf_fctx ends its fault wipe and halts a while after the fault
  logic f_halted;
  int f_halt_wait;

  always @(posedge clk) begin
    if (!rst_n || !fault) begin
      f_halted <= 1'b0;
      f_halt_wait <= 0;
    end else if (f_halt_wait == 40) begin
      f_halted <= 1'b1;
    end else begin
      f_halt_wait <= f_halt_wait + 1;
    end
  end

  // the F wipe after reset, with dispatch and WIPE_DONE held until it ends
  always @(posedge clk) begin
    if (rst_n && f_wipe) begin
      f_boot_wipes++;
      fork
        begin
          repeat (2) @(negedge clk);
          f_boot_busy = 1'b1;
          repeat (40) begin
            @(negedge clk);
            if (wipe_done) fail("WIPE_DONE set during the F wipe after reset");
            if (job_ready != '0) fail("job taken during the F wipe after reset");
          end
          f_boot_busy = 1'b0;
        end
      join_none
    end
  end

  initial begin
    f_run_busy = 1'b0;
    f_done_valid = 1'b0;
    f_done = '0;
    f_req_valid = 1'b0;
    f_req = '0;
    forever begin
      @(posedge clk);
      if (rst_n && f_start && f_ready) begin
        f_starts++;
        f_last_job = f_job;
        f_saw_abort = 1'b0;
        fork
          f_run(f_job);
        join
      end
    end
  end

  task automatic f_run(input rf_f_job_t fj);
    int delay;
    logic [255:0] got;
    delay = (fj.desc.opcode == RF_OP_LOAD_KEY) ? f_load_delay : f_sign_delay;
    for (int k = 0; k < 6; k++) begin
      @(negedge clk);
      f_req_valid = 1'b1;
      f_req.row = 13'(probe_row(k, fj.logn));
      f_req.write = fj.desc.opcode == RF_OP_LOAD_KEY;
      f_req.wdata = pattern(fj.desc.tag, probe_row(k, fj.logn));
      @(negedge clk);
      f_req_valid = 1'b0;
      if (fj.desc.opcode != RF_OP_LOAD_KEY) begin
        while (!f_rsp_valid) @(negedge clk);
        got = f_rsp.rdata;
        if (!f_abort && got != pattern(key_tag[fj.region], probe_row(k, fj.logn))) sign_mismatch++;
      end
    end
    for (int c = 0; c < delay; c++) begin
      @(negedge clk);
      if (!rst_n) return;
      if (f_abort) begin
        f_saw_abort = 1'b1;
        repeat (f_abort_delay) @(negedge clk);
        break;
      end
    end
    @(negedge clk);
    f_done_valid = 1'b1;
    f_done.restarts = 16'(fj.desc.tag[3:0]);
    if (f_saw_abort) f_done.status = RF_ST_ABORTED;
    else if (fj.desc.opcode == RF_OP_LOAD_KEY) f_done.status = f_load_status;
    else f_done.status = RF_ST_OK;
    f_run_busy = 1'b1;
    @(negedge clk);
    f_done_valid = 1'b0;
    repeat (5) @(negedge clk);
    f_run_busy = 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // DMA read client stand-in over a byte memory
  logic [7:0] mem[logic [63:0]];
  logic [63:0] err_lo = '1;
  logic [63:0] err_hi = '0;
  rf_dma_cmd_t dma_cmds[$];
  int dma_cmd_count = 0;

  bit dma_streaming = 1'b0;
  int cycle = 0;

  always @(posedge clk) cycle++;
  int beats_after_cancel = 0;

  always @(posedge clk) begin
    if (rst_n && dma_cmd_valid && dma_cmd_ready) begin
      if (!dma_cancel) dma_cmds.push_back(dma_cmd);
      dma_cmd_count++;
    end
    if (dma_cancel) dma_cmds.delete();
    if (dma_cancel && dma_beat_valid && dma_beat_ready) beats_after_cancel++;
    dma_cmd_ready <= $urandom_range(1, 0) || dma_cancel;
  end

  assign dma_idle = dma_cmds.size() == 0 && !dma_streaming;

  initial begin
    dma_beat_valid = 1'b0;
    dma_beat = '0;
    forever begin
      @(negedge clk);
      if (dma_cmds.size() != 0 && rst_n) begin
        automatic rf_dma_cmd_t cmd = dma_cmds.pop_front();
        automatic longint pos = 0;
        dma_streaming = 1'b1;
        do begin
          automatic rf_dma_rbeat_t beat = '0;
          automatic int take = (cmd.len - pos > 16) ? 16 : int'(cmd.len - pos);
          for (int b = 0; b < take; b++) begin
            automatic logic [63:0] a = cmd.addr + 64'(pos) + 64'(b);
            beat.data[8*b+:8] = mem.exists(a) ? mem[a] : 8'h00;
            if (a >= err_lo && a <= err_hi) beat.err = 1'b1;
          end
          beat.bytes = 5'(take);
          pos += take;
          beat.last = pos >= cmd.len;
          dma_beat = beat;
          dma_beat_valid = 1'b1;
          do @(negedge clk); while (!dma_beat_ready_q && rst_n);
          dma_beat_valid = 1'b0;
        end while (pos < cmd.len && rst_n && !dma_cancel);
        dma_streaming = 1'b0;
      end
    end
  end

  logic dma_beat_ready_q;
  always @(posedge clk) dma_beat_ready_q <= dma_beat_valid && dma_beat_ready;

  // ---------------------------------------------------------------------
  // sponge 1 stand-in: records absorbed bytes, squeezes a known sequence
  logic [7:0] absorbed[$];
  int flushes = 0;
  int squeeze_count = 0;
  logic spg_busy;
  rf_spg_cmd_t spg_now;
  int spg_left;

  function automatic logic [15:0] c_value(int i);
    return 16'((i * 7919 + 11) % Q);
  endfunction

  assign spg_cmd_ready = !spg_busy;
  bit spg_stall = 1'b0;
  assign spg_absorb_ready = spg_busy && spg_now.op == RF_SPG_ABSORB && !spg_stall;
  assign spg_coef_valid = spg_busy && spg_now.op == RF_SPG_SQUEEZE_COEFS && spg_left > 0;
  assign spg_coef = c_value(squeeze_count);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spg_busy <= 1'b0;
      spg_cmd_done <= 1'b0;
      spg_left <= 0;
    end else begin
      spg_cmd_done <= 1'b0;
      if (spg_flush) begin
        flushes++;
        spg_busy <= 1'b0;
      end else if (spg_cmd_valid && spg_cmd_ready) begin
        spg_now <= spg_cmd;
        if (spg_cmd.op == RF_SPG_INIT) begin
          absorbed.delete();
          spg_cmd_done <= 1'b1;
        end else if (spg_cmd.op == RF_SPG_FINAL) begin
          spg_cmd_done <= 1'b1;
        end else begin
          spg_busy <= 1'b1;
          spg_left <= int'(spg_cmd.count);
          if (spg_cmd.op == RF_SPG_SQUEEZE_COEFS) squeeze_count <= 0;
        end
      end else if (spg_busy && spg_now.op == RF_SPG_ABSORB && spg_absorb_valid) begin
        for (int b = 0; b < int'(spg_absorb.bytes); b++) absorbed.push_back(spg_absorb.data[8*b+:8]);
        if (spg_absorb.last) begin
          spg_busy <= 1'b0;
          spg_cmd_done <= 1'b1;
        end
      end else if (spg_coef_valid && spg_coef_ready) begin
        squeeze_count <= squeeze_count + 1;
        spg_left <= spg_left - 1;
        if (spg_left == 1) begin
          spg_busy <= 1'b0;
          spg_cmd_done <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // NTT V partition stand-in: keeps loaded operands, answers each command
  logic [15:0] ntt_mem[3 << MAX_LOGN];
  bit ntt_pass = 1'b1;
  rf_ntt_op_e ntt_ops[$];
  logic ntt_busy;
  rf_ntt_cmd_t ntt_now;
  int ntt_left;
  int ntt_wait;

  assign ntt_cmd_ready = !ntt_busy && !ntt_flush;
  assign ntt_load_ready = ntt_busy && ntt_now.op == RF_NTT_LOAD && ($urandom_range(3, 0) != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ntt_busy <= 1'b0;
      ntt_done_valid <= 1'b0;
      ntt_done <= '0;
    end else begin
      ntt_done_valid <= 1'b0;
      if (ntt_flush) begin
        ntt_busy <= 1'b0;
      end else if (ntt_cmd_valid && ntt_cmd_ready) begin
        ntt_now <= ntt_cmd;
        ntt_ops.push_back(ntt_cmd.op);
        ntt_busy <= 1'b1;
        ntt_left <= 1 << ntt_cmd.logn;
        ntt_wait <= 8;
      end else if (ntt_busy && ntt_now.op == RF_NTT_LOAD) begin
        if (ntt_load_valid && ntt_load_ready) begin
          ntt_mem[int'(ntt_now.a) + (1 << ntt_now.logn) - ntt_left] <= ntt_load;
          ntt_left <= ntt_left - 1;
          if (ntt_left == 1) begin
            ntt_busy <= 1'b0;
            ntt_done_valid <= 1'b1;
          end
        end
      end else if (ntt_busy) begin
        ntt_wait <= ntt_wait - 1;
        if (ntt_wait == 0) begin
          ntt_busy <= 1'b0;
          ntt_done_valid <= 1'b1;
          ntt_done.flag <= (ntt_now.op == RF_NTT_VERIFY) && !ntt_pass;
          ntt_done.norm <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // job helpers
  int next_index[4] = '{0, 0, 0, 0};

  function automatic rf_job_t make_job(rf_opcode_e op, int logn, int slot, int half, int queue,
                                      logic [31:0] tag);
    rf_job_t j = '0;
    j.desc.opcode = op;
    j.desc.logn = 8'(logn);
    j.desc.slot = 8'(slot);
    j.desc.half = 8'(half);
    j.desc.tag = tag;
    j.desc.key_addr = 64'h1000;
    j.desc.sig_addr = 64'h2000;
    j.desc.msg_addr = 64'h3003;
    j.desc.msg_len = 32'd45;
    j.queue_id = 2'(queue);
    j.index = 6'(next_index[queue]);
    next_index[queue] = (next_index[queue] + 1) % 64;
    return j;
  endfunction

  function automatic int ctx_of(rf_opcode_e op);
    case (op)
      RF_OP_VERIFY: return 1;
      RF_OP_ZEROIZE: return 2;
      default: return 0;
    endcase
  endfunction

  task automatic send(input rf_job_t j);
    int c = ctx_of(j.desc.opcode);
    @(negedge clk);
    job[c] = j;
    job_valid[c] = 1'b1;
    do @(posedge clk); while (!job_ready[c]);
    @(negedge clk);
    job_valid[c] = 1'b0;
  endtask

  // waits for the completion carrying tag and checks every field
  task automatic expect_done(input rf_job_t j, input rf_status_e status, input int restarts,
                             input int limit = 200000);
    int cycles = 0;
    while (1) begin
      for (int i = 0; i < dones.size(); i++) begin
        if (dones[i].tag == j.desc.tag) begin
          rf_job_done_t d = dones[i];
          dones.delete(i);
          if (d.status != status || d.restarts != 16'(restarts) || d.queue_id != j.queue_id ||
              d.index != j.index)
            fail($sformatf("tag %h: status %s restarts %0d queue %0d index %0d, want %s %0d %0d %0d",
              j.desc.tag, d.status.name(), d.restarts, d.queue_id, d.index, status.name(), restarts,
              j.queue_id, j.index));
          return;
        end
      end
      @(posedge clk);
      cycles++;
      if (cycles > limit) begin
        fail($sformatf("tag %h: no completion", j.desc.tag));
        return;
      end
    end
  endtask

  // position of a tag in the completion order seen so far
  int order[logic [31:0]];
  int order_count = 0;
  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      order[done.tag] = order_count;
      order_count++;
    end
  end

  // ---------------------------------------------------------------------
  // VERIFY operands in memory
  logic [15:0] h_ref[];
  logic [15:0] s2_ref[];
  logic [7:0] salt_msg_ref[$];

  task automatic place_verify(input int logn, input logic [63:0] pk, input logic [63:0] sig,
                              input logic [63:0] msg, input int msg_len, input int bad_h,
                              input int bad_s2);
    int n = 1 << logn;
    h_ref = new[n];
    s2_ref = new[n];
    salt_msg_ref.delete();
    for (int i = 0; i < n; i++) begin
      h_ref[i] = 16'($urandom_range(Q - 1, 0));
      if (i == bad_h) h_ref[i] = 16'(Q);
      s2_ref[i] = 16'($signed(17'($urandom_range(600, 0)) - 17'd300));
      if (i == bad_s2) s2_ref[i] = 16'((Q + 1) / 2);
      mem[pk + 64'(2 * i)] = h_ref[i][7:0];
      mem[pk + 64'(2 * i + 1)] = h_ref[i][15:8];
      mem[sig + 64'(40 + 2 * i)] = s2_ref[i][7:0];
      mem[sig + 64'(41 + 2 * i)] = s2_ref[i][15:8];
    end
    for (int b = 0; b < 40; b++) begin
      mem[sig + 64'(b)] = 8'($urandom());
      salt_msg_ref.push_back(mem[sig + 64'(b)]);
    end
    for (int b = 0; b < msg_len; b++) begin
      mem[msg + 64'(b)] = 8'($urandom());
      salt_msg_ref.push_back(mem[msg + 64'(b)]);
    end
  endtask

  task automatic check_verify_operands(input int logn, input rf_job_t j);
    int n = 1 << logn;
    for (int i = 0; i < n; i++) begin
      if (ntt_mem[i] != h_ref[i]) begin
        fail($sformatf("h[%0d] %h want %h", i, ntt_mem[i], h_ref[i]));
        break;
      end
      if (ntt_mem[(1 << MAX_LOGN) + i] != s2_ref[i]) begin
        fail($sformatf("s2[%0d] %h want %h", i, ntt_mem[(1 << MAX_LOGN) + i], s2_ref[i]));
        break;
      end
      if (ntt_mem[2 * (1 << MAX_LOGN) + i] != c_value(i)) begin
        fail($sformatf("c[%0d] %h want %h", i, ntt_mem[2 * (1 << MAX_LOGN) + i], c_value(i)));
        break;
      end
    end
    if (absorbed.size() != salt_msg_ref.size()) begin
      fail($sformatf("absorbed %0d bytes, want %0d", absorbed.size(), salt_msg_ref.size()));
    end else begin
      foreach (absorbed[i]) begin
        if (absorbed[i] != salt_msg_ref[i]) begin
          fail($sformatf("absorbed byte %0d %h want %h", i, absorbed[i], salt_msg_ref[i]));
          break;
        end
      end
    end
    if (j.desc.msg_len != 32'(salt_msg_ref.size() - 40)) fail("message length");
  endtask

  function automatic bit ops_are(rf_ntt_op_e want[$]);
    if (ntt_ops.size() != want.size()) return 1'b0;
    foreach (want[i]) if (ntt_ops[i] != want[i]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic run_verify(input int logn, input int msg_len, input int bad_h, input int bad_s2,
                            input bit pass, input rf_status_e want, input logic [31:0] tag,
                            input int queue);
    rf_job_t j = make_job(RF_OP_VERIFY, logn, 0, 0, queue, tag);
    rf_ntt_op_e full[$] = '{RF_NTT_LOAD, RF_NTT_LOAD, RF_NTT_FWD, RF_NTT_FWD, RF_NTT_PMUL,
                            RF_NTT_INV, RF_NTT_LOAD, RF_NTT_VERIFY, RF_NTT_CLEAR};
    int flushes_before = flushes;
    j.desc.key_addr = 64'h10000 + 64'(logn) * 64'h1000;
    j.desc.sig_addr = 64'h20000 + 64'(logn) * 64'h1000;
    j.desc.msg_addr = 64'h30000 + 64'(logn) * 64'h1000 + 64'(msg_len % 16);
    j.desc.msg_len = 32'(msg_len);
    place_verify(logn, j.desc.key_addr, j.desc.sig_addr, j.desc.msg_addr, msg_len, bad_h, bad_s2);
    ntt_pass = pass;
    ntt_ops.delete();
    for (int i = 0; i < (3 << MAX_LOGN); i++) ntt_mem[i] = '0;
    send(j);
    expect_done(j, want, 0);
    if (want != RF_ST_DMA_ERROR) check_verify_operands(logn, j);
    // a slave error clears every quarter of the partition
    if (want == RF_ST_DMA_ERROR) repeat (3) full.push_back(RF_NTT_CLEAR);
    if (!ops_are(full)) fail($sformatf("tag %h: NTT command sequence", tag));
    if (flushes != flushes_before + 1) fail($sformatf("tag %h: sponge not flushed once", tag));
  endtask

  // an F job cut before it starts, and an error beat taken by a VERIFY in its drain
  int cuts_before_start = 0;
  int drain_errors = 0;

  int wipe_restarts = 0;
  int verify_waits = 0;
  int f_waits = 0;

  always @(posedge clk) begin
    if (rst_n && wipe_regions && u_seq.bg_start != '0) wipe_restarts++;
    if (rst_n && int'(u_seq.u_vctx.v_state) == 3 && !u_seq.done_pop[1]) verify_waits++;
    if (rst_n && int'(u_seq.f_state) == 6 && !u_seq.done_pop[0]) f_waits++;
    if (rst_n && int'(u_seq.f_state) == 3 && u_seq.f_cut && !u_seq.f_start) cuts_before_start++;
    if (rst_n && dma_beat_valid && dma_beat_ready && dma_beat.err && int'(u_seq.u_vctx.u_verify.run) == 2)
      drain_errors++;
  end

  // ---------------------------------------------------------------------
  initial begin
    rf_job_t j;
    rf_job_t k;
    int starts;
    int dma_before;
    bit taken;

    job_valid = '0;
    for (int c = 0; c < 3; c++) job[c] = '0;
    abort_valid = 1'b0;
    abort_queue = '0;
    abort_index = '0;
    wipe_regions = 1'b0;

    // wipe after reset, nothing dispatched before it ends
    fill_regions_with_garbage();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    job_valid[2] = 1'b1;
    job[2] = make_job(RF_OP_ZEROIZE, 0, 0, 0, 3, 32'hEE00_0001);
    for (int c = 0; c < ROWS; c++) begin
      @(posedge clk);
      if (job_ready != '0) fail("job taken before the wipe after reset ended");
    end
    wait (wipe_done);
    do @(posedge clk); while (!job_ready[2]);
    @(negedge clk);
    job_valid[2] = 1'b0;
    for (int r = 0; r < REGIONS; r++) if (!region_is_zero(r)) fail($sformatf("region %0d not wiped", r));
    expect_done(job[2], RF_ST_OK, 0);
    $display("reset wipe and ZEROIZE of an empty slot done");

    // descriptors that complete INVALID without any access
    starts = f_starts;
    dma_before = dma_cmd_count;
    j = make_job(rf_opcode_e'(8'h07), 2, 0, 0, 0, 32'hA000_0001);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_LOAD_KEY, 1, 0, 0, 0, 32'hA000_0002);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_LOAD_KEY, MAX_LOGN + 1, 0, 0, 0, 32'hA000_0003);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_LOAD_KEY, 4, 2, 0, 0, 32'hA000_0004);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_LOAD_KEY, 4, 0, 2, 0, 32'hA000_0005);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_LOAD_KEY, MAX_LOGN, 0, 1, 0, 32'hA000_0006);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_LOAD_KEY, 4, 0, 0, 0, 32'hA000_0007);
    j.desc.key_addr = 64'h1008;
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_SIGN, 4, 0, 0, 0, 32'hA000_0008);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_SIGN_DET, 4, 1, 1, 0, 32'hA000_0009);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_VERIFY, 1, 0, 0, 1, 32'hA000_000A);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_VERIFY, 4, 0, 0, 1, 32'hA000_000B);
    j.desc.sig_addr = 64'h2004;
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_ZEROIZE, 0, 2, 0, 2, 32'hA000_000C);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_SIGN, 4, 0, 0, 0, 32'hA000_000D);
    j.desc.sig_addr = 64'h2001;
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_LOAD_KEY, 4, 0, 0, 0, 32'hA000_000E);
    j.aborted = 1'b1;
    send(j);
    expect_done(j, RF_ST_ABORTED, 0);
    if (f_starts != starts) fail("an INVALID or aborted F descriptor reached the F flow");
    if (dma_cmd_count != dma_before) fail("an INVALID VERIFY issued a DMA command");
    $display("INVALID descriptors done");

    // LOAD_KEY below MAX_LOGN, then SIGN reads it back through the store
    j = make_job(RF_OP_LOAD_KEY, 5, 0, 1, 0, 32'hB000_0001);
    send(j);
    expect_done(j, RF_ST_OK, 0);
    if (f_last_job.region != 3'd1 || f_last_job.logn != 4'd5) fail("LOAD_KEY region or logn");
    key_tag[1] = j.desc.tag;
    j = make_job(RF_OP_SIGN, 9, 0, 1, 1, 32'hB000_0002);
    send(j);
    expect_done(j, RF_ST_OK, 2);
    if (f_last_job.region != 3'd1 || f_last_job.logn != 4'd5) fail("SIGN region or logn");
    if (sign_mismatch != 0) fail("SIGN read back other data than LOAD_KEY wrote");

    // a MAX_LOGN key spans both regions of slot 1
    j = make_job(RF_OP_LOAD_KEY, MAX_LOGN, 1, 0, 0, 32'hB000_0003);
    send(j);
    expect_done(j, RF_ST_OK, 0);
    key_tag[2] = j.desc.tag;
    key_tag[3] = j.desc.tag;
    if (peek(3, ROWS - 1) != pattern(j.desc.tag, 2 * ROWS - 1)) fail("MAX_LOGN key row steering");
    if (peek(2, ROWS - 1) != pattern(j.desc.tag, ROWS - 1)) fail("MAX_LOGN key first region");
    j = make_job(RF_OP_SIGN, 0, 1, 1, 1, 32'hB000_0004);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    j = make_job(RF_OP_SIGN_DET, 0, 1, 0, 1, 32'hB000_0005);
    send(j);
    expect_done(j, RF_ST_OK, 5);
    if (sign_mismatch != 0) fail("SIGN of the MAX_LOGN key read other data");
    j = make_job(RF_OP_ZEROIZE, 0, 1, 1, 2, 32'hB000_0006);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    $display("LOAD_KEY and SIGN through the store done");

    // ZEROIZE of the key a running SIGN uses: SIGN ends ABORTED first, even when
    // it reaches its safe point long after the wipe has finished
    f_sign_delay = 3000;
    f_abort_delay = 3 * ROWS;
    j = make_job(RF_OP_SIGN, 0, 1, 0, 0, 32'hC000_0001);
    k = make_job(RF_OP_ZEROIZE, 0, 1, 0, 3, 32'hC000_0002);
    starts = f_starts;
    fork
      send(j);
      begin
        wait (f_starts != starts);
        repeat (100) @(posedge clk);
        send(k);
      end
    join
    expect_done(j, RF_ST_ABORTED, 1);
    expect_done(k, RF_ST_OK, 0);
    if (!(order[j.desc.tag] < order[k.desc.tag])) fail("ZEROIZE completed before the SIGN it aborted");
    if (!region_is_zero(2) || !region_is_zero(3)) fail("ZEROIZE left key data");
    j = make_job(RF_OP_SIGN, 0, 1, 0, 0, 32'hC000_0003);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    f_sign_delay = 200;
    f_abort_delay = 0;
    $display("ZEROIZE during SIGN done");

    // ZEROIZE during LOAD_KEY expansion leaves the region empty and wiped
    f_load_delay = 3000;
    j = make_job(RF_OP_LOAD_KEY, 6, 1, 1, 0, 32'hC000_0004);
    k = make_job(RF_OP_ZEROIZE, 0, 1, 1, 2, 32'hC000_0005);
    starts = f_starts;
    fork
      send(j);
      begin
        wait (f_starts != starts);
        repeat (50) @(posedge clk);
        send(k);
      end
    join
    expect_done(j, RF_ST_ABORTED, 0);
    expect_done(k, RF_ST_OK, 0);
    if (!(order[j.desc.tag] < order[k.desc.tag])) fail("ZEROIZE completed before the LOAD_KEY");
    if (!region_is_zero(3)) fail("region 3 not wiped after ZEROIZE during LOAD_KEY");
    if (u_seq.state[3] != RF_REG_EMPTY) fail("region 3 not empty");

    // abort of a LOAD_KEY in flight wipes what it expanded
    j = make_job(RF_OP_LOAD_KEY, 6, 1, 0, 1, 32'hC000_0006);
    starts = f_starts;
    fork
      send(j);
      begin
        wait (f_starts != starts);
        repeat (200) @(posedge clk);
        @(negedge clk);
        abort_valid = 1'b1;
        abort_queue = j.queue_id;
        abort_index = j.index;
        @(negedge clk);
        abort_valid = 1'b0;
      end
    join
    expect_done(j, RF_ST_ABORTED, 0);
    repeat (5) @(posedge clk);
    if (!region_is_zero(2) || u_seq.state[2] != RF_REG_EMPTY) fail("aborted LOAD_KEY left its region");

    // a key that fails its checks leaves the region empty and wiped
    f_load_delay = 100;
    f_load_status = RF_ST_INVALID;
    j = make_job(RF_OP_LOAD_KEY, 3, 1, 0, 1, 32'hC000_0007);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    if (!region_is_zero(2) || u_seq.state[2] != RF_REG_EMPTY) fail("failed LOAD_KEY left its region");
    f_load_status = RF_ST_OK;

    // a smaller key in a slot that holds a MAX_LOGN key removes that key
    j = make_job(RF_OP_LOAD_KEY, MAX_LOGN, 1, 0, 0, 32'hC000_0008);
    send(j);
    expect_done(j, RF_ST_OK, 0);
    j = make_job(RF_OP_LOAD_KEY, 4, 1, 1, 0, 32'hC000_0009);
    send(j);
    expect_done(j, RF_ST_OK, 0);
    if (u_seq.state[2] != RF_REG_EMPTY || !region_is_zero(2)) fail("MAX_LOGN partner not removed");
    if (u_seq.state[3] != RF_REG_VALID || u_seq.key_logn[3] != 4'd4) fail("new key state");
    $display("ZEROIZE, abort and failed LOAD_KEY done");

    // ZEROIZE and abort while LOAD_KEY still wipes its region first
    f_load_delay = 100;
    starts = f_starts;
    j = make_job(RF_OP_LOAD_KEY, 4, 0, 0, 0, 32'hC100_0001);
    k = make_job(RF_OP_ZEROIZE, 0, 0, 0, 2, 32'hC100_0002);
    fork
      send(j);
      begin
        repeat (30) @(posedge clk);
        send(k);
      end
    join
    expect_done(j, RF_ST_ABORTED, 0);
    expect_done(k, RF_ST_OK, 0);
    if (!(order[j.desc.tag] < order[k.desc.tag])) fail("ZEROIZE completed before the LOAD_KEY it cut");
    if (f_starts != starts) fail("a LOAD_KEY cut during its first wipe reached the F flow");
    if (u_seq.state[0] != RF_REG_EMPTY || !region_is_zero(0)) fail("region 0 after the cut LOAD_KEY");
    j = make_job(RF_OP_LOAD_KEY, 4, 0, 0, 1, 32'hC100_0003);
    fork
      send(j);
      begin
        repeat (40) @(posedge clk);
        @(negedge clk);
        abort_valid = 1'b1;
        abort_queue = j.queue_id;
        abort_index = j.index;
        @(negedge clk);
        abort_valid = 1'b0;
      end
    join
    expect_done(j, RF_ST_ABORTED, 0);
    if (f_starts != starts) fail("a LOAD_KEY aborted during its first wipe reached the F flow");
    if (u_seq.state[0] != RF_REG_EMPTY) fail("region 0 after the aborted LOAD_KEY");

    // a LOAD_KEY offered with a ZEROIZE of its region is refused, and the region stays held
    // until the ZEROIZE's entry leaves the context
    k = make_job(RF_OP_ZEROIZE, 0, 0, 0, 2, 32'hC100_0004);
    j = make_job(RF_OP_LOAD_KEY, 5, 0, 0, 0, 32'hC100_0005);
    @(negedge clk);
    job[2] = k;
    job[0] = j;
    job_valid[2] = 1'b1;
    job_valid[0] = 1'b1;
    do @(posedge clk); while (!job_ready[2]);
    if (job_ready[0]) fail("LOAD_KEY taken in the cycle a ZEROIZE of its region was taken");
    @(negedge clk);
    job_valid[2] = 1'b0;
    job_valid[0] = 1'b0;
    @(posedge clk);
    if (zeroize_hold != 4'b0001) fail($sformatf("ZEROIZE of region 0 holds %b", zeroize_hold));
    while (zeroize_hold[0]) @(posedge clk);
    if (!(done_valid && done.tag == k.desc.tag) && !order.exists(k.desc.tag))
      fail("ZEROIZE hold ended before its entry was formed");
    send(j);
    expect_done(k, RF_ST_OK, 0);
    expect_done(j, RF_ST_OK, 0);
    if (!(order[k.desc.tag] < order[j.desc.tag])) fail("LOAD_KEY completed ahead of the ZEROIZE that held it");
    if (f_starts != starts + 1) fail("LOAD_KEY behind a ZEROIZE did not run");
    if (u_seq.state[0] != RF_REG_VALID || u_seq.key_logn[0] != 4'd5) fail("region 0 after LOAD_KEY");
    if (peek(0, 1) != pattern(j.desc.tag, 1)) fail("LOAD_KEY behind a ZEROIZE lost its rows");
    $display("ZEROIZE and abort during the first wipe done");

    // VERIFY: operands, hashing order, statuses
    run_verify(2, 0, -1, -1, 1'b1, RF_ST_OK, 32'hD000_0001, 1);
    run_verify(4, 45, -1, -1, 1'b1, RF_ST_OK, 32'hD000_0002, 2);
    run_verify(MAX_LOGN, 133, -1, -1, 1'b1, RF_ST_OK, 32'hD000_0003, 1);
    run_verify(5, 17, -1, -1, 1'b0, RF_ST_VERIFY_FAIL, 32'hD000_0004, 1);
    run_verify(5, 17, 7, -1, 1'b1, RF_ST_VERIFY_FAIL, 32'hD000_0005, 1);
    run_verify(5, 17, -1, 0, 1'b1, RF_ST_VERIFY_FAIL, 32'hD000_0006, 1);
    run_verify(5, 17, -1, 31, 1'b1, RF_ST_VERIFY_FAIL, 32'hD000_0007, 1);
    err_lo = 64'h20000 + 64'h5000 + 64'd60;
    err_hi = err_lo;
    run_verify(5, 17, -1, -1, 1'b1, RF_ST_DMA_ERROR, 32'hD000_0008, 1);
    err_lo = '1;
    err_hi = '0;
    $display("VERIFY statuses done");

    // VERIFY abort in mid-message stops the read and clears every quarter
    j = make_job(RF_OP_VERIFY, 6, 0, 0, 2, 32'hD000_0009);
    j.desc.key_addr = 64'h40000;
    j.desc.sig_addr = 64'h50000;
    j.desc.msg_addr = 64'h60000;
    j.desc.msg_len = 32'd30000;
    ntt_ops.delete();
    beats_after_cancel = 0;
    fork
      send(j);
      begin
        wait (u_seq.u_vctx.u_verify.k_step == 3'd2 && spg_absorb_valid && spg_absorb_ready);
        repeat (40) @(negedge clk);
        abort_valid = 1'b1;
        abort_queue = j.queue_id;
        abort_index = j.index;
        @(negedge clk);
        abort_valid = 1'b0;
      end
    join
    begin
      automatic int dma_at_abort = dma_cmd_count;
      automatic int abort_time = cycle;
      expect_done(j, RF_ST_ABORTED, 0);
      if (cycle - abort_time > 100) fail($sformatf("aborted VERIFY took %0d cycles", cycle - abort_time));
      if (dma_cmd_count != dma_at_abort) fail("aborted VERIFY issued a DMA command");
    end
    if (ntt_ops.size() < 4) fail("aborted VERIFY did not clear its partition");
    for (int i = 0; i < 4; i++) begin
      if (ntt_ops[ntt_ops.size() - 4 + i] != RF_NTT_CLEAR) fail("aborted VERIFY did not clear every quarter");
    end
    if (ntt_ops.size() > 9) fail("aborted VERIFY ran on past the abort");

    // VERIFY alongside an F job and a ZEROIZE, completions in any order
    f_sign_delay = 2000;
    j = make_job(RF_OP_SIGN, 0, 1, 1, 0, 32'hE000_0001);
    k = make_job(RF_OP_ZEROIZE, 0, 0, 0, 2, 32'hE000_0002);
    key_tag[3] = 32'hC000_0009;
    fork
      send(j);
      send(k);
      run_verify(3, 20, -1, -1, 1'b1, RF_ST_OK, 32'hE000_0003, 1);
    join
    expect_done(j, RF_ST_OK, 1);
    expect_done(k, RF_ST_OK, 0);
    f_sign_delay = 200;

    // constant store write empties every key
    @(negedge clk);
    wipe_regions = 1'b1;
    @(negedge clk);
    wipe_regions = 1'b0;
    @(posedge clk);
    if (wipe_done) fail("WIPE_DONE stayed set after a constant write");
    wait (wipe_done);
    for (int r = 0; r < REGIONS; r++) begin
      if (!region_is_zero(r) || u_seq.state[r] != RF_REG_EMPTY)
        fail($sformatf("region %0d kept after constant write", r));
    end
    j = make_job(RF_OP_SIGN, 0, 1, 1, 0, 32'hE000_0004);
    send(j);
    expect_done(j, RF_ST_INVALID, 0);
    $display("constant write wipe done");

    // reset in mid-traffic, then a job presented in the first cycle after reset
    f_load_delay = 5000;
    j = make_job(RF_OP_LOAD_KEY, 5, 0, 0, 0, 32'hF000_0001);
    k = make_job(RF_OP_VERIFY, 7, 0, 0, 1, 32'hF000_0002);
    k.desc.msg_len = 32'd500;
    fork
      send(j);
      send(k);
    join
    repeat (300) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    fault = 1'b0;
    dma_cmds.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    job[2] = make_job(RF_OP_ZEROIZE, 0, 0, 0, 2, 32'hF000_0003);
    job_valid[2] = 1'b1;
    @(posedge clk);
    if (job_ready != '0) fail("job taken in the first cycle after reset");
    if (u_seq.state[0] != RF_REG_EMPTY || int'(u_seq.f_state) != 0) fail("state after reset");
    dones.delete();
    do @(posedge clk); while (!job_ready[2]);
    @(negedge clk);
    job_valid[2] = 1'b0;
    expect_done(job[2], RF_ST_OK, 0);
    for (int r = 0; r < REGIONS; r++) begin
      if (!region_is_zero(r)) fail($sformatf("region %0d not wiped after reset", r));
    end
    f_load_delay = 100;
    j = make_job(RF_OP_LOAD_KEY, 5, 0, 0, 0, 32'hF000_0004);
    send(j);
    expect_done(j, RF_ST_OK, 0);
    run_verify(4, 33, -1, -1, 1'b1, RF_ST_OK, 32'hF000_0005, 1);
    $display("reset in mid-traffic done");

    // bus fault during a VERIFY: no completion, partition and sponge wiped
    j = make_job(RF_OP_VERIFY, 6, 0, 0, 2, 32'hE000_0010);
    j.desc.key_addr = 64'h40000;
    j.desc.sig_addr = 64'h50000;
    j.desc.msg_addr = 64'h60000;
    j.desc.msg_len = 32'd30000;
    ntt_ops.delete();
    fork
      send(j);
      begin
        wait (u_seq.u_vctx.u_verify.k_step == 3'd2);
        repeat (30) @(negedge clk);
        fault = 1'b1;
      end
    join
    begin
      automatic int flushes_before = flushes;
      repeat (2000) @(posedge clk);
      if (dones.size() != 0) fail("a VERIFY completed after the bus fault");
      if (int'(u_seq.u_vctx.u_verify.run) != 5) fail("V context not halted after the bus fault");
      if (ntt_ops.size() < 4) fail("bus fault did not clear the V partition");
      for (int i = 0; i < 4; i++) begin
        if (ntt_ops[ntt_ops.size() - 4 + i] != RF_NTT_CLEAR) fail("bus fault did not clear every quarter");
      end
      if (flushes == flushes_before) fail("bus fault did not flush sponge 1");
      if (!idle) fail("IDLE clear after the fault wipes of both contexts");
    end
    @(negedge clk);
    rst_n = 1'b0;
    fault = 1'b0;
    dma_cmds.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait (wipe_done);
    run_verify(4, 33, -1, -1, 1'b1, RF_ST_OK, 32'hE000_0011, 1);
    $display("bus fault wipe done");
    if (f_boot_wipes != 3) fail($sformatf("%0d F wipes after 3 resets", f_boot_wipes));


    // a ZEROIZE claimed as a LOAD_KEY's first wipe ends cuts the job before it starts. It is sent
    // 0 to 7 cycles after the last wipe row, so one claim lands in the cycle the wipe ends.
    f_load_delay = 100;
    for (int delay = 0; delay < 8; delay++) begin
      automatic int cuts_before = cuts_before_start;
      starts = f_starts;
      j = make_job(RF_OP_LOAD_KEY, 4, 0, 0, 0, 32'hC200_0000 + 32'(2 * delay));
      k = make_job(RF_OP_ZEROIZE, 0, 0, 0, 2, 32'hC200_0001 + 32'(2 * delay));
      fork
        send(j);
        begin
          wait (int'(u_seq.f_state) == 2 && region_wipe_busy[0] &&
                32'(u_regions.g_region[0].wipe_row) == ROWS - 1);
          repeat (delay) @(posedge clk);
          send(k);
        end
      join
      expect_done(j, RF_ST_ABORTED, 0);
      expect_done(k, RF_ST_OK, 0);
      if (!(order[j.desc.tag] < order[k.desc.tag])) fail("ZEROIZE completed before the LOAD_KEY it cut");
      if (cuts_before_start != cuts_before && f_starts != starts)
        fail("a LOAD_KEY cut before its start reached the F flow");
      if (u_seq.state[0] != RF_REG_EMPTY || !region_is_zero(0)) fail("region 0 after the cut LOAD_KEY");
    end
    if (cuts_before_start == 0) fail("no ZEROIZE cut a LOAD_KEY between its first wipe and its start");
    $display("LOAD_KEY cut before its start done");

    // a slave error on the beat taken while an aborted VERIFY drains. The sponge holds the first
    // error beat of the message until the abort has moved the flow to its drain.
    for (int first = 0; first < 3; first++) begin
      j = make_job(RF_OP_VERIFY, 6, 0, 0, 2, 32'hD100_0000 + 32'(first));
      j.desc.key_addr = 64'h40000;
      j.desc.sig_addr = 64'h50000;
      j.desc.msg_addr = 64'h60000;
      j.desc.msg_len = 32'd30000;
      err_lo = 64'h60000 + 64'(800 * first);
      err_hi = 64'h60000 + 64'd30000;
      ntt_ops.delete();
      fork
        send(j);
        begin
          wait (dma_beat_valid && dma_beat.err);
          spg_stall = 1'b1;
          @(negedge clk);
          abort_valid = 1'b1;
          abort_queue = j.queue_id;
          abort_index = j.index;
          @(negedge clk);
          abort_valid = 1'b0;
          wait (int'(u_seq.u_vctx.u_verify.run) != 1);
          @(negedge clk);
          spg_stall = 1'b0;
        end
      join
      expect_done(j, RF_ST_ABORTED, 0);
      if (ntt_ops.size() < 4) fail("aborted VERIFY did not clear its partition");
      for (int i = 0; i < 4; i++) begin
        if (ntt_ops[ntt_ops.size() - 4 + i] != RF_NTT_CLEAR) fail("aborted VERIFY did not clear every quarter");
      end
    end
    err_lo = '1;
    err_hi = '0;
    if (drain_errors == 0) fail("no error beat reached an aborted VERIFY while it drained");
    $display("VERIFY drain with slave errors done: %0d error beats in the drain", drain_errors);
    run_verify(4, 33, -1, -1, 1'b1, RF_ST_OK, 32'hD100_0010, 1);

    // a bus fault while a LOAD_KEY wipes its region first. rf_fctx stays busy from the fault on,
    // as rf_fctx_job wipes and halts, so the job never starts and never completes.
    starts = f_starts;
    j = make_job(RF_OP_LOAD_KEY, 4, 0, 0, 0, 32'hC300_0001);
    fork
      send(j);
      begin
        wait (int'(u_seq.f_state) == 2);
        repeat (10) @(negedge clk);
        fault = 1'b1;
        f_run_busy = 1'b1;
      end
    join
    repeat (ROWS + 2000) @(posedge clk);
    if (dones.size() != 0) fail("a LOAD_KEY completed after the bus fault");
    if (f_starts != starts) fail("a LOAD_KEY started after the bus fault");
    if (!idle) fail("IDLE clear after the fault wipes of both contexts");
    $display("bus fault in the first wipe of a LOAD_KEY: F context held in state %0d", int'(u_seq.f_state));
    @(negedge clk);
    rst_n = 1'b0;
    fault = 1'b0;
    f_run_busy = 1'b0;
    dma_cmds.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait (wipe_done);
    j = make_job(RF_OP_LOAD_KEY, 4, 0, 0, 0, 32'hC300_0002);
    send(j);
    expect_done(j, RF_ST_OK, 0);

    // VERIFY and LOAD_KEY entries that wait while the completion register holds a ZEROIZE entry
    done_hold = 1'b1;
    k = make_job(RF_OP_ZEROIZE, 0, 1, 0, 2, 32'hC400_0001);
    send(k);
    wait (done_valid && done.tag == k.desc.tag);
    j = make_job(RF_OP_LOAD_KEY, 4, 0, 0, 0, 32'hC400_0004);
    fork
      run_verify(2, 5, -1, -1, 1'b1, RF_ST_OK, 32'hC400_0002, 1);
      begin
        send(j);
        wait (int'(u_seq.u_vctx.v_state) == 3 && int'(u_seq.f_state) == 6);
        repeat (20) @(posedge clk);
        @(negedge clk);
        done_hold = 1'b0;
        expect_done(j, RF_ST_OK, 0);
      end
    join
    expect_done(k, RF_ST_OK, 0);
    if (!(order[k.desc.tag] < order[32'hC400_0002]) || !(order[k.desc.tag] < order[j.desc.tag]))
      fail("an entry overtook the ZEROIZE entry held ahead of it");
    if (verify_waits == 0 || f_waits == 0) fail("no VERIFY or no LOAD_KEY entry waited for the completion register");

    // constant writes, one of them in the cycle a background wipe of an earlier one starts
    for (int delay = 0; delay < 3; delay++) begin
      @(negedge clk);
      wipe_regions = 1'b1;
      @(negedge clk);
      wipe_regions = 1'b0;
      repeat (20) @(negedge clk);
      wipe_regions = 1'b1;
      @(negedge clk);
      wipe_regions = 1'b0;
      wait (region_wipe_done[0]);
      @(negedge clk);
      repeat (delay) @(negedge clk);
      wipe_regions = 1'b1;
      @(negedge clk);
      wipe_regions = 1'b0;
      wait (wipe_done);
      for (int r = 0; r < REGIONS; r++) begin
        if (!region_is_zero(r) || u_seq.state[r] != RF_REG_EMPTY)
          fail($sformatf("region %0d kept after constant writes", r));
      end
    end
    if (wipe_restarts == 0) fail("no constant write came in the cycle a background wipe started");
    j = make_job(RF_OP_LOAD_KEY, 4, 0, 0, 0, 32'hC400_0003);
    send(j);
    expect_done(j, RF_ST_OK, 0);
    $display("completion wait and constant writes during background wipes done");

    // slot 3 lies outside the build and names no region, so a ZEROIZE of slot 1 does not
    // refuse it
    k = make_job(RF_OP_ZEROIZE, 0, 1, 0, 2, 32'hC500_0001);
    j = make_job(RF_OP_LOAD_KEY, 5, 3, 0, 0, 32'hC500_0002);
    @(negedge clk);
    job[2] = k;
    job[0] = j;
    do @(posedge clk); while (!(job_ready[0] && job_ready[2]));
    @(negedge clk);
    job_valid[2] = 1'b1;
    job_valid[0] = 1'b1;
    @(posedge clk);
    taken = job_ready[0];
    if (!job_ready[2]) fail("ZEROIZE of slot 1 not taken");
    if (!taken) fail("LOAD_KEY of slot 3 refused beside a ZEROIZE of slot 1");
    @(negedge clk);
    job_valid[2] = 1'b0;
    job_valid[0] = 1'b0;
    if (!taken) send(j);
    expect_done(j, RF_ST_INVALID, 0);
    expect_done(k, RF_ST_OK, 0);
    $display("LOAD_KEY of a slot outside the build beside a ZEROIZE done");

    repeat (20) @(posedge clk);
    if (dones.size() != 0) fail($sformatf("%0d unexpected completions", dones.size()));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // the whole test runs for about 35,000 cycles
  initial begin
    repeat (2_000_000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "time-out");
  end

endmodule
