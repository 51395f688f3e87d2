module rf_formal_kgen_check
  import rf_pkg::*;
  import rf_kgen_pkg::*;
#(
    parameter int unsigned MAX_LOGN = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic wipe,
    input logic start_valid,
    input logic [KGEN_LOGN_W-1:0] start_logn,
    input rf_kg_scalars_t scalars,
    input logic read_ready,
    input logic read_rvalid,
    input rf_kgen_read_rsp_t [1:0] read_rsp,
    input logic pass_ready,
    input logic pass_done_valid,
    input rf_pass_done_t pass_done,
    input logic coef_ready,
    input logic ntt_cmd_ready,
    input logic ntt_done_valid,
    input rf_ntt_done_t [1:0] ntt_done,
    input logic ntt_load_ready,
    input logic ntt_store_valid,
    input logic [1:0][RF_COEF_W-1:0] ntt_store
);

  // two copies that share the timing of every handshake, the logn, the scalars and the flag of
  // the comparison pass, with free coefficients from the store and from rf_ntt
  localparam rf_cfg_t CFG = '{
      sampler_lanes: RF_CFG_DEFAULT.sampler_lanes,
      fp_pipes: RF_CFG_DEFAULT.fp_pipes,
      key_slots: RF_CFG_DEFAULT.key_slots,
      max_logn: MAX_LOGN
  };

  logic [1:0] wipe_done;
  logic [1:0] busy;
  logic [1:0] start_ready;
  logic [1:0] done_valid;
  rf_kgen_check_done_t [1:0] done;
  logic [1:0] read_valid;
  rf_kgen_read_req_t [1:0] read_req;
  logic [1:0] pass_valid;
  rf_pass_cmd_t [1:0] pass_cmd;
  logic [1:0] coef_valid;
  rf_coef_beat_t [1:0] coef;
  logic [1:0] ntt_cmd_valid;
  rf_ntt_cmd_t [1:0] ntt_cmd;
  logic [1:0] ntt_load_valid;
  logic [1:0] ntt_store_ready;
  rf_kgen_check_cmd_t start;

  always_comb begin
    start = '0;
    start.logn = start_logn;
  end

  for (genvar c = 0; c < 2; c++) begin : g_copy
    logic [RF_COEF_W-1:0] ntt_load;

    rf_kgen_check #(
        .CFG(CFG)
    ) u_check (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .wipe(wipe),
        .wipe_done(wipe_done[c]),
        .busy(busy[c]),
        .scalars(scalars),
        .start_valid(start_valid),
        .start_ready(start_ready[c]),
        .start(start),
        .done_valid(done_valid[c]),
        .done(done[c]),
        .read_valid(read_valid[c]),
        .read_ready(read_ready),
        .read_req(read_req[c]),
        .read_rvalid(read_rvalid),
        .read_rsp(read_rsp[c]),
        .pass_valid(pass_valid[c]),
        .pass_ready(pass_ready),
        .pass_cmd(pass_cmd[c]),
        .pass_done_valid(pass_done_valid),
        .pass_done(pass_done),
        .coef_valid(coef_valid[c]),
        .coef_ready(coef_ready),
        .coef(coef[c]),
        .ntt_cmd_valid(ntt_cmd_valid[c]),
        .ntt_cmd_ready(ntt_cmd_ready),
        .ntt_cmd(ntt_cmd[c]),
        .ntt_done_valid(ntt_done_valid),
        .ntt_done(ntt_done[c]),
        .ntt_load_valid(ntt_load_valid[c]),
        .ntt_load_ready(ntt_load_ready),
        .ntt_load(ntt_load),
        .ntt_store_valid(ntt_store_valid),
        .ntt_store_ready(ntt_store_ready[c]),
        .ntt_store(ntt_store[c])
    );
  end

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    if (start_valid) assume (32'(start_logn) >= RF_MIN_LOGN && 32'(start_logn) <= MAX_LOGN);
    if (wipe) assume (!busy[0] && !flush);
  end

  logic flush_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_seen <= 1'b0;
    else flush_seen <= flush;
  end

  // checks
  always_comb begin
    if (started && rst_n) begin
      assert (start_ready[0] == start_ready[1]);
      assert (busy[0] == busy[1]);
      assert (wipe_done[0] == wipe_done[1]);
      assert (read_valid[0] == read_valid[1]);
      assert (read_req[0] == read_req[1]);
      assert (pass_valid[0] == pass_valid[1]);
      assert (pass_cmd[0] == pass_cmd[1]);
      assert (coef_valid[0] == coef_valid[1]);
      assert (coef[0].last == coef[1].last);
      assert (ntt_cmd_valid[0] == ntt_cmd_valid[1]);
      assert (ntt_cmd[0] == ntt_cmd[1]);
      assert (ntt_load_valid[0] == ntt_load_valid[1]);
      assert (ntt_store_ready[0] == ntt_store_ready[1]);
      assert (done_valid[0] == done_valid[1]);
      assert ((done[0].reason == KGEN_CHECK_GRAM_SCHMIDT) ==
              (done[1].reason == KGEN_CHECK_GRAM_SCHMIDT));
      if (wipe_done[0]) assert (!busy[0]);
      if (flush_seen) begin
        assert (!busy[0] && !done_valid[0] && !read_valid[0] && !pass_valid[0]);
        assert (!ntt_cmd_valid[0] && !coef_valid[0] && !ntt_load_valid[0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (done_valid[0] && done[0].reason == KGEN_CHECK_PASS &&
             done[1].reason == KGEN_CHECK_INVERTIBLE);
      cover (done_valid[0] && done[0].reason == KGEN_CHECK_GRAM_SCHMIDT);
      cover (wipe_done[0]);
      cover (flush && ntt_cmd_valid[0]);
    end
  end

endmodule
