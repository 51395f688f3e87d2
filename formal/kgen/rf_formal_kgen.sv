module rf_formal_kgen
  import rf_pkg::*;
  import rf_kgen_pkg::*;
  import rf_kgen_sample_pkg::*;
#(
    parameter int unsigned MAX_LOGN = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic wipe,
    input logic start_valid,
    input logic [KGEN_LOGN_W-1:0] start_logn,
    input logic stream_valid,
    input logic stream_pair,
    input logic [1:0][2*KGEN_WORD_W-1:0] stream_data,
    input logic [1:0][RF_CW_KG_CDT_ENTRIES-1:0][62:0] cdt,
    input rf_kg_scalars_t [1:0] scalars,
    input logic read_valid,
    input rf_kgen_read_req_t [1:0] read_req
);

  // two copies that share the timing of every handshake and the logn of every candidate, with
  // free stream words, table, scalars and read addresses
  localparam rf_cfg_t CFG = '{
      sampler_lanes: RF_CFG_DEFAULT.sampler_lanes,
      fp_pipes: RF_CFG_DEFAULT.fp_pipes,
      key_slots: RF_CFG_DEFAULT.key_slots,
      max_logn: MAX_LOGN
  };
  localparam int unsigned WIPE_LATENCY = kgen_wipe_latency(MAX_LOGN);

  logic [1:0] wipe_done;
  logic [1:0] busy;
  logic [1:0] start_ready;
  logic [1:0] stream_ready;
  logic [1:0] done_valid;
  logic [1:0] read_ready;
  logic [1:0] read_rvalid;
  rf_kgen_sample_cmd_t start;

  always_comb begin
    start = '0;
    start.logn = start_logn;
  end

  for (genvar c = 0; c < 2; c++) begin : g_copy
    rf_kg_cdt_t table_copy;
    rf_byte_beat_t beat;
    rf_kgen_sample_done_t done;
    rf_kgen_read_rsp_t read_rsp;

    for (genvar k = 0; k < RF_CW_KG_CDT_ENTRIES; k++) begin : g_entry
      assign table_copy[k] = cdt[c][k];
    end

    always_comb begin
      beat = '0;
      beat.data = stream_data[c];
      beat.bytes = stream_pair ? 5'd16 : 5'd8;
    end

    rf_kgen_sample #(
        .CFG(CFG)
    ) u_sample (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .wipe(wipe),
        .wipe_done(wipe_done[c]),
        .busy(busy[c]),
        .cdt(table_copy),
        .scalars(scalars[c]),
        .start_valid(start_valid),
        .start_ready(start_ready[c]),
        .start(start),
        .stream_valid(stream_valid),
        .stream_ready(stream_ready[c]),
        .stream(beat),
        .done_valid(done_valid[c]),
        .done(done),
        .read_valid(read_valid),
        .read_ready(read_ready[c]),
        .read_req(read_req[c]),
        .read_rvalid(read_rvalid[c]),
        .read_rsp(read_rsp)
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

  // reference: cycles since the last wipe that was taken
  logic [$clog2(WIPE_LATENCY+1)-1:0] wipe_elapsed;
  logic wipe_open;
  logic flush_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_elapsed <= '0;
      wipe_open <= 1'b0;
      flush_seen <= 1'b0;
    end else begin
      flush_seen <= flush;
      if (flush) begin
        wipe_open <= 1'b0;
        wipe_elapsed <= '0;
      end else if (wipe) begin
        wipe_open <= 1'b1;
        wipe_elapsed <= 1;
      end else if (wipe_open) begin
        wipe_elapsed <= wipe_elapsed + 1'b1;
        if (wipe_done[0]) wipe_open <= 1'b0;
      end
    end
  end

  // checks
  always_comb begin
    if (started && rst_n) begin
      assert (stream_ready[0] == stream_ready[1]);
      assert (start_ready[0] == start_ready[1]);
      assert (done_valid[0] == done_valid[1]);
      assert (read_ready[0] == read_ready[1]);
      assert (read_rvalid[0] == read_rvalid[1]);
      assert (busy[0] == busy[1]);
      assert (wipe_done[0] == wipe_done[1]);
      assert (wipe_done[0] == (wipe_open && 32'(wipe_elapsed) == WIPE_LATENCY));
      assert (32'(wipe_elapsed) <= WIPE_LATENCY);
      if (flush_seen) assert (!busy[0] && !done_valid[0] && !read_rvalid[0]);
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (wipe_done[0]);
      cover (read_rvalid[0]);
      cover (stream_valid && stream_ready[0] && stream_pair);
      cover (stream_valid && stream_ready[0] && !stream_pair);
      cover (flush && busy[0] && !start_ready[0]);
    end
  end

endmodule
