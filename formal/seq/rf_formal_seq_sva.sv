module rf_formal_seq_sva #(
  parameter int unsigned REGIONS = 2
) (
  input logic clk,
  input logic rst_n,
  input rf_pkg::rf_region_owner_e [REGIONS-1:0] region_owner,
  input rf_pkg::rf_region_state_e state[REGIONS],
  input logic [REGIONS-1:0] f_own,
  input logic [REGIONS-1:0] f_key,
  input logic [REGIONS-1:0] z_mask,
  input logic [REGIONS-1:0] z_claim_mask,
  input logic [REGIONS-1:0] f_claim_mask,
  input logic [REGIONS-1:0] pending,
  input rf_pkg::rf_opcode_e f_opcode,
  input logic f_handover,
  input logic f_handed_over,
  input rf_pkg::rf_status_e f_done_status,
  input logic f_cut_now,
  input rf_pkg::rf_status_e f_status,
  input logic f_take,
  input logic f_pop,
  input logic z_pop
);

  import rf_pkg::*;

  logic expander;
  logic ok_handover;

  assign expander = f_opcode inside {RF_OP_LOAD_KEY, RF_OP_KEYGEN};
  assign ok_handover = f_handover && expander && f_done_status == RF_ST_OK && !f_cut_now;

  // regions claimed by the F job, and a cut-off that owes its entry before the ZEROIZE
  logic [REGIONS-1:0] f_claimed;
  logic cut_pending;
  logic cut_before_handover;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_claimed <= '0;
      cut_pending <= 1'b0;
      cut_before_handover <= 1'b0;
    end else begin
      if (f_take) f_claimed <= '0;
      else if (f_claim_mask != '0) f_claimed <= f_claim_mask;
      if ((z_claim_mask & f_own) != '0) begin
        cut_pending <= 1'b1;
        cut_before_handover <= !f_handed_over;
      end else if (f_pop) begin
        cut_pending <= 1'b0;
        cut_before_handover <= 1'b0;
      end
    end
  end

  logic [REGIONS-1:0] claimed_left;

  for (genvar r = 0; r < REGIONS; r++) begin : g_left
    assign claimed_left[r] = f_claimed[r] && !(state[r] inside {RF_REG_EMPTY, RF_REG_ZEROIZING});
  end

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

    // only the expanding job reaches a region being expanded, and a SIGN only a region in use
    a_expanding_own_job: assert property (@(posedge clk) disable iff (!rst_n)
      region_owner[r] == RF_OWN_F && state[r] == RF_REG_EXPANDING |-> expander && f_key[r]);
    a_sign_in_use: assert property (@(posedge clk) disable iff (!rst_n)
      f_own[r] && !expander |-> state[r] == RF_REG_IN_USE);
    a_expander_expanding: assert property (@(posedge clk) disable iff (!rst_n)
      f_own[r] && expander |-> state[r] == RF_REG_EXPANDING);

    // VALID only from a SIGN's release or an OK hand-over of the expanding job
    a_valid_after_ok: assert property (@(posedge clk) disable iff (!rst_n)
      !(state[r] inside {RF_REG_VALID, RF_REG_IN_USE}) && !(ok_handover && f_own[r]) |=>
        state[r] != RF_REG_VALID);
    a_ok_valid: assert property (@(posedge clk) disable iff (!rst_n)
      ok_handover && f_own[r] && !z_claim_mask[r] && !pending[r] |=> state[r] == RF_REG_VALID);
  end

  a_cut_before_zeroize: assert property (@(posedge clk) disable iff (!rst_n)
    z_pop |-> !cut_pending);
  a_cut_aborted: assert property (@(posedge clk) disable iff (!rst_n)
    f_pop && cut_before_handover |-> f_status == RF_ST_ABORTED);
  a_failed_key_empty: assert property (@(posedge clk) disable iff (!rst_n)
    f_pop && expander && f_status != RF_ST_OK |-> claimed_left == '0);

endmodule
