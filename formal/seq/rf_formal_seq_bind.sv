bind rf_key_regions rf_formal_regions_sva #(
  .REGIONS(REGIONS)
) u_formal_sva (
  .clk(clk),
  .rst_n(rst_n),
  .owner(owner),
  .wipe_start(wipe_start),
  .wipe_busy(wipe_busy),
  .f_enable(f_enable)
);

bind rf_seq rf_formal_seq_sva #(
  .REGIONS(REGIONS)
) u_formal_sva (
  .clk(clk),
  .rst_n(rst_n),
  .region_owner(region_owner),
  .state(state),
  .f_own(f_own),
  .f_key(f_key),
  .z_mask(z_mask),
  .z_claim_mask(z_claim_mask),
  .f_claim_mask(f_claim_mask),
  .pending(pending),
  .f_opcode(f_job_q.desc.opcode),
  .f_handover(f_state == F_RUN && f_done_valid),
  .f_handed_over(f_state inside {F_POSTWIPE, F_DONE, F_HALT}),
  .f_done_status(f_done.status),
  .f_cut_now(f_cut_now),
  .f_status(f_status),
  .f_take(take[CTX_F]),
  .f_pop(done_pop[CTX_F]),
  .z_pop(done_pop[CTX_Z])
);
