module rf_ntru_ctrl_op #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type prime_t = rf_pkg::rf_prime_t,
    parameter type cmd_t = rf_ntru_pkg::rf_ntru_cmd_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input rf_ntru_solve_pkg::step_e step,
    input logic advance,
    input logic [1:0] wait_count,
    input logic last_prime,
    input logic [3:0] logm_in,
    input logic [3:0] logm_lift,
    input logic lifting,
    input logic poly,
    input rf_ntru_solve_pkg::prime_index_t index,
    input rf_ntru_pkg::row_addr_t plane,

    input rf_ntru_solve_pkg::prime_index_t fg_primes,
    input logic [rf_ntru_pkg::BITS_W-1:0] fg_hi,
    input logic [rf_ntru_pkg::WORDS_W-1:0] dsrc_words,
    input rf_ntru_pkg::row_addr_t dsrc_f,
    input rf_ntru_pkg::row_addr_t dsrc_g,
    input rf_ntru_map_pkg::descent_map_t dmap,
    input logic [rf_ntru_pkg::WORDS_W-1:0] lift_fg_words,
    input rf_ntru_solve_pkg::prime_index_t lift_primes,
    input logic [rf_ntru_pkg::BITS_W-1:0] lift_bits,
    input logic [rf_ntru_pkg::WORDS_W-1:0] anear_words,
    input rf_ntru_pkg::row_addr_t afg_f,
    input rf_ntru_pkg::row_addr_t afg_g,
    // the rows of k belong to the reduction
    /* verilator lint_off UNUSEDSIGNAL */
    input rf_ntru_map_pkg::ascent_map_t amap,
    /* verilator lint_on UNUSEDSIGNAL */
    input rf_ntru_solve_pkg::gcd_row_t gsched,
    input rf_ntru_map_pkg::gcd_map_t gmap,
    input rf_ntru_pkg::row_addr_t gfp,
    input rf_ntru_pkg::row_addr_t ggp,

    // the inverse root is not used, because the inverse transform reads the forward table
    /* verilator lint_off UNUSEDSIGNAL */
    input prime_t prime,
    /* verilator lint_on UNUSEDSIGNAL */

    output cmd_t cmd,
    output rf_ntru_solve_pkg::prime_index_t crt_primes,
    output logic scale_busy
);

  import rf_ntru_pkg::*;
  import rf_ntru_solve_pkg::*;

  // the CRT steps and centering of one block
  row_addr_t crt_base_q;
  row_addr_t crt_p0_q;
  row_addr_t crt_p1_q;
  logic [3:0] crt_logm_q;
  prime_index_t crt_primes_q;
  logic [BITS_W-1:0] crt_bits_q;

  // the prime and its inverse transform scale
  prime_words_t prime_q;
  word_t scale_q;
  logic [3:0] scale_left_q;
  logic scale_run_q;
  logic scale_pending_q;
  logic clear;
  logic mont_valid;
  word_t mont_y;

  logic regen;
  row_addr_t lift_out;
  row_addr_t lift_a;
  row_addr_t lift_b;
  row_addr_t lift_tw;

  assign regen = logm_lift >= 4'd3;
  assign crt_primes = crt_primes_q;
  assign scale_busy = scale_run_q;

  // the lift of F uses g and the rows of F, the lift of G uses f and the rows of G
  assign lift_out = (poly ? amap.out_g : amap.out_f) + plane;
  assign lift_a = poly ? amap.ga : amap.fa;
  assign lift_b = poly ? amap.gb : amap.fb;
  assign lift_tw = regen ? lift_out : amap.tw;

  // core commands of the controller
  always_comb begin
    cmd = '0;
    cmd.prime.p = prime_q.p;
    cmd.prime.p0i = prime_q.p0i;
    cmd.radix = prime_q.radix;
    unique case (step)
      ST_D_TWID: begin
        cmd.op = NTRU_TWIDDLE;
        cmd.logn = 4'(twiddle_logn(32'(logm_in)));
        cmd.tw = dmap.tw;
        cmd.scale = prime_q.root;
      end
      ST_D_RES_F, ST_D_RES_G: begin
        cmd.op = NTRU_RESIDUE;
        cmd.logn = logm_in;
        cmd.a = (step == ST_D_RES_F) ? dsrc_f : dsrc_g;
        cmd.y = dmap.scratch;
        cmd.words = dsrc_words;
      end
      ST_D_FWD_F, ST_D_FWD_G: begin
        cmd.op = NTRU_FWD;
        cmd.logn = logm_in;
        cmd.a = dmap.scratch;
        cmd.tw = dmap.tw;
      end
      ST_D_NORM_F, ST_D_NORM_G: begin
        cmd.op = NTRU_NORM;
        cmd.logn = logm_in;
        cmd.a = dmap.scratch;
        cmd.y = ((step == ST_D_NORM_F) ? dmap.res_f : dmap.res_g) + plane;
      end
      ST_D_INV_F, ST_D_INV_G: begin
        cmd.op = NTRU_INV;
        cmd.logn = logm_in - 4'd1;
        cmd.a = ((step == ST_D_INV_F) ? dmap.res_f : dmap.res_g) + plane;
        cmd.tw = dmap.tw;
        cmd.scale = scale_q;
      end
      ST_C_CRT: begin
        cmd.op = NTRU_CRT;
        cmd.logn = crt_logm_q;
        cmd.a = crt_base_q;
        cmd.y = crt_base_q;
        cmd.b = index[0] ? crt_p1_q : crt_p0_q;
        cmd.tw = index[0] ? crt_p0_q : crt_p1_q;
        cmd.words = WORDS_W'(index);
        cmd.scale = prime_q.crt;
      end
      ST_C_CENTER: begin
        cmd.op = NTRU_CENTER;
        cmd.logn = crt_logm_q;
        cmd.a = crt_base_q;
        cmd.y = crt_base_q;
        cmd.b = crt_primes_q[0] ? crt_p1_q : crt_p0_q;
        cmd.words = WORDS_W'(crt_primes_q);
        cmd.bits = crt_bits_q;
      end
      ST_T_MSUB_F, ST_T_MSUB_G: begin
        cmd.op = NTRU_MSUB;
        cmd.logn = 4'd0;
        cmd.y = (step == ST_T_MSUB_F) ? gfp : ggp;
        cmd.words = gsched.fg_big_words;
        cmd.a = (step == ST_T_MSUB_F) ? gmap.v : gmap.u;
        cmd.words2 = gsched.fg_words;
        cmd.b = gmap.kq;
        cmd.bits = gsched.fg_big_bits;
      end
      ST_L_TWID, ST_L_TWR: begin
        cmd.op = NTRU_TWIDDLE;
        cmd.logn = 4'(twiddle_logn(32'(logm_lift)));
        cmd.tw = (step == ST_L_TWID) ? lift_tw : lift_b;
        cmd.scale = prime_q.root;
      end
      ST_L_RES_P: begin
        cmd.op = NTRU_RESIDUE;
        cmd.logn = logm_lift - 4'd1;
        cmd.a = poly ? amap.gp : amap.fp;
        cmd.y = lift_a;
        cmd.words = WORDS_W'(anear_words);
      end
      ST_L_FWD_P: begin
        cmd.op = NTRU_FWD;
        cmd.logn = logm_lift - 4'd1;
        cmd.a = lift_a;
        cmd.tw = lift_tw;
      end
      ST_L_RES_S: begin
        cmd.op = NTRU_RESIDUE;
        cmd.logn = logm_lift;
        cmd.a = poly ? afg_f : afg_g;
        cmd.y = lift_b;
        cmd.words = lift_fg_words;
      end
      ST_L_FWD_S: begin
        cmd.op = NTRU_FWD;
        cmd.logn = logm_lift;
        cmd.a = lift_b;
        cmd.tw = lift_tw;
      end
      ST_L_LIFT: begin
        cmd.op = NTRU_LIFT;
        cmd.logn = logm_lift;
        cmd.a = lift_a;
        cmd.b = lift_b;
        cmd.y = lift_out;
      end
      ST_L_INV: begin
        cmd.op = NTRU_INV;
        cmd.logn = logm_lift;
        cmd.a = lift_out;
        cmd.tw = regen ? lift_b : amap.tw;
        cmd.scale = scale_q;
      end
      ST_WIPE: begin
        cmd.op   = NTRU_CLEAR;
        cmd.logn = 4'(CFG.max_logn);
      end
      default: ;
    endcase
  end

  // a flush, idle or wipe clears the step state and drops the product in flight with it
  assign clear = flush || step == ST_IDLE || step == ST_WIPE;

  // inverse transform scale R^2 / 2^logm, halved by a montgomery product with 2^-1 R
  rf_ntru_mont u_mont (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(scale_run_q && !scale_pending_q),
      .a(scale_q),
      .b(prime_q.half),
      .p(prime_q.p),
      .p0i(prime_q.p0i),
      .out_valid(mont_valid),
      .y(mont_y)
  );

  // the prime of the step and the scale of its inverse transforms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prime_q <= '0;
      scale_q <= '0;
      scale_left_q <= '0;
      scale_run_q <= 1'b0;
      scale_pending_q <= 1'b0;
      crt_base_q <= '0;
      crt_p0_q <= '0;
      crt_p1_q <= '0;
      crt_logm_q <= '0;
      crt_primes_q <= '0;
      crt_bits_q <= '0;
    end else if (clear) begin
      prime_q <= '0;
      scale_q <= '0;
      scale_left_q <= '0;
      scale_run_q <= 1'b0;
      scale_pending_q <= 1'b0;
      crt_base_q <= '0;
      crt_p0_q <= '0;
      crt_p1_q <= '0;
      crt_logm_q <= '0;
      crt_primes_q <= '0;
      crt_bits_q <= '0;
    end else begin
      if (step inside {ST_D_PRIME, ST_C_PRIME, ST_L_PRIME} && wait_count == 2'd2) begin
        prime_q <= '{
            p: prime.p,
            p0i: prime.p0i,
            radix: prime.radix,
            root: prime.root,
            crt: prime.crt,
            half: prime.half
        };
        if (step != ST_C_PRIME) begin
          scale_q <= prime.r2;
          scale_left_q <= (step == ST_D_PRIME) ? logm_in - 4'd1 : logm_lift;
          scale_run_q <= (step == ST_D_PRIME) ? logm_in != 4'd1 : logm_lift != 4'd0;
          scale_pending_q <= 1'b0;
        end
      end else if (scale_run_q) begin
        if (!scale_pending_q) scale_pending_q <= 1'b1;
        if (mont_valid) begin
          scale_q <= mont_y;
          scale_left_q <= scale_left_q - 4'd1;
          scale_run_q <= scale_left_q != 4'd1;
          scale_pending_q <= 1'b0;
        end
      end

      // the block of the next CRT: f or g of the descent, F or G of the lift
      if (step == ST_D_INV_G && advance && last_prime || step == ST_C_CENTER && advance && !poly && !lifting) begin
        crt_base_q <= (step == ST_D_INV_G) ? dmap.res_f : dmap.res_g;
        crt_p0_q <= dmap.p0;
        crt_p1_q <= dmap.p1;
        crt_logm_q <= logm_in - 4'd1;
        crt_primes_q <= fg_primes;
        crt_bits_q <= fg_hi;
      end
      if (step == ST_L_INV && advance && last_prime) begin
        crt_base_q <= poly ? amap.out_g : amap.out_f;
        crt_p0_q <= poly ? amap.pg0 : amap.pf0;
        crt_p1_q <= poly ? amap.pg1 : amap.pf1;
        crt_logm_q <= logm_lift;
        crt_primes_q <= lift_primes;
        crt_bits_q <= lift_bits;
      end
    end
  end

`ifndef SYNTHESIS
  a_mont_result :
  assert property (@(posedge clk) disable iff (!rst_n) mont_valid |-> scale_run_q && scale_pending_q);
  a_scale_below_p :
  assert property (@(posedge clk) disable iff (!rst_n) step inside {ST_D_INV_F, ST_D_INV_G, ST_L_INV} |-> scale_q < prime_q.p);
  a_crt_primes :
  assert property (@(posedge clk) disable iff (!rst_n) step == ST_C_PRIME |-> crt_primes_q != '0);
`endif

endmodule
