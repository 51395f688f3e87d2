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
  logic all_zero;

  assign all_zero = work_memory_zero && ntt_f_zero && ntt_v_zero && sponge0_zero &&
    sponge1_zero && sponge2_zero && tree_stack_zero && leaf_registers_zero && tape_buffer_zero &&
    sampler_registers_zero;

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

  always @(posedge clk) begin
    if (sample) begin
      ntt_f_zero <= &ntt_bank_zero[0];
      ntt_v_zero <= &ntt_bank_zero[1];
    end
  end

  // sponge states and byte queues
  always @(posedge clk) begin
    if (sample) begin
      sponge0_zero <= u_keccak.g_sponge[0].u_sponge.state == '0 &&
        u_keccak.g_sponge[0].u_sponge.queue == '0;
      sponge1_zero <= u_keccak.g_sponge[1].u_sponge.state == '0 &&
        u_keccak.g_sponge[1].u_sponge.queue == '0;
      sponge2_zero <= u_keccak.g_sponge[2].u_sponge.state == '0 &&
        u_keccak.g_sponge[2].u_sponge.queue == '0;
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

endmodule
