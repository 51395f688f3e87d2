module rf_formal_kgen_image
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
    input logic read_ready,
    input logic read_rvalid,
    input rf_kgen_read_rsp_t [1:0] read_rsp,
    input logic solve_read_ready,
    input logic small_out_valid,
    input logic small_out_last,
    input logic [1:0][RF_COEF_W-1:0] small_out_value,
    input logic image_ready
);

  // two copies that share the timing of every handshake and the logn, with free coefficients
  // from the store and from the solver
  localparam rf_cfg_t CFG = '{
      sampler_lanes: RF_CFG_DEFAULT.sampler_lanes,
      fp_pipes: RF_CFG_DEFAULT.fp_pipes,
      key_slots: RF_CFG_DEFAULT.key_slots,
      max_logn: MAX_LOGN
  };

  logic [1:0] wipe_done;
  logic [1:0] busy;
  logic [1:0] start_ready;
  logic [1:0] read_valid;
  rf_kgen_read_req_t [1:0] read_req;
  logic [1:0] solve_read_valid;
  logic [1:0] small_out_ready;
  logic [1:0] image_valid;
  rf_kg_key_beat_t [1:0] image;
  rf_kgen_image_cmd_t start;

  always_comb begin
    start = '0;
    start.logn = start_logn;
  end

  for (genvar c = 0; c < 2; c++) begin : g_copy
    rf_small_beat_t small_out;

    always_comb begin
      small_out = '0;
      small_out.value = small_out_value[c];
      small_out.last = small_out_last;
    end

    rf_kgen_image #(
        .CFG(CFG)
    ) u_image (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .wipe(wipe),
        .wipe_done(wipe_done[c]),
        .busy(busy[c]),
        .start_valid(start_valid),
        .start_ready(start_ready[c]),
        .start(start),
        .read_valid(read_valid[c]),
        .read_ready(read_ready),
        .read_req(read_req[c]),
        .read_rvalid(read_rvalid),
        .read_rsp(read_rsp[c]),
        .solve_read_valid(solve_read_valid[c]),
        .solve_read_ready(solve_read_ready),
        .small_out_valid(small_out_valid),
        .small_out_ready(small_out_ready[c]),
        .small_out(small_out),
        .image_valid(image_valid[c]),
        .image_ready(image_ready),
        .image(image[c])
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
      assert (solve_read_valid[0] == solve_read_valid[1]);
      assert (small_out_ready[0] == small_out_ready[1]);
      assert (image_valid[0] == image_valid[1]);
      assert (image[0].bytes == image[1].bytes);
      assert (image[0].last == image[1].last);
      assert (image[0].err == image[1].err);
      if (wipe_done[0]) assert (!busy[0]);
      if (flush_seen) begin
        assert (!busy[0] && !read_valid[0] && !solve_read_valid[0]);
        assert (!small_out_ready[0] && !image_valid[0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (image_valid[0] && image_ready && image[0].last && image[0].data != image[1].data);
      cover (wipe_done[0]);
      cover (flush && small_out_ready[0]);
    end
  end

endmodule
