module rf_fft_wb #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type rsp_t = rf_pkg::rf_fpu_rsp_t,
    parameter type region_req_t = rf_pkg::rf_region_req_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic age,
    // pipe results
    input logic issue,
    input logic [CFG.fp_pipes-1:0] rsp_valid,
    input logic [CFG.fp_pipes-1:0] rsp_leaf,
    input rsp_t rsp[CFG.fp_pipes],
    // oldest tracked item
    input logic desc_valid,
    input rf_fft_pkg::rf_fft_desc_t desc_head,
    input logic desc_older,
    output logic take,
    // work-memory writes: first row, second row, late second row
    output logic [2:0] wr_valid,
    output logic [2:0][rf_fft_pkg::ROW_W-1:0] wr_row,
    output logic [2:0][1:0] wr_bank,
    output logic [2:0][rf_fft_pkg::LANES-1:0] wr_mask,
    output rf_pkg::rf_cplx_t [2:0][rf_fft_pkg::LANES-1:0] wr_data,
    // rows still pending in the two stages
    output logic [2:0] pend_valid,
    output logic [2:0] pend_older,
    output logic [2:0][rf_fft_pkg::ROW_W-1:0] pend_row,
    // region results
    output logic region_push,
    output region_req_t region_write,
    output logic region_back,
    output logic busy,
    output logic dropping,
    // last write of a pass
    output logic done_valid,
    output logic [7:0] done_tag
);

  import rf_fft_pkg::*;

  localparam int unsigned P = CFG.fp_pipes;

  typedef rf_pkg::rf_cplx_t [LANES-1:0] row_t;

  logic pass_back;
  logic [4:0] pass_inflight;
  logic [4:0] pass_drop;
  logic wb_valid;
  logic wb_older;
  rf_fft_desc_t wb_desc;
  rf_pkg::rf_cplx_t [LANES-1:0] wb_y0;
  rf_pkg::rf_cplx_t [LANES-1:0] wb_y1;
  row_t [1:0] wb_row;
  logic [1:0][LANES-1:0] wb_mask;
  logic [LANES-1:0] lane_on;
  logic dly_valid;
  logic dly_older;
  logic [ROW_W-1:0] dly_row;
  logic [1:0] dly_bank;
  row_t dly_data;
  logic [LANES-1:0] dly_mask;
  logic half_valid;
  rf_pkg::rf_cplx_t half_data;

  // results arrive one pipe latency after issue, in issue order
  assign pass_back = rsp_valid[0] && !rsp_leaf[0];
  assign take = pass_back && pass_drop == '0 && desc_valid;
  assign dropping = pass_drop != '0;

  // results of operations issued before a flush are dropped by count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_inflight <= '0;
      pass_drop <= '0;
    end else begin
      pass_inflight <= pass_inflight + 5'(issue) - 5'(pass_back);
      if (flush) pass_drop <= pass_inflight + 5'(issue) - 5'(pass_back);
      else if (pass_back && pass_drop != '0) pass_drop <= pass_drop - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
      wb_older <= 1'b0;
      dly_valid <= 1'b0;
      dly_older <= 1'b0;
      done_valid <= 1'b0;
      done_tag <= '0;
    end else if (flush) begin
      wb_valid <= 1'b0;
      wb_older <= 1'b0;
      dly_valid <= 1'b0;
      dly_older <= 1'b0;
      done_valid <= 1'b0;
      done_tag <= '0;
    end else begin
      wb_valid <= take;
      wb_older <= desc_older || age;
      dly_valid <= wb_valid && wb_desc.enable[1] && wb_desc.delay;
      dly_older <= wb_older || age;
      done_valid <= wb_valid && wb_desc.mark;
      if (wb_valid) done_tag <= wb_desc.tag;
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      wb_y0 <= '0;
      wb_y1 <= '0;
      dly_data <= '0;
    end else begin
      if (take) begin
        wb_desc <= desc_head;
        for (int p = 0; p < LANES; p++) begin
          wb_y0[p] <= (p < P) ? rsp[(P==2)?p : 0].y0 : '0;
          wb_y1[p] <= (p < P) ? rsp[(P==2)?p : 0].y1 : '0;
        end
      end
      if (wb_valid) begin
        dly_row  <= wb_desc.row[1];
        dly_bank <= wb_desc.bank[1];
        dly_data <= wb_row[1];
        dly_mask <= wb_mask[1];
      end
    end
  end

  // result rows
  for (genvar p = 0; p < LANES; p++) begin : g_lane_on
    assign lane_on[p] = (p < P) && (p == 0 || !wb_desc.one_lane);
  end

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      if (wb_desc.pair_out) begin
        wb_row[d] = '0;
        wb_row[d][0] = wb_y0[d];
        wb_row[d][LANES-1] = wb_y1[d];
        wb_mask[d] = '1;
      end else begin
        for (int p = 0; p < LANES; p++) begin
          wb_row[d][p] = wb_desc.take_y1[d] ? wb_y1[1'(p) ^ wb_desc.swap[d]] :
                                             wb_y0[1'(p) ^ wb_desc.swap[d]];
        end
        wb_mask[d] = wb_desc.one_lane ? (wb_desc.swap[d] ? LANES'(2) : LANES'(1)) : lane_on;
      end
    end
  end

  assign wr_valid[0] = wb_valid && wb_desc.enable[0] && !wb_desc.region;
  assign wr_valid[1] = wb_valid && wb_desc.enable[1] && !wb_desc.delay;
  assign wr_valid[2] = dly_valid;
  assign wr_row = {dly_row, wb_desc.row[1], wb_desc.row[0]};
  assign wr_bank = {dly_bank, wb_desc.bank[1], wb_desc.bank[0]};
  assign wr_mask = {dly_mask, wb_mask[1], wb_mask[0]};
  assign wr_data = {dly_data, wb_row[1], wb_row[0]};

  assign pend_valid = {dly_valid, wb_valid && wb_desc.enable[1], wr_valid[0]};
  assign pend_older = {dly_older, wb_older, wb_older};
  assign pend_row = wr_row;
  assign busy = wb_valid || dly_valid || half_valid;

  // region writes: whole 256-bit rows, two entries
  always_comb begin
    region_write = '0;
    region_write.write = 1'b1;
    if (P == 2) begin
      region_write.row   = rf_pkg::RF_RADDR_W'(wb_desc.row[0]);
      region_write.wdata = wb_row[0];
    end else begin
      region_write.row   = rf_pkg::RF_RADDR_W'(wb_desc.row[0] >> 1);
      region_write.wdata = {wb_row[0][0], half_data};
    end
  end

  assign region_back = wb_valid && wb_desc.region;
  assign region_push = wb_valid && wb_desc.enable[0] && wb_desc.region &&
                       (P == 2 || wb_desc.row[0][0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) half_valid <= 1'b0;
    else if (flush) half_valid <= 1'b0;
    else if (wb_valid && wb_desc.region && P == 1) half_valid <= !wb_desc.row[0][0];
  end

  always_ff @(posedge clk) begin
    if (flush) half_data <= '0;
    else if (wb_valid && !wb_desc.row[0][0]) half_data <= wb_row[0][0];
  end

`ifndef SYNTHESIS
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pass_back && pass_drop == '0 |-> desc_valid);
  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(pass_inflight) <= rf_pkg::RF_FPU_LATENCY + 1);
  for (genvar p = 1; p < P; p++) begin : g_rsp_check
    a_pipes_together :
    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid[p] && !rsp_leaf[p] |-> rsp_valid[0] && !rsp_leaf[0]);
  end
`endif

endmodule
