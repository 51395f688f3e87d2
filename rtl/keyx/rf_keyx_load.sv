module rf_keyx_load #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type dma_rbeat_t = rf_pkg::rf_dma_rbeat_t,
    parameter type spg_cmd_t = rf_pkg::rf_spg_cmd_t,
    parameter type byte_beat_t = rf_pkg::rf_byte_beat_t,
    parameter type pass_cmd_t = rf_pkg::rf_pass_cmd_t,
    parameter type coef_t = rf_pkg::rf_coef_beat_t,
    parameter type region_req_t = rf_pkg::rf_region_req_t,
    parameter type ntt_cmd_t = rf_pkg::rf_ntt_cmd_t
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic clear,
    input logic [rf_keyx_pkg::LOGN_W-1:0] logn,
    input logic [rf_keyx_pkg::AW-1:0] n,
    input logic [rf_keyx_pkg::AW-1:0] half_n,
    output logic done,
    output logic read_error,

    // key image from the DMA read client
    output logic dma_cmd_valid,
    input logic dma_cmd_ready,
    input logic dma_beat_valid,
    output logic dma_beat_ready,
    input dma_rbeat_t dma_beat,

    // sponge 2, hash of the image and the saved prefix
    output logic spg_cmd_valid,
    input logic spg_cmd_ready,
    output spg_cmd_t spg_cmd,
    input logic spg_cmd_done,
    output logic spg_absorb_valid,
    input logic spg_absorb_ready,
    output byte_beat_t spg_absorb,
    input logic spg_state_valid,
    input logic [rf_pkg::RF_KECCAK_W-1:0] spg_state,
    input logic [7:0] spg_state_pos,

    // one LOAD_INT pass and one NTT load per polynomial
    output logic pass_valid,
    input logic pass_ready,
    output pass_cmd_t pass_cmd,
    input logic passes_idle,
    output logic coef_valid,
    input logic coef_ready,
    output coef_t coef,
    output logic ntt_cmd_valid,
    input logic ntt_cmd_ready,
    output ntt_cmd_t ntt_cmd,
    input logic ntt_done_valid,
    output logic ntt_load_valid,
    input logic ntt_load_ready,
    output logic [15:0] ntt_load,

    // prefix rows
    output logic region_valid,
    output region_req_t region_req
);

  import rf_pkg::*;
  import rf_keyx_pkg::*;

  localparam int unsigned COEF_IDX_W = $clog2(4 * rf_max_n(CFG) + 1);
  localparam int unsigned PREFIX_ROWS = 7;
  localparam int unsigned BEAT_COEFS = RF_AXI_DATA_W / RF_COEF_W;

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_IMAGE,
    LOAD_SAVE,
    LOAD_PREFIX
  } load_state_e;

  load_state_e state;
  issue_e ntt_state;

  // key image stream
  logic cmd_sent;
  logic logn_beat_sent;
  logic image_done;
  logic absorb_started;
  logic [2:0] spg_step;
  logic gear_full;
  logic [RF_AXI_DATA_W-1:0] gear_data;
  logic [$clog2(BEAT_COEFS+1)-1:0] gear_left;
  logic [COEF_IDX_W-1:0] coef_index;
  logic [1:0] poly;
  logic poly_armed;
  logic poly_pass_sent;
  logic poly_ntt_sent;
  logic poly_flow;
  logic poly_fft_done;
  logic poly_ntt_done;
  logic poly_issue;
  logic coef_fire;
  logic beat_take;
  logic [AW-1:0] poly_coefs;
  logic load_done;
  logic [2:0] prefix_row;
  logic [PREFIX_ROWS*RF_ROW_W-1:0] prefix_image;
  logic image;

  assign image = state == LOAD_IMAGE;
  assign dma_cmd_valid = image && !cmd_sent;

  // the image beat goes to the sponge and the coefficient gearbox together
  assign beat_take = image && absorb_started && logn_beat_sent && !gear_full &&
                     dma_beat_valid && spg_absorb_ready && !image_done;
  assign dma_beat_ready = beat_take;

  always_comb begin
    spg_absorb = '0;
    if (!logn_beat_sent) begin
      spg_absorb.data  = 128'(logn);
      spg_absorb.bytes = 5'd1;
    end else begin
      spg_absorb.data  = dma_beat.data;
      spg_absorb.bytes = dma_beat.bytes;
      spg_absorb.last  = dma_beat.last;
    end
  end
  assign spg_absorb_valid = image && absorb_started &&
                            (!logn_beat_sent || (dma_beat_valid && !gear_full && !image_done));

  assign coef_fire = gear_full && poly_flow && coef_ready && ntt_load_ready;
  assign coef_valid = gear_full && poly_flow && ntt_load_ready;
  assign ntt_load_valid = gear_full && poly_flow && coef_ready;
  assign coef.value = 32'($signed(gear_data[RF_COEF_W-1:0]));
  assign coef.last = poly_coefs == n - 1'b1;
  assign ntt_load = gear_data[RF_COEF_W-1:0];
  assign load_done = coef_index == COEF_IDX_W'(32'(n) << 2) && !poly_armed;

  // a new polynomial starts once the previous one is fully in both memories
  assign poly_issue = image && !poly_armed && coef_index != COEF_IDX_W'(32'(n) << 2) &&
                      passes_idle && ntt_state == ISSUE_IDLE;
  assign poly_flow = poly_armed && poly_pass_sent && poly_ntt_sent;

  assign pass_valid = image && poly_armed && !poly_pass_sent;
  assign pass_cmd = pass_op(RF_PASS_LOAD_INT, logn, AW'(poly) * half_n, '0, AW'(poly) * half_n);

  always_comb begin
    ntt_cmd = '0;
    ntt_cmd.op = RF_NTT_LOAD;
    ntt_cmd.logn = logn;
    ntt_cmd.a = RF_NADDR_W'(poly) * RF_NADDR_W'(n);
    ntt_cmd.signed_load = 1'b1;
  end
  assign ntt_cmd_valid = image && poly_armed && !poly_ntt_sent && ntt_state == ISSUE_IDLE;

  // init and absorb the image, then save the state as the SIGN_DET prefix
  always_comb begin
    spg_cmd = '0;
    spg_cmd_valid = 1'b0;
    if (image) begin
      spg_cmd_valid = spg_step == 3'd0 || spg_step == 3'd2;
      spg_cmd.op = (spg_step == 3'd0) ? RF_SPG_INIT : RF_SPG_ABSORB;
      spg_cmd.count = (32'(n) << 3) + 32'd1;
    end else if (state == LOAD_SAVE) begin
      spg_cmd_valid = spg_step == 3'd0;
      spg_cmd.op = RF_SPG_SAVE;
    end
  end

  assign prefix_image = {
    {(PREFIX_ROWS * RF_ROW_W - RF_KECCAK_W - 8) {1'b0}}, spg_state_pos, spg_state
  };

  always_comb begin
    region_valid = state == LOAD_PREFIX;
    region_req = '0;
    region_req.write = 1'b1;
    region_req.row = RF_RADDR_W'(rf_key_prefix_row(32'(logn))) + RF_RADDR_W'(prefix_row);
    region_req.wdata = prefix_image[RF_ROW_W*prefix_row+:RF_ROW_W];
  end

  assign done = state == LOAD_PREFIX && prefix_row == 3'(PREFIX_ROWS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= LOAD_IDLE;
      ntt_state <= ISSUE_IDLE;
      read_error <= 1'b0;
      cmd_sent <= 1'b0;
      logn_beat_sent <= 1'b0;
      image_done <= 1'b0;
      absorb_started <= 1'b0;
      spg_step <= '0;
      gear_full <= 1'b0;
      gear_data <= '0;
      gear_left <= '0;
      coef_index <= '0;
      poly <= '0;
      poly_armed <= 1'b0;
      poly_pass_sent <= 1'b0;
      poly_ntt_sent <= 1'b0;
      poly_fft_done <= 1'b0;
      poly_ntt_done <= 1'b0;
      poly_coefs <= '0;
      prefix_row <= '0;
    end else if (clear) begin
      state <= LOAD_IDLE;
      ntt_state <= ISSUE_IDLE;
      read_error <= 1'b0;
      cmd_sent <= 1'b0;
      logn_beat_sent <= 1'b0;
      image_done <= 1'b0;
      absorb_started <= 1'b0;
      spg_step <= '0;
      gear_full <= 1'b0;
      gear_data <= '0;
      gear_left <= '0;
      coef_index <= '0;
      poly <= '0;
      poly_armed <= 1'b0;
      poly_pass_sent <= 1'b0;
      poly_ntt_sent <= 1'b0;
      poly_fft_done <= 1'b0;
      poly_ntt_done <= 1'b0;
      poly_coefs <= '0;
      prefix_row <= '0;
    end else begin
      if (ntt_cmd_valid && ntt_cmd_ready) ntt_state <= ISSUE_WAIT;
      if (ntt_state == ISSUE_WAIT && ntt_done_valid) ntt_state <= ISSUE_DONE;

      unique case (state)
        LOAD_IDLE: begin
          if (start) begin
            read_error <= 1'b0;
            cmd_sent <= 1'b0;
            logn_beat_sent <= 1'b0;
            image_done <= 1'b0;
            absorb_started <= 1'b0;
            spg_step <= '0;
            gear_full <= 1'b0;
            coef_index <= '0;
            poly <= '0;
            poly_armed <= 1'b0;
            poly_coefs <= '0;
            state <= LOAD_IMAGE;
          end
        end

        // image into the sponge, the work memory and the NTT partition
        LOAD_IMAGE: begin
          if (dma_cmd_valid && dma_cmd_ready) cmd_sent <= 1'b1;
          if (spg_cmd_valid && spg_cmd_ready) spg_step <= spg_step + 1'b1;
          if (spg_step == 3'd1 && spg_cmd_done) spg_step <= 3'd2;
          if (spg_step == 3'd3) absorb_started <= 1'b1;
          if (spg_absorb_valid && spg_absorb_ready && !logn_beat_sent) logn_beat_sent <= 1'b1;
          if (spg_step == 3'd3 && spg_cmd_done) spg_step <= 3'd4;
          if (beat_take) begin
            gear_full <= 1'b1;
            gear_data <= dma_beat.data;
            gear_left <= $bits(gear_left)'(dma_beat.bytes >> 1);
            if (dma_beat.err) read_error <= 1'b1;
            if (dma_beat.last) image_done <= 1'b1;
          end
          if (pass_valid && pass_ready) poly_pass_sent <= 1'b1;
          if (ntt_cmd_valid && ntt_cmd_ready) poly_ntt_sent <= 1'b1;
          if (poly_issue) begin
            poly_armed <= 1'b1;
            poly_pass_sent <= 1'b0;
            poly_ntt_sent <= 1'b0;
            poly_fft_done <= 1'b0;
            poly_ntt_done <= 1'b0;
            poly_coefs <= '0;
          end
          if (coef_fire) begin
            gear_data <= gear_data >> RF_COEF_W;
            gear_left <= gear_left - 1'b1;
            if (gear_left == 1) gear_full <= 1'b0;
            coef_index <= coef_index + 1'b1;
            poly_coefs <= poly_coefs + 1'b1;
          end
          if (poly_armed && poly_pass_sent && passes_idle) poly_fft_done <= 1'b1;
          if (poly_armed && ntt_state == ISSUE_DONE) begin
            ntt_state <= ISSUE_IDLE;
            poly_ntt_done <= 1'b1;
          end
          if (poly_armed && poly_fft_done && poly_ntt_done) begin
            poly_armed <= 1'b0;
            poly <= poly + 1'b1;
          end
          if (load_done && spg_step == 3'd4) begin
            spg_step <= '0;
            state <= LOAD_SAVE;
          end
        end

        LOAD_SAVE: begin
          if (spg_cmd_valid && spg_cmd_ready) spg_step <= 3'd1;
          if (spg_state_valid) begin
            prefix_row <= '0;
            state <= LOAD_PREFIX;
          end
        end

        default: begin
          prefix_row <= prefix_row + 1'b1;
          if (done) begin
            gear_data <= '0;
            state <= LOAD_IDLE;
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == LOAD_IDLE);
  a_coef_pair :
  assert property (@(posedge clk) disable iff (!rst_n) coef_fire |-> 32'(poly_coefs) < 32'(n));
  a_prefix_passes_done :
  assert property (@(posedge clk) disable iff (!rst_n) region_valid |-> passes_idle);
`endif

endmodule
