// register sets of the arithmetic units, each zero once cleared
`define RF_PROBE_ADD(u) \
    ({u.s1_sign, u.s1_eop, u.s1_exp, u.s1_diff, u.s1_big_sig, u.s1_small_sig, u.s1_nan, u.s1_inf, \
    u.s1_inf_sign, u.s2_sign, u.s2_exp, u.s2_sum, u.s2_nan, u.s2_inf, u.s2_inf_sign, u.s3_sign, \
    u.s3_norm, u.s3_exp, u.s3_nan, u.s3_inf, u.s3_inf_sign, u.y} == '0)
`define RF_PROBE_MUL(u) \
    ({u.s1_sign, u.s1_a_sig, u.s1_b_sig, u.s1_exp, u.s1_nan, u.s1_inf, u.s1_zero, u.s2_sign, \
    u.s2_exp, u.s2_nan, u.s2_inf, u.s2_zero, u.s3_sum, u.s3_carry, u.s3_sign, u.s3_exp, u.s3_nan, \
    u.s3_inf, u.s3_zero, u.s4_product, u.s4_sign, u.s4_exp, u.s4_nan, u.s4_inf, u.s4_zero, u.y} == \
    '0)
`define RF_PROBE_DIVSQRT(u) \
    ({u.in_a, u.in_b, u.special_nan, u.special_inf, u.special_zero, u.quotient, u.remainder, \
    u.divisor, u.divisor3, u.root_rem, u.root, u.root3, u.root3_inc, u.sign, u.exp, u.radicand, \
    u.result} == '0)
`define RF_PROBE_CVT(u) \
    ({u.s1_op, u.s1_sign, u.s1_guard, u.s1_sticky, u.s1_saturate, u.s1_nan, u.s1_value, u.s2_op, \
    u.s2_sign, u.s2_zeros, u.s2_saturate, u.s2_nan, u.s2_value, u.y} == '0)

`define RF_PROBE_MODMUL(u) \
    ({u.full, u.full_late, u.quotient, u.product, u.result} == '0)
`define RF_PROBE_LANE(u) \
    ({u.keep_q[0], u.keep_q[1], u.keep_q[2], u.keep_q[3], u.mul_a_q, u.mul_b_q, u.out0, u.out1, \
    u.square} == '0 && `RF_PROBE_MODMUL(u.u_mul))

module rf_wipe_probe #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT
) (
    input logic clk
);

  import rf_pkg::*;

  localparam int unsigned P = CFG.fp_pipes;
  localparam int unsigned WORK_ROWS = rf_work_bank_rows(CFG);
  localparam int unsigned NTT_ROWS = rf_ntt_part_coefs(CFG) / 4;
  localparam int unsigned FRAMES = rf_stack_frames(CFG);
  localparam int unsigned CANDIDATE_ROWS = 1 << CFG.max_logn;
  localparam int unsigned SOLVER_BANKS = rf_ntru_pkg::BANKS;
  localparam int unsigned SOLVER_BANK_ROWS = (2 << CFG.max_logn) / SOLVER_BANKS;

  // the flags follow the stores while sample is set, one cycle behind
  bit sample = 1'b0;

  logic work_memory_zero = 1'b0;
  logic ntt_f_zero = 1'b0;
  logic ntt_v_zero = 1'b0;
  logic sponge0_zero = 1'b0;
  logic sponge1_zero = 1'b0;
  logic sponge2_zero = 1'b0;
  logic tree_stack_zero = 1'b0;
  logic leaf_registers_zero = 1'b0;
  logic tape_buffer_zero = 1'b0;
  logic sampler_registers_zero = 1'b0;
  logic fp_pipes_zero;
  logic fft_registers_zero;
  logic norm_zero = 1'b0;
  logic sampler_lanes_zero;
  logic flow_registers_zero;
  logic dma_read_buffer_zero = 1'b0;
  logic candidate_store_zero = 1'b0;
  logic solver_memory_zero;
  logic all_zero;

  assign all_zero = work_memory_zero && ntt_f_zero && ntt_v_zero && sponge0_zero &&
    sponge1_zero && sponge2_zero && tree_stack_zero && leaf_registers_zero && tape_buffer_zero &&
    sampler_registers_zero && fp_pipes_zero && fft_registers_zero && norm_zero &&
    sampler_lanes_zero && flow_registers_zero && dma_read_buffer_zero;

  // work memory, four banks per FP pipe
  logic [3:0][P-1:0] work_bank_zero;

  for (genvar b = 0; b < 4; b++) begin : g_work_bank
    for (genvar p = 0; p < P; p++) begin : g_work_lane
      always @(posedge clk) begin
        if (sample) begin
          automatic logic zero = 1'b1;
          for (int r = 0; r < WORK_ROWS; r++) begin
            if (u_fctx.u_fft.u_mem.g_bank[b].g_lane[p].g_ram.u_ram.g_flops.array[r] != '0)
              zero = 1'b0;
          end
          work_bank_zero[b][p] <= zero;
        end
      end
    end
  end

  always @(posedge clk) if (sample) work_memory_zero <= &work_bank_zero;

  // NTT partitions, four banks each
  logic [1:0][3:0] ntt_bank_zero;

  for (genvar c = 0; c < 2; c++) begin : g_ntt_part
    for (genvar k = 0; k < 4; k++) begin : g_ntt_bank
      always @(posedge clk) begin
        if (sample) begin
          automatic logic zero = 1'b1;
          for (int r = 0; r < NTT_ROWS; r++) begin
            if (u_ntt.g_ctx[c].u_mem.g_bank[k].u_bank.g_flops.array[r] != '0) zero = 1'b0;
          end
          ntt_bank_zero[c][k] <= zero;
        end
      end
    end
  end

  // bank input and read registers, the F port and the shared core, whose registers drain once
  // it is idle
  logic [1:0] ntt_read_zero;
  logic ntt_port_zero = 1'b0;
  logic ntt_core_zero = 1'b0;

  for (genvar c = 0; c < 2; c++) begin : g_ntt_read
    always @(posedge clk) begin
      if (sample) begin
        automatic logic zero = 1'b1;
        for (int k = 0; k < 4; k++) begin
          if (u_ntt.g_ctx[c].u_mem.bank_rdata[k] != '0) zero = 1'b0;
          if (u_ntt.g_ctx[c].u_mem.bank_wdata_q[k] != '0) zero = 1'b0;
        end
        ntt_read_zero[c] <= zero;
      end
    end
  end

  always @(posedge clk) begin
    if (sample) begin
      ntt_port_zero <= u_ntt.g_ctx[0].u_port.magnitude_q == '0 &&
        u_ntt.g_ctx[0].u_port.load_negative == '0 && u_ntt.g_ctx[0].u_port.norm_value == '0 &&
        `RF_PROBE_MODMUL(u_ntt.g_ctx[0].u_port.u_reduce) && u_ntt.done[0] == '0;
    end
  end

  always @(posedge clk) begin
    if (sample) begin
      automatic logic zero;
      zero = u_ntt.u_core.read_q == '0 && u_ntt.u_core.held == '0 && u_ntt.u_core.acc[0] == '0 &&
        u_ntt.u_core.norm[0] == '0 && u_ntt.u_core.chain[0] == '0 && u_ntt.u_core.power[0] == '0;
      if (!`RF_PROBE_LANE(u_ntt.u_core.g_lane[0].u_lane)) zero = 1'b0;
      if (!`RF_PROBE_LANE(u_ntt.u_core.g_lane[1].u_lane)) zero = 1'b0;
      ntt_core_zero <= zero;
    end
  end

  always @(posedge clk) begin
    if (sample) begin
      ntt_f_zero <= &ntt_bank_zero[0] && ntt_read_zero[0] && ntt_port_zero && ntt_core_zero;
      ntt_v_zero <= &ntt_bank_zero[1];
    end
  end

  // sponge states, byte queues, output fifos and hash-to-point reduction stages
  logic [2:0] sponge_outputs_zero;

  for (genvar g = 0; g < 3; g++) begin : g_sponge_out
    always_comb begin
      sponge_outputs_zero[g] = 1'b1;
      foreach (u_keccak.g_sponge[g].u_sponge.u_out_fifo.store[i]) begin
        if (u_keccak.g_sponge[g].u_sponge.u_out_fifo.store[i] != '0) sponge_outputs_zero[g] = 1'b0;
      end
      foreach (u_keccak.g_sponge[g].u_sponge.u_coef_fifo.store[i]) begin
        if (u_keccak.g_sponge[g].u_sponge.u_coef_fifo.store[i] != '0) sponge_outputs_zero[g] = 1'b0;
      end
      foreach (u_keccak.g_sponge[g].u_sponge.u_reduce.residue[i]) begin
        if (i > 0 && u_keccak.g_sponge[g].u_sponge.u_reduce.residue[i] != '0) begin
          sponge_outputs_zero[g] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (sample) begin
      sponge0_zero <= u_keccak.g_sponge[0].u_sponge.state == '0 &&
        u_keccak.g_sponge[0].u_sponge.queue == '0 && sponge_outputs_zero[0];
      sponge1_zero <= u_keccak.g_sponge[1].u_sponge.state == '0 &&
        u_keccak.g_sponge[1].u_sponge.queue == '0 && sponge_outputs_zero[1];
      sponge2_zero <= u_keccak.g_sponge[2].u_sponge.state == '0 &&
        u_keccak.g_sponge[2].u_sponge.queue == '0 && sponge_outputs_zero[2];
    end
  end

  // ffSampling stack and leaf engine registers
  always @(posedge clk) begin
    if (sample) begin
      automatic logic zero = 1'b1;
      for (int f = 0; f < FRAMES; f++) begin
        if (u_fctx.u_tree.u_stack.g_flops.array[f] != '0) zero = 1'b0;
      end
      tree_stack_zero <= zero;
    end
  end

  always @(posedge clk) begin
    if (sample) begin
      automatic logic zero;
      zero = u_fctx.u_tree.u_leaf.sum_q == '0 && u_fctx.u_tree.u_leaf.diff_q == '0 &&
        u_fctx.u_tree.u_leaf.w23_q == '0 && u_fctx.u_tree.u_leaf.w01_q == '0 &&
        u_fctx.u_tree.u_leaf.y23_q == '0 && u_fctx.u_tree.u_leaf.y01_q == '0 &&
        u_fctx.u_tree.u_leaf.x01_q == '0;
      foreach (u_fctx.u_tree.u_leaf.operand_q[i]) begin
        if (u_fctx.u_tree.u_leaf.operand_q[i] != '0) zero = 1'b0;
      end
      foreach (u_fctx.u_tree.u_leaf.tb_q[i]) begin
        if (u_fctx.u_tree.u_leaf.tb_q[i] != '0) zero = 1'b0;
      end
      foreach (u_fctx.u_tree.u_leaf.z_q[i]) begin
        if (u_fctx.u_tree.u_leaf.z_q[i] != '0) zero = 1'b0;
      end
      leaf_registers_zero <= zero;
    end
  end

  // tape records in the sampler buffer and in the sponge 0 output stage
  always @(posedge clk) begin
    if (sample) begin
      automatic logic zero = 1'b1;
      foreach (u_fctx.u_sampz.u_buffer.g_flops.array[i]) begin
        if (u_fctx.u_sampz.u_buffer.g_flops.array[i] != '0) zero = 1'b0;
      end
      foreach (u_keccak.g_sponge[0].u_sponge.g_tape.u_tape_fifo.store[i]) begin
        if (u_keccak.g_sponge[0].u_sponge.g_tape.u_tape_fifo.store[i] != '0) zero = 1'b0;
      end
      tape_buffer_zero <= zero;
    end
  end

  // centers, leaf value and accepted offsets of the pair in the sampler
  always @(posedge clk) begin
    if (sample) begin
      sampler_registers_zero <= u_fctx.u_sampz.calls[0] == '0 && u_fctx.u_sampz.calls[1] == '0 &&
        u_fctx.u_sampz.isigma == '0 && u_fctx.u_sampz.offset[0] == '0 &&
        u_fctx.u_sampz.offset[1] == '0;
    end
  end

  // FP pipes and the divider
  logic [P-1:0] pipe_zero;

  for (genvar p = 0; p < P; p++) begin : g_pipe
    logic [11:0] unit_zero;
    logic rest_zero = 1'b0;

    always @(posedge clk) begin
      if (sample) begin
        automatic logic zero = 1'b1;
        foreach (u_fctx.u_fpu.g_pipe[p].u_pipe.u_pre_pass.stages[k]) begin
          if (u_fctx.u_fpu.g_pipe[p].u_pipe.u_pre_pass.stages[k] != '0) zero = 1'b0;
        end
        foreach (u_fctx.u_fpu.g_pipe[p].u_pipe.u_mul_pass.stages[k]) begin
          if (u_fctx.u_fpu.g_pipe[p].u_pipe.u_mul_pass.stages[k] != '0) zero = 1'b0;
        end
        foreach (u_fctx.u_fpu.g_pipe[p].u_pipe.u_combine_pass.stages[k]) begin
          if (u_fctx.u_fpu.g_pipe[p].u_pipe.u_combine_pass.stages[k] != '0) zero = 1'b0;
        end
        foreach (u_fctx.u_fpu.g_pipe[p].u_pipe.u_post_pass.stages[k]) begin
          if (u_fctx.u_fpu.g_pipe[p].u_pipe.u_post_pass.stages[k] != '0) zero = 1'b0;
        end
        if (!`RF_PROBE_ADD(u_fctx.u_fpu.g_pipe[p].u_pipe.u_combine_re)) zero = 1'b0;
        if (!`RF_PROBE_ADD(u_fctx.u_fpu.g_pipe[p].u_pipe.u_combine_im)) zero = 1'b0;
        rest_zero <= zero;
      end
    end

    assign pipe_zero[p] = rest_zero && &unit_zero;

    for (genvar i = 0; i < 4; i++) begin : g_unit
      always @(posedge clk) begin
        if (sample) begin
          automatic logic zero;
          zero = `RF_PROBE_MUL(u_fctx.u_fpu.g_pipe[p].u_pipe.g_mul[i].u_mul);
          foreach (u_fctx.u_fpu.g_pipe[p].u_pipe.g_mul[i].u_mul.s2_pp[a, b]) begin
            if (u_fctx.u_fpu.g_pipe[p].u_pipe.g_mul[i].u_mul.s2_pp[a][b] != '0) zero = 1'b0;
          end
          unit_zero[i] <= `RF_PROBE_ADD(u_fctx.u_fpu.g_pipe[p].u_pipe.g_pre[i].u_add);
          unit_zero[4+i] <= zero;
          unit_zero[8+i] <= `RF_PROBE_ADD(u_fctx.u_fpu.g_pipe[p].u_pipe.g_post[i].u_add);
        end
      end
    end
  end

  logic divider_zero = 1'b0;

  always @(posedge clk) begin
    if (sample) begin
      divider_zero <= `RF_PROBE_DIVSQRT(u_fctx.u_fpu.u_div.u_divsqrt) &&
        `RF_PROBE_CVT(u_fctx.u_fpu.u_div.u_cvt);
    end
  end

  assign fp_pipes_zero = &pipe_zero && divider_zero;

  // rf_fft row buffers, write-back and leaf response registers
  logic [3:0] operand_zero;
  logic fft_rest_zero = 1'b0;

  assign fft_registers_zero = fft_rest_zero && &operand_zero;

  always @(posedge clk) begin
    if (sample) begin
      automatic logic zero;
      zero = u_fctx.u_fft.u_feed.build == '0 && u_fctx.u_fft.u_feed.hold_req == '0 &&
        u_fctx.u_fft.u_wb.wb_y0 == '0 && u_fctx.u_fft.u_wb.wb_y1 == '0 &&
        u_fctx.u_fft.u_wb.dly_data == '0 && u_fctx.u_fft.u_wb.half_data == '0 &&
        u_fctx.u_fft.u_ports.leaf_rsp_q == '0 && u_fctx.u_fft.u_feed.acc == '0 &&
        `RF_PROBE_ADD(u_fctx.u_fft.u_feed.u_sum);
      foreach (u_fctx.u_fft.u_feed.u_fill.store[i]) begin
        if (u_fctx.u_fft.u_feed.u_fill.store[i] != '0) zero = 1'b0;
      end
      foreach (u_fctx.u_fft.u_feed.u_out.store[i]) begin
        if (u_fctx.u_fft.u_feed.u_out.store[i] != '0) zero = 1'b0;
      end
      foreach (u_fctx.u_fft.u_feed.u_rows.store[i]) begin
        if (u_fctx.u_fft.u_feed.u_rows.store[i] != '0) zero = 1'b0;
      end
      foreach (u_fctx.u_fft.u_ports.u_writes.store[i]) begin
        if (u_fctx.u_fft.u_ports.u_writes.store[i] != '0) zero = 1'b0;
      end
      fft_rest_zero <= zero;
    end
  end

  for (genvar s = 0; s < 4; s++) begin : g_operand
    always @(posedge clk) begin
      if (sample) begin
        automatic logic zero = 1'b1;
        foreach (u_fctx.u_fft.u_front.g_slot[s].u_operand.store[i]) begin
          if (u_fctx.u_fft.u_front.g_slot[s].u_operand.store[i] != '0) zero = 1'b0;
        end
        operand_zero[s] <= zero;
      end
    end
  end

  // squared-norm accumulator and its pipeline
  always @(posedge clk) begin
    if (sample) begin
      norm_zero <= u_fctx.u_sign.u_norm.sum == '0 && u_fctx.u_sign.u_norm.square == '0 &&
        u_fctx.u_sign.u_norm.stage_abs == '0 && !u_fctx.u_sign.u_norm.over &&
        !u_fctx.u_sign.u_norm.s2_bad;
    end
  end

  // sampler lane arithmetic
  logic [CFG.sampler_lanes-1:0] lane_zero;

  for (genvar l = 0; l < CFG.sampler_lanes; l++) begin : g_lane
    always @(posedge clk) begin
      if (sample) begin
        automatic logic zero;
        zero = `RF_PROBE_ADD(u_fctx.u_sampz.g_lane[l].u_lane.u_fadd.u_add) &&
          `RF_PROBE_MUL(u_fctx.u_sampz.g_lane[l].u_lane.u_fmul.u_mul);
        foreach (u_fctx.u_sampz.g_lane[l].u_lane.u_fmul.u_mul.s2_pp[a, b]) begin
          if (u_fctx.u_sampz.g_lane[l].u_lane.u_fmul.u_mul.s2_pp[a][b] != '0) zero = 1'b0;
        end
        if (u_fctx.u_sampz.g_lane[l].u_lane.u_horner.loop_y != '0 ||
            u_fctx.u_sampz.g_lane[l].u_lane.u_horner.b_high != '0 ||
            u_fctx.u_sampz.g_lane[l].u_lane.u_horner.out_z != '0) begin
          zero = 1'b0;
        end
        lane_zero[l] <= zero;
      end
    end
  end

  assign sampler_lanes_zero = &lane_zero;

  // f and g of the last candidate, with the read register of the store
  always @(posedge clk) begin
    if (sample) begin
      automatic logic zero = u_fctx.u_kgen.u_sample.u_store.rdata == '0;
      for (int r = 0; r < CANDIDATE_ROWS; r++) begin
        if (u_fctx.u_kgen.u_sample.u_store.g_flops.array[r] != '0) zero = 1'b0;
      end
      candidate_store_zero <= zero;
    end
  end

  // solver memory banks with their write and read registers
  logic [SOLVER_BANKS-1:0] solver_bank_zero;

  for (genvar k = 0; k < SOLVER_BANKS; k++) begin : g_solver_bank
    always @(posedge clk) begin
      if (sample) begin
        automatic logic zero = u_fctx.u_kgen.u_ntru.u_core.u_mem.g_bank[k].wdata_q == '0 &&
          u_fctx.u_kgen.u_ntru.u_core.u_mem.bank_rdata[k] == '0;
        for (int r = 0; r < SOLVER_BANK_ROWS; r++) begin
          if (u_fctx.u_kgen.u_ntru.u_core.u_mem.g_bank[k].u_bank.g_flops.array[r] != '0) zero = 1'b0;
        end
        solver_bank_zero[k] <= zero;
      end
    end
  end

  assign solver_memory_zero = &solver_bank_zero;

  // key and seed words held by rf_keyx and rf_sign
  logic flow_words_zero = 1'b0;

  always @(posedge clk) begin
    if (sample) begin
      flow_words_zero <= u_fctx.u_keyx.pk_data == '0 && u_fctx.u_keyx.u_load.gear_data == '0 &&
        u_fctx.u_keyx.u_tree.leaf_g0 == '0 && u_fctx.u_keyx.u_tree.leaf_pair == '0 &&
        u_fctx.u_keyx.u_tree.leaf_l10 == '0 && u_fctx.u_keyx.u_tree.leaf_min == '0 &&
        u_fctx.u_sign.u_front.s_state_q == '0;
    end
  end

  // the key generation stores count among the flow registers, which the F wipe clears
  assign flow_registers_zero = flow_words_zero && candidate_store_zero && solver_memory_zero;

  // F client read buffer of rf_dma and the R skid register in front of it. Only the
  // data fields count, because an idle output register still carries the last flag.
  always @(posedge clk) begin
    if (sample) begin
      automatic logic zero;
      zero = u_dma.u_rd.g_client[RF_DMA_F].u_buffer.head.data == '0 &&
        u_dma.u_rd.g_client[RF_DMA_F].u_buffer.hold == '0 &&
        u_dma.u_rd.g_client[RF_DMA_F].u_buffer.skid_main.data == '0 &&
        u_dma.u_rd.g_client[RF_DMA_F].u_buffer.skid_spare.data == '0;
      foreach (u_dma.u_rd.g_client[RF_DMA_F].u_buffer.u_store.g_flops.array[i]) begin
        if (u_dma.u_rd.g_client[RF_DMA_F].u_buffer.u_store.g_flops.array[i] != '0) zero = 1'b0;
      end
      if (!u_dma.u_rd.u_r_skid.main_full && u_dma.u_rd.u_r_skid.main_data.data != '0) zero = 1'b0;
      dma_read_buffer_zero <= zero;
    end
  end

endmodule
