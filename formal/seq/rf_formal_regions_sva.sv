module rf_formal_regions_sva #(
  parameter int unsigned REGIONS = 2
) (
  input logic clk,
  input logic rst_n,
  input rf_pkg::rf_region_owner_e [REGIONS-1:0] owner,
  input logic [REGIONS-1:0] wipe_start,
  input logic [REGIONS-1:0] wipe_busy,
  input logic [REGIONS-1:0] f_enable
);

  import rf_pkg::*;

  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    a_port_owner: assert property (@(posedge clk) disable iff (!rst_n)
      f_enable[r] |-> owner[r] == RF_OWN_F && !wipe_busy[r]);
    a_wipe_owner: assert property (@(posedge clk) disable iff (!rst_n)
      wipe_busy[r] || wipe_start[r] |-> owner[r] == RF_OWN_WIPE);
  end

endmodule
