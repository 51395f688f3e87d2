`timescale 1ns / 1ps

module tb_rf_const
  import rf_pkg::*;
#(
    parameter int unsigned MAX_LOGN = RF_CFG_DEFAULT.max_logn
);

  localparam rf_cfg_t CFG = '{
      sampler_lanes: RF_CFG_DEFAULT.sampler_lanes,
      fp_pipes: RF_CFG_DEFAULT.fp_pipes,
      key_slots: RF_CFG_DEFAULT.key_slots,
      max_logn: MAX_LOGN
  };
  localparam int unsigned PIPES = CFG.fp_pipes;
  localparam int unsigned ADDR_W = RF_CONST_ADDR_W;
  localparam int unsigned PAGE = 1 << RF_CONST_WORD_W;
  localparam int unsigned WINDOW = RF_CONST_PAGES * PAGE;
  localparam int unsigned KG = RF_CW_KG_PAGE * PAGE;
  localparam int unsigned PRIMES = rf_kg_primes(CFG);
  localparam int unsigned LANE_CYCLES = 3000;
  localparam int unsigned NTT_ENTRIES = 1 << CFG.max_logn;
  localparam int unsigned ROWS_END = RF_CW_ROW + RF_CW_ROW_STRIDE * (CFG.max_logn - RF_MIN_LOGN + 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic lock = 1'b0;
  logic wr_valid = 1'b0;
  logic wr_ready;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [31:0] wr_data = '0;
  logic wr_err;
  logic rd_valid = 1'b0;
  logic rd_ready;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [31:0] rd_data;
  logic rd_err;
  logic set_valid = 1'b0;
  logic const_valid;
  logic wipe_regions;
  logic [PIPES-1:0] tw_req_valid = '0;
  logic [PIPES-1:0][10:0] tw_index = '0;
  rf_cplx_t [PIPES-1:0] tw_data;
  logic [1:0] ntt_tw_req_valid = '0;
  logic [1:0] ntt_tw_inverse = '0;
  logic [1:0][9:0] ntt_tw_index = '0;
  logic [1:0][15:0] ntt_tw_data;
  logic [3:0] logn_f = 4'd2;
  logic [3:0] logn_v = 4'd2;
  rf_scalars_t scalars_f;
  rf_scalars_t scalars_v;
  rf_exp_coefs_t exp_coefs;
  rf_cdt_t cdt;
  logic prime_req_valid = 1'b0;
  rf_prime_req_t prime_req = '0;
  rf_prime_t prime_data;
  logic sched_req_valid = 1'b0;
  rf_sched_req_t sched_req = '0;
  rf_sched_t sched_data;
  rf_kg_scalars_t kg_scalars_f;
  rf_kg_cdt_t kg_cdt;

  logic [31:0] image[WINDOW];
  int unsigned errors = 0;
  int unsigned wipes = 0;
  int unsigned accepted = 0;

  always #1.5 clk = ~clk;

  rf_const #(
    .CFG(CFG)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .lock(lock),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .wr_err(wr_err),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .rd_err(rd_err),
    .set_valid(set_valid),
    .const_valid(const_valid),
    .wipe_regions(wipe_regions),
    .tw_req_valid(tw_req_valid),
    .tw_index(tw_index),
    .tw_data(tw_data),
    .ntt_tw_req_valid(ntt_tw_req_valid),
    .ntt_tw_inverse(ntt_tw_inverse),
    .ntt_tw_index(ntt_tw_index),
    .ntt_tw_data(ntt_tw_data),
    .logn_f(logn_f),
    .logn_v(logn_v),
    .scalars_f(scalars_f),
    .scalars_v(scalars_v),
    .exp_coefs(exp_coefs),
    .cdt(cdt),
    .prime_req_valid(prime_req_valid),
    .prime_req(prime_req),
    .prime_data(prime_data),
    .sched_req_valid(sched_req_valid),
    .sched_req(sched_req),
    .sched_data(sched_data),
    .kg_scalars_f(kg_scalars_f),
    .kg_cdt(kg_cdt)
  );

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endtask

  always @(posedge clk) if (rst_n && wipe_regions) wipes++;

  task automatic write_word(int unsigned addr, logic [31:0] data, output logic err);
    @(negedge clk);
    wr_addr = ADDR_W'(addr);
    wr_data = data;
    wr_valid = 1'b1;
    do @(posedge clk); while (!wr_ready);
    err = wr_err;
    if (!err) accepted++;
    @(negedge clk);
    wr_valid = 1'b0;
  endtask

  task automatic read_word(int unsigned addr, output logic [31:0] data, output logic err);
    @(negedge clk);
    rd_addr = ADDR_W'(addr);
    rd_valid = 1'b1;
    do @(posedge clk); while (!rd_ready);
    data = rd_data;
    err = rd_err;
    @(negedge clk);
    rd_valid = 1'b0;
  endtask

  function automatic logic [31:0] expected_word(int unsigned addr);
    return image[addr];
  endfunction

  // page 0 words that belong to an item of the build, the rest discard writes and read zero
  function automatic bit held(int unsigned addr);
    int unsigned offset;
    if (addr >= PAGE) return 1'b1;
    if (addr < RF_CW_ROW) begin
      return addr <= RF_CW_HASH_KQ || (addr >= RF_CW_SIGMA_MAX && addr < RF_CW_EXP_COEF + 2 * RF_CW_EXP_COEFS) ||
             (addr >= RF_CW_CDT && addr < RF_CW_CDT + 3 * RF_CW_CDT_ENTRIES);
    end
    if (addr < ROWS_END) begin
      offset = (addr - RF_CW_ROW) % RF_CW_ROW_STRIDE;
      return offset <= RF_CW_ROW_NINV;
    end
    if (addr >= RF_CW_NTT_TW && addr < RF_CW_NTT_TW + NTT_ENTRIES) return 1'b1;
    if (addr >= RF_CW_NTT_ITW && addr < RF_CW_NTT_ITW + NTT_ENTRIES) return 1'b1;
    return addr >= RF_CW_FFT_TW;
  endfunction

  function automatic logic [63:0] pair(int unsigned addr);
    return {image[addr+1], image[addr]};
  endfunction

  task automatic check_view(rf_scalars_t got, int unsigned logn, string name);
    int unsigned row;
    rf_scalars_t want;
    row = RF_CW_ROW + RF_CW_ROW_STRIDE * (logn - RF_MIN_LOGN);
    want = '0;
    want.q = image[RF_CW_Q][RF_Q_W-1:0];
    want.qinv = image[RF_CW_QINV][15:0];
    want.r2 = image[RF_CW_R2][RF_Q_W-1:0];
    want.barrett = image[RF_CW_BARRETT];
    want.hash_kq = image[RF_CW_HASH_KQ][15:0];
    want.sigma_max = pair(RF_CW_SIGMA_MAX);
    want.inv_2sigma2_max = pair(RF_CW_INV_2SIGMA2_MAX);
    want.inv_ln2 = pair(RF_CW_INV_LN2);
    want.ln2 = pair(RF_CW_LN2);
    want.inv_q = pair(RF_CW_INV_Q);
    want.inv_sigma = pair(row + RF_CW_ROW_INV_SIGMA);
    want.sigma_min = pair(row + RF_CW_ROW_SIGMA_MIN);
    want.bound = image[row+RF_CW_ROW_BOUND];
    want.ninv = image[row+RF_CW_ROW_NINV][RF_Q_W-1:0];
    if (got !== want) fail($sformatf("%s view at logn %0d differs", name, logn));
  endtask

  task automatic check_kg_view(rf_kg_scalars_t got, int unsigned logn);
    int unsigned row;
    rf_kg_scalars_t want;
    row = KG + RF_CW_KG_ROW + RF_CW_KG_ROW_STRIDE * (logn - RF_MIN_LOGN);
    want = '0;
    want.fg_bits = image[row+RF_CW_KG_ROW_FG_BITS][3:0];
    want.fg_big_bits = image[row+RF_CW_KG_ROW_FG_BIG_BITS][3:0];
    want.norm_bound = image[row+RF_CW_KG_ROW_NORM_BOUND];
    want.gs_bound = pair(row + RF_CW_KG_ROW_GS_BOUND);
    want.q_squared = pair(KG + RF_CW_KG_Q_SQUARED);
    want.k_limit = pair(KG + RF_CW_KG_K_LIMIT);
    if (got !== want) fail($sformatf("keygen view at logn %0d differs", logn));
  endtask

  function automatic rf_prime_t prime_entry(int unsigned j);
    int unsigned base;
    logic [7:0][31:0] words;
    base = KG + RF_CW_KG_PRIME + RF_CW_KG_PRIME_STRIDE * j;
    for (int unsigned k = 0; k < 8; k++) words[k] = image[base+k];
    return rf_prime_t'(words);
  endfunction

  function automatic rf_sched_t sched_entry(int unsigned logn, int unsigned depth);
    int unsigned base;
    logic [RF_CW_KG_SCHED_WORDS-1:0][31:0] words;
    base = KG + RF_CW_KG_SCHED + RF_CW_KG_SCHED_LOGN_STRIDE * (logn - RF_MIN_LOGN) + RF_CW_KG_SCHED_STRIDE * depth;
    for (int unsigned k = 0; k < RF_CW_KG_SCHED_WORDS; k++) words[k] = image[base+k];
    return rf_sched_t'(words);
  endfunction

  // random lookups on every lane, compared two cycles later
  task automatic run_lanes();
    logic [PIPES-1:0] fft_sent[3];
    logic [PIPES-1:0][10:0] fft_index[3];
    logic [1:0] ntt_sent[3];
    logic [1:0] ntt_inverse[3];
    logic [1:0][9:0] ntt_index[3];
    logic prime_sent[3];
    int unsigned prime_index[3];
    logic sched_sent[3];
    int unsigned sched_depth[3];
    int unsigned lookups = 0;
    int unsigned first;
    bit same;
    for (int k = 0; k < 3; k++) begin
      fft_sent[k] = '0;
      ntt_sent[k] = '0;
      fft_index[k] = '0;
      ntt_index[k] = '0;
      ntt_inverse[k] = '0;
      prime_sent[k] = 1'b0;
      prime_index[k] = 0;
      sched_sent[k] = 1'b0;
      sched_depth[k] = 0;
    end
    for (int unsigned c = 0; c < LANE_CYCLES + 2; c++) begin
      @(negedge clk);
      // the pipes read one entry or neighbouring entries, as a butterfly pass does
      first = $urandom_range(1022);
      same = 1'($urandom_range(1));
      for (int unsigned p = 0; p < PIPES; p++) begin
        tw_req_valid[p] = (c < LANE_CYCLES) && ($urandom_range(4) != 0);
        tw_index[p] = 11'(same ? first : first + p);
      end
      for (int unsigned l = 0; l < 2; l++) begin
        ntt_tw_req_valid[l] = (c < LANE_CYCLES) && ($urandom_range(4) != 0);
        ntt_tw_inverse[l] = 1'($urandom_range(1));
        ntt_tw_index[l] = 10'($urandom_range(NTT_ENTRIES - 1));
      end
      prime_req_valid = (c < LANE_CYCLES) && ($urandom_range(4) != 0);
      prime_req.index = $bits(prime_req.index)'($urandom_range(PRIMES - 1));
      sched_req_valid = (c < LANE_CYCLES) && ($urandom_range(4) != 0);
      sched_req.depth = $bits(sched_req.depth)'($urandom_range(32'(logn_f)));
      fft_sent[2] = fft_sent[1];
      fft_index[2] = fft_index[1];
      ntt_sent[2] = ntt_sent[1];
      ntt_index[2] = ntt_index[1];
      ntt_inverse[2] = ntt_inverse[1];
      prime_sent[2] = prime_sent[1];
      prime_index[2] = prime_index[1];
      prime_sent[1] = prime_sent[0];
      prime_index[1] = prime_index[0];
      sched_sent[2] = sched_sent[1];
      sched_depth[2] = sched_depth[1];
      sched_sent[1] = sched_sent[0];
      sched_depth[1] = sched_depth[0];
      fft_sent[1] = fft_sent[0];
      fft_index[1] = fft_index[0];
      ntt_sent[1] = ntt_sent[0];
      ntt_index[1] = ntt_index[0];
      ntt_inverse[1] = ntt_inverse[0];
      // requests made two cycles ago must show now
      for (int unsigned p = 0; p < PIPES; p++) begin
        if (fft_sent[2][p]) begin
          int unsigned base;
          base = RF_CW_FFT_TW + 4 * fft_index[2][p];
          lookups++;
          if (tw_data[p].re !== pair(base) || tw_data[p].im !== pair(base + 2)) begin
            fail($sformatf("fft lane %0d entry %0d: got %h %h", p, fft_index[2][p], tw_data[p].re,
                           tw_data[p].im));
          end
        end
      end
      for (int unsigned l = 0; l < 2; l++) begin
        if (ntt_sent[2][l]) begin
          int unsigned addr;
          addr = (ntt_inverse[2][l] ? RF_CW_NTT_ITW : RF_CW_NTT_TW) + ntt_index[2][l];
          lookups++;
          if (ntt_tw_data[l] !== image[addr][15:0]) begin
            fail($sformatf("ntt lane %0d entry %0d inverse %0d: got %0d expected %0d", l,
                           ntt_index[2][l], ntt_inverse[2][l], ntt_tw_data[l], image[addr][15:0]));
          end
        end
      end
      if (prime_sent[2]) begin
        lookups++;
        if (prime_data !== prime_entry(prime_index[2])) begin
          fail($sformatf("prime lane entry %0d: got %h", prime_index[2], prime_data));
        end
      end
      if (sched_sent[2]) begin
        lookups++;
        if (sched_data !== sched_entry(logn_f, sched_depth[2])) begin
          fail($sformatf("schedule lane logn %0d depth %0d: got %h", logn_f, sched_depth[2], sched_data));
        end
      end
      sched_sent[0] = sched_req_valid;
      sched_depth[0] = 32'(sched_req.depth);
      prime_sent[0] = prime_req_valid;
      prime_index[0] = 32'(prime_req.index);
      fft_sent[0] = tw_req_valid;
      fft_index[0] = tw_index;
      ntt_sent[0] = ntt_tw_req_valid;
      ntt_index[0] = ntt_tw_index;
      ntt_inverse[0] = ntt_tw_inverse;
    end
    @(negedge clk);
    tw_req_valid = '0;
    ntt_tw_req_valid = '0;
    prime_req_valid = 1'b0;
    sched_req_valid = 1'b0;
    $display("twiddle lanes: %0d lookups checked", lookups);
  endtask

  initial begin
    int fd;
    int unsigned addr;
    logic [31:0] value;
    logic [31:0] got;
    logic err;
    int unsigned written = 0;
    string path;

    for (int unsigned a = 0; a < WINDOW; a++) image[a] = '0;
    void'($urandom(7));
    if (!$value$plusargs("image=%s", path)) path = "image.txt";

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (const_valid) fail("constants valid after reset");

    // image written through the window
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED rf_const: cannot open %s", path);
    while ($fscanf(fd, "%h %h", addr, value) == 2) begin
      if (held(addr)) image[addr] = value;
      write_word(addr, value, err);
      if (err) fail($sformatf("write of word %0d returned an error", addr));
      written++;
    end
    $fclose(fd);
    if (written < (CFG.max_logn == 10 ? 9000 : 7900)) fail($sformatf("image holds only %0d words", written));
    repeat (2) @(posedge clk);
    if (wipes != accepted) fail($sformatf("%0d region wipes for %0d writes", wipes, accepted));

    // constant-valid flag
    @(negedge clk);
    set_valid = 1'b1;
    @(negedge clk);
    set_valid = 1'b0;
    if (!const_valid) fail("set_valid did not set the flag");
    write_word(RF_CW_HASH_KQ, image[RF_CW_HASH_KQ], err);
    @(negedge clk);
    if (const_valid) fail("a window write left the flag set");
    set_valid = 1'b1;
    @(negedge clk);
    set_valid = 1'b0;

    // read back
    for (int unsigned a = 0; a < WINDOW; a++) begin
      if (a >= RF_CW_FFT_TW && a < PAGE && $urandom_range(3) != 0) continue;
      if (a >= KG + RF_CW_KG_PRIME && $urandom_range(3) != 0) continue;
      read_word(a, got, err);
      if (err) fail($sformatf("read of word %0d returned an error", a));
      if (got !== expected_word(a)) begin
        fail($sformatf("word %0d reads %h, written %h", a, got, expected_word(a)));
      end
    end

    // scalar views and tables
    for (int unsigned f = RF_MIN_LOGN; f <= CFG.max_logn; f++) begin
      @(negedge clk);
      logn_f = 4'(f);
      logn_v = 4'(CFG.max_logn + RF_MIN_LOGN - f);
      @(negedge clk);
      @(negedge clk);
      check_view(scalars_f, f, "F");
      check_view(scalars_v, CFG.max_logn + RF_MIN_LOGN - f, "V");
      check_kg_view(kg_scalars_f, f);
    end
    for (int unsigned k = 0; k < RF_CW_KG_CDT_ENTRIES; k++) begin
      if (kg_cdt[k] !== 63'(pair(KG + RF_CW_KG_CDT + 2 * k))) fail($sformatf("keygen cdt entry %0d", k));
    end
    for (int unsigned k = 0; k < RF_CW_EXP_COEFS; k++) begin
      if (exp_coefs[k] !== pair(RF_CW_EXP_COEF + 2 * k)) fail($sformatf("exp coefficient %0d", k));
    end
    for (int unsigned k = 0; k < RF_CW_CDT_ENTRIES; k++) begin
      if (cdt[k] !== {image[RF_CW_CDT+3*k+2][7:0], image[RF_CW_CDT+3*k+1], image[RF_CW_CDT+3*k]}) begin
        fail($sformatf("cdt entry %0d", k));
      end
    end

    // lookups while a job holds the lock
    @(negedge clk);
    lock = 1'b1;
    run_lanes();

    // locked window refuses writes and reads and keeps its contents
    begin
      int unsigned wipes_before;
      wipes_before = wipes;
      write_word(RF_CW_Q, 32'h1234, err);
      if (!err) fail("locked write accepted");
      write_word(RF_CW_FFT_TW + 5, 32'hDEAD_BEEF, err);
      if (!err) fail("locked table write accepted");
      write_word(KG + RF_CW_KG_PRIME + 9, 32'hDEAD_BEEF, err);
      if (!err) fail("locked prime write accepted");
      write_word(KG + RF_CW_KG_ROW + RF_CW_KG_ROW_NORM_BOUND, 32'hDEAD_BEEF, err);
      if (!err) fail("locked keygen row write accepted");
      read_word(RF_CW_Q, got, err);
      if (!err) fail("locked read accepted");
      @(negedge clk);
      if (!const_valid) fail("locked write cleared the flag");
      if (wipes != wipes_before) fail("locked write wiped the regions");
      lock = 1'b0;
      read_word(RF_CW_Q, got, err);
      if (err || got !== image[RF_CW_Q]) fail("q changed by a locked write");
      read_word(RF_CW_FFT_TW + 5, got, err);
      if (err || got !== image[RF_CW_FFT_TW+5]) fail("twiddle changed by a locked write");
    end

    // one table word rewritten, its neighbours kept
    write_word(RF_CW_FFT_TW + 4 * 77 + 1, 32'hCAFE_F00D, err);
    image[RF_CW_FFT_TW+4*77+1] = 32'hCAFE_F00D;
    write_word(RF_CW_NTT_ITW + 300, 32'h0000_1111, err);
    image[RF_CW_NTT_ITW+300] = 32'h0000_1111;
    for (int unsigned a = RF_CW_FFT_TW + 4 * 77; a < RF_CW_FFT_TW + 4 * 78; a++) begin
      read_word(a, got, err);
      if (got !== image[a]) fail($sformatf("word %0d reads %h after a neighbour write", a, got));
    end
    read_word(RF_CW_NTT_TW + 300, got, err);
    if (got !== image[RF_CW_NTT_TW+300]) fail("forward twiddle changed by an inverse write");
    read_word(RF_CW_NTT_ITW + 300, got, err);
    if (got !== image[RF_CW_NTT_ITW+300]) fail("inverse twiddle write lost");
    if (const_valid) fail("flag still set after table writes");

    // one prime word rewritten, the rest of its entry kept
    begin
      int unsigned entry;
      entry = KG + RF_CW_KG_PRIME + RF_CW_KG_PRIME_STRIDE * (PRIMES - 3);
      write_word(entry + RF_CW_KG_PRIME_ROOT, 32'h7FFF_FFFF, err);
      image[entry+RF_CW_KG_PRIME_ROOT] = 32'h7FFF_FFFF;
      write_word(entry + RF_CW_KG_PRIME_P0I, 32'hFFFF_FFFF, err);
      image[entry+RF_CW_KG_PRIME_P0I] = 32'hFFFF_FFFF;
      for (int unsigned a = entry; a < entry + RF_CW_KG_PRIME_STRIDE; a++) begin
        read_word(a, got, err);
        if (got !== image[a]) fail($sformatf("prime word %0d reads %h after a neighbour write", a - KG, got));
      end
    end

    // bits outside a field and words outside the keygen tables read as zero
    begin
      int unsigned row;
      int unsigned entry;
      int unsigned sched;
      int unsigned outside[8];
      row = KG + RF_CW_KG_ROW + RF_CW_KG_ROW_STRIDE * 3;
      entry = KG + RF_CW_KG_PRIME + RF_CW_KG_PRIME_STRIDE * 7;
      sched = KG + RF_CW_KG_SCHED + RF_CW_KG_SCHED_LOGN_STRIDE;
      write_word(row + RF_CW_KG_ROW_FG_BITS, 32'hFFFF_FFF6, err);
      image[row+RF_CW_KG_ROW_FG_BITS] = 32'h6;
      write_word(entry + RF_CW_KG_PRIME_P, 32'hFFFF_FFFF, err);
      image[entry+RF_CW_KG_PRIME_P] = 32'h7FFF_FFFF;
      write_word(KG + RF_CW_KG_CDT + 1, 32'hFFFF_FFFF, err);
      image[KG+RF_CW_KG_CDT+1] = 32'h7FFF_FFFF;
      // logn 3 has depths 0 to 3, so depth 4 and word 6 of a row are outside
      outside = '{row + 3, sched + 6, sched + RF_CW_KG_SCHED_STRIDE * 4, KG + 2 * RF_CW_KG_CDT_ENTRIES,
                  KG + RF_CW_KG_PRIME + RF_CW_KG_PRIME_STRIDE * PRIMES, KG + RF_CW_KG_SCHED - 1,
                  KG + RF_CW_KG_SHARED_WORDS, KG + PAGE - 1};
      foreach (outside[i]) begin
        write_word(outside[i], 32'hFFFF_FFFF, err);
        if (err) fail($sformatf("write of unused word %0d refused", outside[i] - KG));
      end
      read_word(row + RF_CW_KG_ROW_FG_BITS, got, err);
      if (got !== 32'h6) fail($sformatf("keygen bit width reads %h", got));
      read_word(entry + RF_CW_KG_PRIME_P, got, err);
      if (got !== 32'h7FFF_FFFF) fail($sformatf("prime reads %h", got));
      read_word(KG + RF_CW_KG_CDT + 1, got, err);
      if (got !== 32'h7FFF_FFFF) fail($sformatf("keygen table high word reads %h", got));
      foreach (outside[i]) begin
        read_word(outside[i], got, err);
        if (got !== '0) fail($sformatf("unused word %0d reads %h", outside[i] - KG, got));
      end
      // the same word index on page 0 keeps its own value
      read_word(RF_CW_KG_PRIME + RF_CW_KG_PRIME_STRIDE * 7, got, err);
      if (got !== image[RF_CW_KG_PRIME+RF_CW_KG_PRIME_STRIDE*7]) fail("page 0 word changed by a page 1 write");
      @(negedge clk);
      set_valid = 1'b1;
      @(negedge clk);
      set_valid = 1'b0;
      @(negedge clk);
      @(negedge clk);
      check_kg_view(kg_scalars_f, CFG.max_logn);
      logn_f = 4'd5;
      @(negedge clk);
      @(negedge clk);
      check_kg_view(kg_scalars_f, 5);
    end

    // words past the tables of page 0 read zero before and after a write
    begin
      int unsigned candidates[$];
      bit outside[int unsigned];
      int unsigned wipes_before;
      // probes inside the tables of the build are dropped, so at MAX_LOGN 10 words 1535 and 2559 are read as twiddles
      candidates = '{RF_CW_NTT_TW + NTT_ENTRIES, RF_CW_NTT_ITW + NTT_ENTRIES, 511, 1024, 1100, 1535, 2048, 2300, 2559,
                     2560, RF_CW_FFT_TW - 1, ROWS_END, ROWS_END + RF_CW_ROW_NINV, ROWS_END - 1, RF_CW_HASH_KQ + 1,
                     RF_CW_EXP_COEF + 2 * RF_CW_EXP_COEFS, RF_CW_CDT - 1, RF_CW_CDT + 3 * RF_CW_CDT_ENTRIES,
                     RF_CW_ROW - 1, RF_CW_ROW + RF_CW_ROW_NINV + 1};
      for (int k = 0; k < 8; k++) begin
        candidates.push_back($urandom_range(RF_CW_NTT_TW + NTT_ENTRIES, RF_CW_NTT_ITW - 1));
        candidates.push_back($urandom_range(RF_CW_NTT_ITW + NTT_ENTRIES, RF_CW_FFT_TW - 1));
        candidates.push_back($urandom_range(ROWS_END, RF_CW_NTT_TW - 1));
      end
      foreach (candidates[i]) if (!held(candidates[i])) outside[candidates[i]] = 1'b1;
      if (outside.num() < 20) fail($sformatf("only %0d words outside the tables to probe", outside.num()));
      foreach (outside[a]) begin
        read_word(a, got, err);
        if (err || got !== '0) fail($sformatf("word %0d past a table reads %h (error %0b)", a, got, err));
        @(negedge clk);
        set_valid = 1'b1;
        @(negedge clk);
        set_valid = 1'b0;
        wipes_before = wipes;
        write_word(a, 32'h0000_5A5A, err);
        if (err) fail($sformatf("write of word %0d past a table refused", a));
        repeat (2) @(posedge clk);
        if (const_valid) fail($sformatf("write of word %0d past a table left the flag set", a));
        if (wipes != wipes_before + 1) begin
          fail($sformatf("write of word %0d past a table made %0d region wipes", a, wipes - wipes_before));
        end
        read_word(a, got, err);
        if (err || got !== '0) fail($sformatf("word %0d past a table reads %h after a write", a, got));
      end

      // every NTT twiddle keeps its value
      for (int unsigned k = 0; k < NTT_ENTRIES; k++) begin
        read_word(RF_CW_NTT_TW + k, got, err);
        if (err || got !== image[RF_CW_NTT_TW+k]) fail($sformatf("NTT_TW[%0d] reads %h", k, got));
        read_word(RF_CW_NTT_ITW + k, got, err);
        if (err || got !== image[RF_CW_NTT_ITW+k]) fail($sformatf("NTT_ITW[%0d] reads %h", k, got));
      end
      read_word(RF_CW_FFT_TW, got, err);
      if (err || got !== image[RF_CW_FFT_TW]) fail($sformatf("first FFT twiddle word reads %h", got));
      $display("page 0: %0d words past the tables probed", outside.num());
    end

    @(negedge clk);
    set_valid = 1'b1;
    @(negedge clk);
    set_valid = 1'b0;
    lock = 1'b1;
    run_lanes();

    if (errors != 0) $fatal(1, "TEST FAILED rf_const: %0d errors", errors);
    $display("TEST PASSED rf_const: %0d words written and read back", written);
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "TEST FAILED rf_const: timeout");
  end

endmodule
