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
  .z_mask(z_mask),
  .z_claim_mask(z_claim_mask)
);
