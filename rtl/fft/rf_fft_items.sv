module rf_fft_items #(
    parameter int unsigned LP = 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    // the generator reads the addressing fields of the phase
    /* verilator lint_off UNUSEDSIGNAL */
    input rf_fft_pkg::rf_fft_phase_t phase,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic out_valid,
    input logic out_ready,
    output rf_fft_pkg::rf_fft_item_t out_item,
    output logic busy
);

  import rf_fft_pkg::*;

  logic running;
  logic [COUNT_W-1:0] index;
  logic [COUNT_W-1:0] total;
  logic [COUNT_W-1:0] walk;
  logic [ROW_W-1:0] low;
  logic [ROW_W-1:0] high;
  logic [ROW_W-1:0] low_mask;
  logic load;
  rf_fft_item_t item;

  assign total = (phase.kind == FFT_KIND_CLEAR) ? (phase.count + COUNT_W'(3)) >> 2 :
                 (phase.kind == FFT_KIND_PIPE) ? phase.count : '0;

  // gray order alternates the bank pair of neighbouring items when k is zero
  assign walk = phase.gray ? (index ^ (index >> 1)) : index;
  assign low_mask = (ROW_W'(1) << phase.k) - 1'b1;
  assign low = ((ROW_W'(walk) & ~low_mask) << 1) | (ROW_W'(walk) & low_mask);
  assign high = low | (ROW_W'(1) << phase.k);

  function automatic logic [ROW_W-1:0] offset(rf_fft_pat_e pat, logic [ROW_W-1:0] lin,
                                              logic [ROW_W-1:0] lo, logic [ROW_W-1:0] hi);
    case (pat)
      FFT_PAT_LOW: return ROW_W'(lo);
      FFT_PAT_HIGH: return ROW_W'(hi);
      default: return ROW_W'(lin);
    endcase
  endfunction

  always_comb begin
    item = '0;
    item.last = (index + 1'b1) == total;
    if (phase.kind == FFT_KIND_CLEAR) begin
      for (int s = 0; s < SLOTS; s++) begin
        item.row[s] = (phase.slot[0].base >> LP) + ROW_W'({index, 2'(s)});
        item.slot_on[s] = COUNT_W'({index, 2'(s)}) < phase.count;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        item.row[s] = (phase.slot[s].base >> LP) +
            offset(phase.slot[s].pat, ROW_W'(walk), low, high);
        item.slot_on[s] = phase.slot[s].src != FFT_SLOT_OFF;
      end
    end
    for (int d = 0; d < 2; d++) begin
      item.dest_row[d] = (phase.dest[d].base >> LP) +
          offset(phase.dest[d].pat, ROW_W'(walk), low, high);
      item.dest_bank[d] = rf_fft_bank(item.dest_row[d]);
    end
    for (int s = 0; s < SLOTS; s++) item.bank[s] = rf_fft_bank(item.row[s]);
    for (int p = 0; p < LANES; p++) begin
      item.tw[p] = phase.tw_base + TW_W'(((walk << LP) | COUNT_W'(p)) >> phase.tw_shift);
    end
    item.set = (phase.k == '0) ? ^item.row[0] : item.row[0][0];
  end

  assign load = running && (!out_valid || out_ready);
  assign busy = running || out_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      index <= '0;
      out_valid <= 1'b0;
    end else if (flush) begin
      running <= 1'b0;
      index <= '0;
      out_valid <= 1'b0;
    end else if (start) begin
      running <= total != '0;
      index <= '0;
      out_valid <= 1'b0;
    end else begin
      if (out_valid && out_ready) out_valid <= 1'b0;
      if (load) begin
        out_valid <= 1'b1;
        index <= index + 1'b1;
        if (item.last) running <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) out_item <= item;
  end

`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && !out_ready |=> out_valid && $stable(
      out_item
  ));
  a_no_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
`endif

endmodule
