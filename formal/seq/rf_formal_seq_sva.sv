module rf_formal_seq_sva #(
  parameter int unsigned REGIONS = 2
) (
  input logic clk,
  input logic rst_n,
  input rf_pkg::rf_region_owner_e [REGIONS-1:0] region_owner,
  input rf_pkg::rf_region_state_e state[REGIONS],
  input logic [REGIONS-1:0] f_own,
  input logic [REGIONS-1:0] z_mask,
  input logic [REGIONS-1:0] z_claim_mask
);

  import rf_pkg::*;

  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    a_f_owner_holds: assert property (@(posedge clk) disable iff (!rst_n)
      region_owner[r] == RF_OWN_F |-> f_own[r] && !z_mask[r] &&
        (state[r] == RF_REG_IN_USE || state[r] == RF_REG_EXPANDING));
    a_zeroize_excludes_f: assert property (@(posedge clk) disable iff (!rst_n)
      z_mask[r] |-> region_owner[r] != RF_OWN_F);
    a_zeroizing_wiped: assert property (@(posedge clk) disable iff (!rst_n)
      state[r] == RF_REG_ZEROIZING |-> region_owner[r] == RF_OWN_WIPE);
    a_zeroize_takes_f: assert property (@(posedge clk) disable iff (!rst_n)
      z_claim_mask[r] && f_own[r] |=> region_owner[r] == RF_OWN_WIPE && !f_own[r]);
  end

endmodule
