module rf_kgen_out
  import rf_kgen_pkg::*;
#(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type dma_cmd_t = rf_pkg::rf_dma_cmd_t,
    parameter type dma_wbeat_t = rf_pkg::rf_dma_wbeat_t,
    parameter type ntt_cmd_t = rf_pkg::rf_ntt_cmd_t,
    parameter type region_req_t = rf_pkg::rf_region_req_t,
    parameter type region_rsp_t = rf_pkg::rf_region_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic clear,
    input logic [KGEN_LOGN_W-1:0] logn,
    input logic [rf_pkg::RF_AXI_ADDR_W-1:0] key_addr,
    output logic busy,
    output logic done,

    // NTT(h) rows of the key region
    output logic region_valid,
    output region_req_t region_req,
    input logic region_rsp_valid,
    input region_rsp_t region_rsp,

    // F partition of rf_ntt
    output logic ntt_cmd_valid,
    input logic ntt_cmd_ready,
    output ntt_cmd_t ntt_cmd,
    input logic ntt_done_valid,
    output logic ntt_load_valid,
    input logic ntt_load_ready,
    output logic [rf_pkg::RF_COEF_W-1:0] ntt_load,
    input logic ntt_store_valid,
    output logic ntt_store_ready,
    input logic [rf_pkg::RF_COEF_W-1:0] ntt_store,

    // h to the DMA write client
    output logic wr_cmd_valid,
    input logic wr_cmd_ready,
    output dma_cmd_t wr_cmd,
    output logic wr_beat_valid,
    input logic wr_beat_ready,
    output dma_wbeat_t wr_beat
);

  import rf_pkg::*;

  localparam int unsigned ROW_COEFS = RF_ROW_W / RF_COEF_W;
  localparam int unsigned BEAT_COEFS = RF_AXI_DATA_W / RF_COEF_W;
  localparam int unsigned COUNT_W = CFG.max_logn + 1;
  localparam int unsigned ROW_COUNT_W = $clog2(ROW_COEFS + 1);
  localparam int unsigned PACK_W = $clog2(BEAT_COEFS);

  typedef enum logic [1:0] {
    OUT_LOAD,
    OUT_INVERSE,
    OUT_STORE
  } step_e;

  typedef logic [COUNT_W-1:0] count_t;

  step_e step;
  count_t n;
  count_t rows;
  logic [ROW_COUNT_W-1:0] row_coefs;
  logic [RF_RADDR_W-1:0] pk_row;
  logic ntt_sent;
  logic ntt_finished;

  // region rows, one in flight, one waiting and one being loaded
  count_t rows_read;
  logic read_open;
  logic [RF_ROW_W-1:0] next_row;
  logic next_full;
  logic [RF_ROW_W-1:0] cur_row;
  logic [ROW_COUNT_W-1:0] cur_left;
  logic load_take;
  logic cur_empties;
  logic cur_fill;

  assign region_valid = busy && !clear && step == OUT_LOAD && rows_read != rows && !read_open &&
    !next_full;

  always_comb begin
    region_req = '0;
    region_req.write = 1'b0;
    region_req.row = pk_row + RF_RADDR_W'(rows_read);
  end

  assign ntt_load_valid = busy && !clear && step == OUT_LOAD && ntt_sent && cur_left != '0;
  assign ntt_load = ntt_load_valid ? cur_row[RF_COEF_W-1:0] : '0;
  assign load_take = ntt_load_valid && ntt_load_ready;
  assign cur_empties = cur_left == '0 || (load_take && cur_left == ROW_COUNT_W'(1));
  assign cur_fill = next_full && cur_empties;

  // transform commands
  always_comb begin
    ntt_cmd = '0;
    ntt_cmd.logn = 4'(logn);
    unique case (step)
      OUT_LOAD: ntt_cmd.op = RF_NTT_LOAD;
      OUT_INVERSE: ntt_cmd.op = RF_NTT_INV;
      default: ntt_cmd.op = RF_NTT_STORE;
    endcase
  end

  assign ntt_cmd_valid = busy && !clear && !ntt_sent;

  // h in beats of eight coefficients, zero past coefficient n - 1
  logic wr_sent;
  logic [RF_AXI_DATA_W-1:0] pack;
  logic [PACK_W-1:0] pack_count;
  count_t stored;
  logic store_take;
  logic beat_close;
  logic beats_finished;

  always_comb begin
    wr_cmd = '0;
    wr_cmd.addr = key_addr;
    wr_cmd.len = (n < count_t'(BEAT_COEFS)) ? 32'(RF_AXI_DATA_W / 8) : 32'(n) << 1;
  end

  assign wr_cmd_valid = busy && !clear && step == OUT_STORE && !wr_sent;
  assign ntt_store_ready = busy && !clear && step == OUT_STORE && wr_sent &&
    (!wr_beat_valid || wr_beat_ready);
  assign store_take = ntt_store_valid && ntt_store_ready;
  assign beat_close = store_take && (pack_count == '1 || stored + 1'b1 == n);

  assign done = busy && !clear && step == OUT_STORE && ntt_finished && beats_finished;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= OUT_LOAD;
      n <= '0;
      rows <= '0;
      row_coefs <= '0;
      pk_row <= '0;
      ntt_sent <= 1'b0;
      ntt_finished <= 1'b0;
      rows_read <= '0;
      read_open <= 1'b0;
      next_row <= '0;
      next_full <= 1'b0;
      cur_row <= '0;
      cur_left <= '0;
      wr_sent <= 1'b0;
      pack <= '0;
      pack_count <= '0;
      stored <= '0;
      wr_beat_valid <= 1'b0;
      wr_beat <= '0;
      beats_finished <= 1'b0;
    end else if (clear || done) begin
      busy <= 1'b0;
      step <= OUT_LOAD;
      n <= '0;
      rows <= '0;
      row_coefs <= '0;
      pk_row <= '0;
      ntt_sent <= 1'b0;
      ntt_finished <= 1'b0;
      rows_read <= '0;
      read_open <= 1'b0;
      next_row <= '0;
      next_full <= 1'b0;
      cur_row <= '0;
      cur_left <= '0;
      wr_sent <= 1'b0;
      pack <= '0;
      pack_count <= '0;
      stored <= '0;
      wr_beat_valid <= 1'b0;
      wr_beat <= '0;
      beats_finished <= 1'b0;
    end else if (start) begin
      busy <= 1'b1;
      step <= OUT_LOAD;
      n <= count_t'(1) << logn;
      rows <= (logn < KGEN_LOGN_W'(4)) ? count_t'(1) : count_t'(1) << (logn - KGEN_LOGN_W'(4));
      row_coefs <= (logn < KGEN_LOGN_W'(4)) ? ROW_COUNT_W'(1 << logn) : ROW_COUNT_W'(ROW_COEFS);
      pk_row <= RF_RADDR_W'(rf_key_pk_row(32'(logn)));
    end else if (busy) begin
      if (ntt_cmd_valid && ntt_cmd_ready) ntt_sent <= 1'b1;
      if (ntt_sent && ntt_done_valid) ntt_finished <= 1'b1;

      // rows into the partition
      if (region_valid) begin
        read_open <= 1'b1;
        rows_read <= rows_read + 1'b1;
      end
      if (region_rsp_valid && read_open) begin
        read_open <= 1'b0;
        next_full <= 1'b1;
        next_row  <= region_rsp.rdata;
      end
      if (load_take) begin
        cur_row  <= cur_row >> RF_COEF_W;
        cur_left <= cur_left - 1'b1;
      end
      if (cur_fill) begin
        cur_row   <= next_row;
        cur_left  <= row_coefs;
        next_row  <= '0;
        next_full <= 1'b0;
      end

      // the load ends once all n coefficients are in, the transform on its done
      if (step != OUT_STORE && ntt_finished) begin
        ntt_sent <= 1'b0;
        ntt_finished <= 1'b0;
        cur_row <= '0;
        step <= (step == OUT_LOAD) ? OUT_INVERSE : OUT_STORE;
      end

      // h out
      if (wr_cmd_valid && wr_cmd_ready) wr_sent <= 1'b1;
      if (wr_beat_valid && wr_beat_ready) begin
        wr_beat_valid <= 1'b0;
        wr_beat <= '0;
        if (wr_beat.last) beats_finished <= 1'b1;
      end
      if (store_take) begin
        stored <= stored + 1'b1;
        pack_count <= pack_count + 1'b1;
        pack[RF_COEF_W*pack_count+:RF_COEF_W] <= ntt_store;
      end
      if (beat_close) begin
        wr_beat_valid <= 1'b1;
        wr_beat.data <= pack | (RF_AXI_DATA_W'(ntt_store) << (RF_COEF_W * pack_count));
        wr_beat.last <= stored + 1'b1 == n;
        pack <= '0;
        pack_count <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  a_row_expected :
  assert property (@(posedge clk) disable iff (!rst_n || clear) region_rsp_valid |-> read_open);
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    ntt_cmd_valid && !ntt_cmd_ready |=> ntt_cmd_valid && $stable(
      ntt_cmd
  ));
  a_wr_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    wr_cmd_valid && !wr_cmd_ready |=> wr_cmd_valid && $stable(
      wr_cmd
  ));
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    wr_beat_valid && !wr_beat_ready |=> wr_beat_valid && $stable(
      wr_beat
  ));
  a_load_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy && step == OUT_LOAD && ntt_finished |-> rows_read == rows && cur_left == '0 && !next_full);
  a_store_count :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> stored == n);
`endif

endmodule
