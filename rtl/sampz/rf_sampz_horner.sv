module rf_sampz_horner
  import rf_sampz_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic kill,
    input logic wipe,
    input logic [63:0] exp_coefs[HORNER_STEPS+1],
    input logic [63:0] ccs_fixed,
    input logic in_valid,
    input logic [63:0] in_zz,
    input logic [5:0] in_shift,
    input trial_info_t in_info,
    output logic out_valid,
    output logic out_accept,
    output logic out_call,
    output logic signed [Z_W-1:0] out_z
);

  localparam int unsigned LIMB_W = 16;
  localparam int unsigned LIMBS = 4;
  localparam int unsigned LAST_PASS = HORNER_STEPS + 1;

  typedef struct packed {
    logic [63:0] zz;
    logic [5:0]  shift;
    logic [3:0]  pass;
    trial_info_t info;
  } ctx_t;

  // a circulating value keeps its loop slot, so a new entry must find the slot free
  logic loop_valid;
  logic [63:0] loop_y;
  ctx_t loop_ctx;
  logic take_loop;
  logic issue_valid;
  logic [63:0] issue_y;
  logic [63:0] issue_multiplier;
  ctx_t issue_ctx;

  always_comb begin
    take_loop   = loop_valid && (loop_ctx.pass != 4'(LAST_PASS));
    issue_valid = take_loop || in_valid;
    if (take_loop) begin
      issue_y = loop_y;
      issue_ctx = loop_ctx;
      issue_ctx.pass = loop_ctx.pass + 4'd1;
    end else begin
      issue_y = exp_coefs[0];
      issue_ctx.zz = in_zz;
      issue_ctx.shift = in_shift;
      issue_ctx.pass = 4'd1;
      issue_ctx.info = in_info;
    end
    issue_multiplier = (issue_ctx.pass == 4'(LAST_PASS)) ? ccs_fixed : issue_ctx.zz;
  end

  // 16-bit limb products
  logic [2*LIMB_W-1:0] limb_product_q[LIMBS][LIMBS];
  logic a_valid;
  ctx_t a_ctx;

  // a wipe zeroes the loop data in the cycle after it
  always_ff @(posedge clk) begin
    for (int i = 0; i < LIMBS; i++) begin
      for (int j = 0; j < LIMBS; j++) begin
        limb_product_q[i][j] <= wipe ? '0 : (2 * LIMB_W)'(issue_multiplier[i*LIMB_W+:LIMB_W]) *
          (2 * LIMB_W)'(issue_y[j*LIMB_W+:LIMB_W]);
      end
    end
    a_ctx <= wipe ? '0 : issue_ctx;
  end

  // upper half of the 128-bit product
  logic [127:0] product;
  logic [63:0] b_high;
  logic b_valid;
  ctx_t b_ctx;

  always_comb begin
    product = '0;
    for (int i = 0; i < LIMBS; i++) begin
      for (int j = 0; j < LIMBS; j++) begin
        product = product + (128'(limb_product_q[i][j]) << ((i + j) * LIMB_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    b_high <= wipe ? '0 : product[127:64];
    b_ctx  <= wipe ? '0 : a_ctx;
  end

  // horner step, or the acceptance bound after the last pass
  logic [63:0] c_value;

  always_comb begin
    if (b_ctx.pass == 4'(LAST_PASS)) c_value = ((b_high << 1) - 64'd1) >> b_ctx.shift;
    else c_value = exp_coefs[b_ctx.pass] - b_high;
  end

  always_ff @(posedge clk) begin
    loop_y   <= wipe ? '0 : c_value;
    loop_ctx <= wipe ? '0 : b_ctx;
  end

  // compare with the accept value
  always_ff @(posedge clk) begin
    out_accept <= !wipe && (loop_ctx.info.accept < loop_y);
    out_call <= !wipe && loop_ctx.info.call;
    out_z <= wipe ? '0 : loop_ctx.info.z;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
      loop_valid <= 1'b0;
      out_valid <= 1'b0;
    end else if (kill) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
      loop_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      a_valid <= issue_valid;
      b_valid <= a_valid;
      loop_valid <= b_valid;
      out_valid <= loop_valid && (loop_ctx.pass == 4'(LAST_PASS));
    end
  end

`ifndef SYNTHESIS
  // the 13-cycle start grid keeps entries off the loop slots
  a_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n || kill) !(in_valid && take_loop));
`endif

endmodule
