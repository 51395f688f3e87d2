module rf_const #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type prime_req_t = rf_pkg::rf_prime_req_t,
    parameter type prime_t = rf_pkg::rf_prime_t,
    parameter type sched_req_t = rf_pkg::rf_sched_req_t,
    parameter type sched_t = rf_pkg::rf_sched_t
) (
    input logic clk,
    input logic rst_n,
    input logic lock,

    input logic wr_valid,
    output logic wr_ready,
    input logic [rf_pkg::RF_CONST_ADDR_W-1:0] wr_addr,
    input logic [31:0] wr_data,
    output logic wr_err,

    input logic rd_valid,
    output logic rd_ready,
    input logic [rf_pkg::RF_CONST_ADDR_W-1:0] rd_addr,
    output logic [31:0] rd_data,
    output logic rd_err,

    input  logic set_valid,
    output logic const_valid,
    output logic wipe_regions,

    input logic [CFG.fp_pipes-1:0] tw_req_valid,
    input logic [CFG.fp_pipes-1:0][10:0] tw_index,
    output rf_pkg::rf_cplx_t [CFG.fp_pipes-1:0] tw_data,

    input logic [1:0] ntt_tw_req_valid,
    input logic [1:0] ntt_tw_inverse,
    input logic [1:0][9:0] ntt_tw_index,
    output logic [1:0][15:0] ntt_tw_data,

    input logic [3:0] logn_f,
    input logic [3:0] logn_v,
    output rf_pkg::rf_scalars_t scalars_f,
    output rf_pkg::rf_scalars_t scalars_v,
    output rf_pkg::rf_exp_coefs_t exp_coefs,
    output rf_pkg::rf_cdt_t cdt,

    input logic prime_req_valid,
    input prime_req_t prime_req,
    output prime_t prime_data,
    input logic sched_req_valid,
    input sched_req_t sched_req,
    output sched_t sched_data,
    output rf_pkg::rf_kg_scalars_t kg_scalars_f,
    output rf_pkg::rf_kg_cdt_t kg_cdt
);

  import rf_pkg::*;

  localparam int unsigned ADDR_W = RF_CONST_ADDR_W;
  localparam int unsigned PIPES = CFG.fp_pipes;
  localparam int unsigned NTT_LANES = 2;
  localparam int unsigned TW_ENTRIES = 1024;
  localparam int unsigned TW_ADDR_W = $clog2(TW_ENTRIES);
  localparam int unsigned NTT_ENTRIES = 2 ** CFG.max_logn;
  localparam int unsigned NTT_ADDR_W = $clog2(NTT_ENTRIES);
  localparam int unsigned SHARED_WORDS = RF_CW_ROW;
  localparam int unsigned ROWS = CFG.max_logn - RF_MIN_LOGN + 1;
  localparam int unsigned ROW_WORDS = 6;
  localparam int unsigned CDT_STRIDE = 3;
  localparam int unsigned KG_SHARED_WORDS = RF_CW_KG_SHARED_WORDS;
  localparam int unsigned KG_ROW_WORDS = 6;
  localparam int unsigned PRIMES = rf_kg_primes(CFG);
  localparam int unsigned PRIME_WORDS = RF_CW_KG_PRIME_STRIDE;
  localparam int unsigned PRIME_ADDR_W = $clog2(PRIMES);
  localparam int unsigned SCHED_WORDS = RF_CW_KG_SCHED_WORDS;
  localparam int unsigned SCHED_ROWS = ROWS << RF_KG_DEPTH_W;
  localparam int unsigned SCHED_ADDR_W = $clog2(SCHED_ROWS);

  typedef logic [ADDR_W-1:0] addr_t;

  // bits kept per shared word, the rest read back as zero
  function automatic logic [31:0] shared_mask(int unsigned word);
    if (word == RF_CW_Q || word == RF_CW_R2) return 32'(2 ** RF_Q_W - 1);
    if (word == RF_CW_QINV || word == RF_CW_HASH_KQ) return 32'h0000_FFFF;
    if (word == RF_CW_BARRETT) return 32'hFFFF_FFFF;
    if (word >= RF_CW_SIGMA_MAX && word < RF_CW_EXP_COEF) return 32'hFFFF_FFFF;
    if (word >= RF_CW_EXP_COEF && word < RF_CW_EXP_COEF + 2 * RF_CW_EXP_COEFS) return 32'hFFFF_FFFF;
    if (word >= RF_CW_CDT && word < RF_CW_CDT + CDT_STRIDE * RF_CW_CDT_ENTRIES) begin
      return ((word - RF_CW_CDT) % CDT_STRIDE == CDT_STRIDE - 1) ? 32'h0000_00FF : 32'hFFFF_FFFF;
    end
    return '0;
  endfunction

  function automatic logic [31:0] row_mask(int unsigned word);
    if (word == RF_CW_ROW_NINV) return 32'(2 ** RF_Q_W - 1);
    return 32'hFFFF_FFFF;
  endfunction

  // keygen table entries are 63 bits wide
  function automatic logic [31:0] kg_shared_mask(int unsigned word);
    if (word < RF_CW_KG_CDT + 2 * RF_CW_KG_CDT_ENTRIES) return word[0] ? 32'h7FFF_FFFF : 32'hFFFF_FFFF;
    if (word >= RF_CW_KG_Q_SQUARED && word < RF_CW_KG_SHARED_WORDS) return 32'hFFFF_FFFF;
    return '0;
  endfunction

  function automatic logic [31:0] prime_mask(logic [2:0] part);
    return (32'(part) == RF_CW_KG_PRIME_P0I) ? 32'hFFFF_FFFF : 32'(2 ** RF_KG_PRIME_W - 1);
  endfunction

  function automatic logic [31:0] kg_row_mask(int unsigned word);
    if (word == RF_CW_KG_ROW_FG_BITS || word == RF_CW_KG_ROW_FG_BIG_BITS) return 32'h0000_000F;
    if (word == RF_CW_KG_ROW_NORM_BOUND) return 32'hFFFF_FFFF;
    if (word == RF_CW_KG_ROW_GS_BOUND || word == RF_CW_KG_ROW_GS_BOUND + 1) return 32'hFFFF_FFFF;
    return '0;
  endfunction

  // address decode

  typedef enum logic [3:0] {
    AREA_NONE,
    AREA_SHARED,
    AREA_ROW,
    AREA_NTT,
    AREA_FFT,
    AREA_KG_SHARED,
    AREA_KG_ROW,
    AREA_SCHED,
    AREA_PRIME
  } area_e;

  typedef struct packed {
    area_e area;
    logic [6:0] word;
    logic [3:0] row;
    logic [TW_ADDR_W-1:0] entry;
    logic [2:0] part;
  } target_t;

  function automatic target_t decode_kg(logic [RF_CONST_WORD_W-1:0] word);
    target_t t;
    int unsigned offset;
    t = '0;
    t.area = AREA_NONE;
    if (32'(word) < KG_SHARED_WORDS) begin
      if (kg_shared_mask(32'(word)) != '0) begin
        t.area = AREA_KG_SHARED;
        t.word = word[6:0];
      end
    end else if (32'(word) >= RF_CW_KG_ROW &&
                 32'(word) < RF_CW_KG_ROW + RF_CW_KG_ROW_STRIDE * ROWS) begin
      offset = 32'(word) - RF_CW_KG_ROW;
      if (kg_row_mask(32'(offset[2:0])) != '0) begin
        t.area = AREA_KG_ROW;
        t.row  = offset[6:3];
        t.word = 7'(offset[2:0]);
      end
    end else if (32'(word) >= RF_CW_KG_SCHED &&
                 32'(word) < RF_CW_KG_SCHED + RF_CW_KG_SCHED_LOGN_STRIDE * ROWS) begin
      // depths 0 to logn of each logn, word 7:3 of the offset naming the depth
      offset = 32'(word) - RF_CW_KG_SCHED;
      if (32'(offset[2:0]) < SCHED_WORDS && 32'(offset[6:3]) <= 32'(offset[10:7]) + RF_MIN_LOGN) begin
        t.area  = AREA_SCHED;
        t.entry = TW_ADDR_W'(offset[10:3]);
        t.part  = offset[2:0];
      end
    end else if (32'(word) >= RF_CW_KG_PRIME &&
                 32'(word) < RF_CW_KG_PRIME + RF_CW_KG_PRIME_STRIDE * PRIMES) begin
      offset = 32'(word) - RF_CW_KG_PRIME;
      if (32'(offset[2:0]) < PRIME_WORDS) begin
        t.area  = AREA_PRIME;
        t.entry = TW_ADDR_W'(offset >> 3);
        t.part  = offset[2:0];
      end
    end
    return t;
  endfunction

  function automatic target_t decode(addr_t full);
    target_t t;
    int unsigned offset;
    logic [RF_CONST_WORD_W-1:0] addr;
    addr = full[RF_CONST_WORD_W-1:0];
    t = '0;
    t.area = AREA_NONE;
    if (full[ADDR_W-1:RF_CONST_WORD_W] == RF_CONST_PAGE_W'(RF_CW_KG_PAGE)) begin
      t = decode_kg(addr);
    end else if (32'(addr) < SHARED_WORDS) begin
      t.area = AREA_SHARED;
      t.word = addr[6:0];
    end else if (32'(addr) < RF_CW_ROW + RF_CW_ROW_STRIDE * ROWS) begin
      offset = 32'(addr) - RF_CW_ROW;
      if (32'(offset[3:0]) < ROW_WORDS) begin
        t.area = AREA_ROW;
        t.row  = offset[7:4];
        t.word = 7'(offset[3:0]);
      end
    end else if (32'(addr) >= RF_CW_NTT_TW && 32'(addr) < RF_CW_NTT_TW + NTT_ENTRIES) begin
      t.area  = AREA_NTT;
      offset  = 32'(addr) - RF_CW_NTT_TW;
      t.entry = TW_ADDR_W'(offset);
      t.part  = 3'd0;
    end else if (32'(addr) >= RF_CW_NTT_ITW && 32'(addr) < RF_CW_NTT_ITW + NTT_ENTRIES) begin
      t.area  = AREA_NTT;
      offset  = 32'(addr) - RF_CW_NTT_ITW;
      t.entry = TW_ADDR_W'(offset);
      t.part  = 3'd1;
    end else if (32'(addr) >= RF_CW_FFT_TW) begin
      t.area  = AREA_FFT;
      offset  = 32'(addr) - RF_CW_FFT_TW;
      t.entry = TW_ADDR_W'(offset >> 2);
      t.part  = 3'(offset[1:0]);
    end
    return t;
  endfunction

  // table areas are read and merged through their RAMs, scalar areas complete at once
  function automatic logic in_ram(area_e area);
    return area inside {AREA_NTT, AREA_FFT, AREA_SCHED, AREA_PRIME};
  endfunction

  // host access sequence

  typedef enum logic [2:0] {
    HOST_IDLE,
    HOST_MERGE,
    HOST_WRITE,
    HOST_FETCH,
    HOST_REPLY
  } host_e;

  host_e host;
  target_t wr_target;
  target_t rd_target;
  area_e held_area;
  logic [TW_ADDR_W-1:0] held_entry;
  logic [2:0] held_part;
  logic [31:0] held_data;
  logic [63:0] merged;
  logic [31:0] reply;
  logic fft_busy;
  logic ntt_busy;
  logic prime_busy;
  logic sched_busy;
  logic port_free;
  logic host_ram_read;
  logic host_ram_write;
  logic write_now;

  assign wr_target  = decode(wr_addr);
  assign rd_target  = decode(rd_addr);
  assign fft_busy   = |tw_req_valid;
  assign ntt_busy   = |ntt_tw_req_valid;
  assign prime_busy = prime_req_valid;
  assign sched_busy = sched_req_valid;

  function automatic logic area_free(area_e area);
    if (area == AREA_FFT) return !fft_busy;
    if (area == AREA_PRIME) return !prime_busy;
    if (area == AREA_SCHED) return !sched_busy;
    return !ntt_busy;
  endfunction

  always_comb begin
    port_free = 1'b1;
    if (host == HOST_IDLE) begin
      port_free = area_free(wr_valid ? wr_target.area : rd_target.area);
    end else begin
      port_free = area_free(held_area);
    end
  end

  // table reads and writes never share a cycle with a twiddle lookup of the same table
  always_comb begin
    wr_ready = 1'b0;
    wr_err = 1'b0;
    rd_ready = 1'b0;
    rd_err = 1'b0;
    rd_data = '0;
    write_now = 1'b0;
    host_ram_read = 1'b0;
    host_ram_write = 1'b0;
    unique case (host)
      HOST_IDLE: begin
        if (wr_valid) begin
          if (lock) begin
            wr_ready = 1'b1;
            wr_err   = 1'b1;
          end else if (in_ram(wr_target.area)) begin
            host_ram_read = port_free;
          end else begin
            wr_ready  = 1'b1;
            write_now = 1'b1;
          end
        end else if (rd_valid) begin
          if (lock) begin
            rd_ready = 1'b1;
            rd_err   = 1'b1;
          end else if (in_ram(rd_target.area)) begin
            host_ram_read = port_free;
          end else begin
            rd_ready = 1'b1;
            rd_data  = reply;
          end
        end
      end
      HOST_WRITE: begin
        host_ram_write = port_free;
        wr_ready = port_free;
        write_now = port_free;
      end
      HOST_REPLY: begin
        rd_ready = 1'b1;
        rd_data  = held_data;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host <= HOST_IDLE;
    end else begin
      unique case (host)
        HOST_IDLE: begin
          if (host_ram_read) host <= wr_valid ? HOST_MERGE : HOST_FETCH;
        end
        HOST_MERGE: host <= HOST_WRITE;
        HOST_WRITE: if (port_free) host <= HOST_IDLE;
        HOST_FETCH: host <= HOST_REPLY;
        HOST_REPLY: if (rd_valid) host <= HOST_IDLE;
        default: host <= HOST_IDLE;
      endcase
    end
  end

  logic [63:0] host_rdata;
  logic [63:0] merge_word;
  typedef logic [PRIME_WORDS-1:0][31:0] prime_row_t;
  typedef logic [SCHED_WORDS-1:0][31:0] sched_row_t;

  prime_row_t prime_rdata;
  prime_row_t prime_merged;
  sched_row_t sched_rdata;
  sched_row_t sched_merged;
  logic prime_pending;
  logic sched_pending;
  logic host_prime;
  logic host_sched;

  // the new word replaces its half of the entry read back
  always_comb begin
    if (held_area == AREA_NTT) begin
      merge_word = held_part[0] ? {32'd0, held_data[15:0], host_rdata[15:0]} :
        {32'd0, host_rdata[31:16], held_data[15:0]};
    end else begin
      merge_word = held_part[0] ? {held_data, host_rdata[31:0]} : {host_rdata[63:32], held_data};
    end
  end

  always_ff @(posedge clk) begin
    if (host == HOST_IDLE && host_ram_read) begin
      held_area  <= wr_valid ? wr_target.area : rd_target.area;
      held_entry <= wr_valid ? wr_target.entry : rd_target.entry;
      held_part  <= wr_valid ? wr_target.part : rd_target.part;
      held_data  <= wr_data;
    end
    if (host == HOST_MERGE) begin
      merged <= merge_word;
      for (int unsigned k = 0; k < PRIME_WORDS; k++) begin
        prime_merged[k] <= (3'(k) == held_part) ? held_data & prime_mask(held_part) : prime_rdata[k];
      end
      for (int unsigned k = 0; k < SCHED_WORDS; k++) begin
        sched_merged[k] <= (3'(k) == held_part) ? held_data : sched_rdata[k];
      end
    end
    if (host == HOST_FETCH) begin
      if (held_area == AREA_PRIME) held_data <= prime_rdata[held_part];
      else if (held_area == AREA_SCHED) held_data <= sched_rdata[held_part];
      else if (held_area == AREA_NTT)
        held_data <= held_part[0] ? 32'(host_rdata[31:16]) : 32'(host_rdata[15:0]);
      else held_data <= held_part[0] ? host_rdata[63:32] : host_rdata[31:0];
    end
  end

  // valid flag and region wipe on every accepted write

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      const_valid  <= 1'b0;
      wipe_regions <= 1'b0;
    end else begin
      wipe_regions <= write_now;
      if (write_now) const_valid <= 1'b0;
      else if (set_valid) const_valid <= 1'b1;
    end
  end

  // scalar registers

  logic [SHARED_WORDS-1:0][31:0] shared;
  logic [ROWS-1:0][ROW_WORDS-1:0][31:0] rows;
  area_e write_area;
  logic [6:0] write_word;
  logic [3:0] write_row;

  // scalar writes complete in the idle state, table writes later from the held target
  assign write_area = (host == HOST_IDLE) ? wr_target.area : held_area;
  assign write_word = wr_target.word;
  assign write_row  = wr_target.row;

  for (genvar w = 0; w < SHARED_WORDS; w++) begin : g_shared
    if (shared_mask(w) != '0) begin : g_kept
      // constant words keep their contents through reset, as the register map states
      always_ff @(posedge clk) begin
        if (write_now && write_area == AREA_SHARED && write_word == 7'(w)) begin
          shared[w] <= wr_data & shared_mask(w);
        end
      end
    end else begin : g_none
      assign shared[w] = '0;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar w = 0; w < ROW_WORDS; w++) begin : g_word
      always_ff @(posedge clk) begin
        if (write_now && write_area == AREA_ROW && write_row == 4'(r) && write_word == 7'(w)) begin
          rows[r][w] <= wr_data & row_mask(w);
        end
      end
    end
  end

  // keygen page scalars

  logic [KG_SHARED_WORDS-1:0][31:0] kg_shared;
  logic [ROWS-1:0][KG_ROW_WORDS-1:0][31:0] kg_rows;

  for (genvar w = 0; w < KG_SHARED_WORDS; w++) begin : g_kg_shared
    if (kg_shared_mask(w) != '0) begin : g_kept
      always_ff @(posedge clk) begin
        if (write_now && write_area == AREA_KG_SHARED && write_word == 7'(w)) begin
          kg_shared[w] <= wr_data & kg_shared_mask(w);
        end
      end
    end else begin : g_none
      assign kg_shared[w] = '0;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_kg_row
    for (genvar w = 0; w < KG_ROW_WORDS; w++) begin : g_word
      if (kg_row_mask(w) != '0) begin : g_kept
        always_ff @(posedge clk) begin
          if (write_now && write_area == AREA_KG_ROW && write_row == 4'(r) && write_word == 7'(w)) begin
            kg_rows[r][w] <= wr_data & kg_row_mask(w);
          end
        end
      end else begin : g_none
        assign kg_rows[r][w] = '0;
      end
    end
  end

  always_comb begin
    reply = '0;
    unique case (rd_target.area)
      AREA_SHARED: reply = shared[rd_target.word];
      AREA_ROW: reply = rows[rd_target.row][3'(rd_target.word)];
      AREA_KG_SHARED: reply = kg_shared[rd_target.word];
      AREA_KG_ROW: reply = kg_rows[rd_target.row][3'(rd_target.word)];
      default: ;
    endcase
  end

  // scalar views

  function automatic rf_scalars_t view(logic [3:0] logn);
    rf_scalars_t s;
    int unsigned r;
    s = '0;
    s.q = shared[RF_CW_Q][RF_Q_W-1:0];
    s.qinv = shared[RF_CW_QINV][15:0];
    s.r2 = shared[RF_CW_R2][RF_Q_W-1:0];
    s.barrett = shared[RF_CW_BARRETT];
    s.hash_kq = shared[RF_CW_HASH_KQ][15:0];
    s.sigma_max = {shared[RF_CW_SIGMA_MAX+1], shared[RF_CW_SIGMA_MAX]};
    s.inv_2sigma2_max = {shared[RF_CW_INV_2SIGMA2_MAX+1], shared[RF_CW_INV_2SIGMA2_MAX]};
    s.inv_ln2 = {shared[RF_CW_INV_LN2+1], shared[RF_CW_INV_LN2]};
    s.ln2 = {shared[RF_CW_LN2+1], shared[RF_CW_LN2]};
    s.inv_q = {shared[RF_CW_INV_Q+1], shared[RF_CW_INV_Q]};
    if (logn >= 4'(RF_MIN_LOGN) && 32'(logn) <= CFG.max_logn) begin
      r = 32'(logn) - RF_MIN_LOGN;
      s.inv_sigma = {rows[r][RF_CW_ROW_INV_SIGMA+1], rows[r][RF_CW_ROW_INV_SIGMA]};
      s.sigma_min = {rows[r][RF_CW_ROW_SIGMA_MIN+1], rows[r][RF_CW_ROW_SIGMA_MIN]};
      s.bound = rows[r][RF_CW_ROW_BOUND];
      s.ninv = rows[r][RF_CW_ROW_NINV][RF_Q_W-1:0];
    end
    return s;
  endfunction

  function automatic rf_kg_scalars_t kg_view(logic [3:0] logn);
    rf_kg_scalars_t s;
    int unsigned r;
    s = '0;
    if (logn >= 4'(RF_MIN_LOGN) && 32'(logn) <= CFG.max_logn) begin
      r = 32'(logn) - RF_MIN_LOGN;
      s.fg_bits = kg_rows[r][RF_CW_KG_ROW_FG_BITS][3:0];
      s.fg_big_bits = kg_rows[r][RF_CW_KG_ROW_FG_BIG_BITS][3:0];
      s.norm_bound = kg_rows[r][RF_CW_KG_ROW_NORM_BOUND];
      s.gs_bound = {kg_rows[r][RF_CW_KG_ROW_GS_BOUND+1], kg_rows[r][RF_CW_KG_ROW_GS_BOUND]};
    end
    s.q_squared = {kg_shared[RF_CW_KG_Q_SQUARED+1], kg_shared[RF_CW_KG_Q_SQUARED]};
    s.k_limit = {kg_shared[RF_CW_KG_K_LIMIT+1], kg_shared[RF_CW_KG_K_LIMIT]};
    return s;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scalars_f <= '0;
      scalars_v <= '0;
      kg_scalars_f <= '0;
    end else begin
      scalars_f <= view(logn_f);
      scalars_v <= view(logn_v);
      kg_scalars_f <= kg_view(logn_f);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < RF_CW_EXP_COEFS; k++) begin
      exp_coefs[k] = {shared[RF_CW_EXP_COEF+2*k+1], shared[RF_CW_EXP_COEF+2*k]};
    end
    for (int unsigned k = 0; k < RF_CW_CDT_ENTRIES; k++) begin
      cdt[k] = {
        shared[RF_CW_CDT+CDT_STRIDE*k+2][7:0],
        shared[RF_CW_CDT+CDT_STRIDE*k+1],
        shared[RF_CW_CDT+CDT_STRIDE*k]
      };
    end
    for (int unsigned k = 0; k < RF_CW_KG_CDT_ENTRIES; k++) begin
      kg_cdt[k] = {kg_shared[RF_CW_KG_CDT+2*k+1][30:0], kg_shared[RF_CW_KG_CDT+2*k]};
    end
  end

  // twiddle tables
  // the fft table is held once in two banks by entry parity, because the pass engine reads
  // either one entry or two neighbouring entries in a cycle and the pipes never meet in a bank

  localparam int unsigned TW_BANKS = 2;
  localparam int unsigned TW_ROW_W = TW_ADDR_W - 1;

  logic [TW_BANKS-1:0][63:0] re_rdata;
  logic [TW_BANKS-1:0][63:0] im_rdata;
  logic [NTT_LANES-1:0][31:0] ntt_rdata;
  logic [PIPES-1:0] tw_pending;
  logic [PIPES-1:0] tw_bank_q;
  logic [NTT_LANES-1:0] ntt_pending;
  logic [NTT_LANES-1:0] ntt_pending_inverse;
  logic host_fft;
  logic host_ntt;
  logic [TW_ADDR_W-1:0] host_entry;

  assign host_fft = (host == HOST_IDLE) ? ((wr_valid ? wr_target.area : rd_target.area) == AREA_FFT) :
    (held_area == AREA_FFT);
  assign host_ntt = (host == HOST_IDLE) ? ((wr_valid ? wr_target.area : rd_target.area) == AREA_NTT) :
    (held_area == AREA_NTT);
  assign host_entry = (host == HOST_IDLE) ? (wr_valid ? wr_target.entry : rd_target.entry) : held_entry;

  for (genvar b = 0; b < TW_BANKS; b++) begin : g_fft_bank
    logic pipe_here;
    logic [TW_ROW_W-1:0] pipe_row;
    logic host_here;
    logic host_re;
    logic host_im;

    always_comb begin
      pipe_here = 1'b0;
      pipe_row  = '0;
      for (int p = 0; p < PIPES; p++) begin
        if (tw_req_valid[p] && tw_index[p][0] == 1'(b)) begin
          pipe_here = 1'b1;
          pipe_row  = tw_index[p][TW_ADDR_W-1:1];
        end
      end
    end

    assign host_here = host_fft && (host_ram_read || host_ram_write) && (host_entry[0] == 1'(b));
    assign host_re   = host_here && !held_part[1];
    assign host_im   = host_here && held_part[1];

    rf_ram_sp #(
        .WIDTH(64),
        .DEPTH(TW_ENTRIES / TW_BANKS)
    ) u_re (
        .clk(clk),
        .enable(pipe_here || (host_ram_read ? host_here : host_re)),
        .write(!pipe_here && host_ram_write && host_re),
        .addr(pipe_here ? pipe_row : host_entry[TW_ADDR_W-1:1]),
        .wdata(merged),
        .rdata(re_rdata[b])
    );

    rf_ram_sp #(
        .WIDTH(64),
        .DEPTH(TW_ENTRIES / TW_BANKS)
    ) u_im (
        .clk(clk),
        .enable(pipe_here || (host_ram_read ? host_here : host_im)),
        .write(!pipe_here && host_ram_write && host_im),
        .addr(pipe_here ? pipe_row : host_entry[TW_ADDR_W-1:1]),
        .wdata(merged),
        .rdata(im_rdata[b])
    );
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_fft_pipe
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) tw_pending[p] <= 1'b0;
      else tw_pending[p] <= tw_req_valid[p];
    end

    always_ff @(posedge clk) begin
      if (tw_req_valid[p]) tw_bank_q[p] <= tw_index[p][0];
      if (tw_pending[p]) tw_data[p] <= '{re: re_rdata[tw_bank_q[p]], im: im_rdata[tw_bank_q[p]]};
    end
  end

  for (genvar l = 0; l < NTT_LANES; l++) begin : g_ntt_lane
    logic host_here;

    assign host_here = host_ntt && (host_ram_read ? (l == 0) : host_ram_write);

    rf_ram_sp #(
        .WIDTH(32),
        .DEPTH(NTT_ENTRIES)
    ) u_ntt (
        .clk(clk),
        .enable(ntt_tw_req_valid[l] || host_here),
        .write(!ntt_tw_req_valid[l] && host_ram_write && host_here),
        .addr(ntt_tw_req_valid[l] ? ntt_tw_index[l][NTT_ADDR_W-1:0] : host_entry[NTT_ADDR_W-1:0]),
        .wdata(merged[31:0]),
        .rdata(ntt_rdata[l])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ntt_pending[l] <= 1'b0;
        ntt_pending_inverse[l] <= 1'b0;
      end else begin
        ntt_pending[l] <= ntt_tw_req_valid[l];
        ntt_pending_inverse[l] <= ntt_tw_inverse[l];
      end
    end

    always_ff @(posedge clk) begin
      if (ntt_pending[l]) begin
        ntt_tw_data[l] <= ntt_pending_inverse[l] ? ntt_rdata[l][31:16] : ntt_rdata[l][15:0];
      end
    end
  end

  // prime table and solver schedule, one entry per row

  area_e host_area;
  logic [SCHED_ADDR_W-1:0] sched_row;

  assign host_area = (host == HOST_IDLE) ? (wr_valid ? wr_target.area : rd_target.area) : held_area;
  assign host_prime = host_area == AREA_PRIME;
  assign host_sched = host_area == AREA_SCHED;

  rf_ram_sp #(
      .WIDTH($bits(prime_row_t)),
      .DEPTH(PRIMES)
  ) u_prime (
      .clk(clk),
      .enable(prime_req_valid || (host_prime && (host_ram_read || host_ram_write))),
      .write(!prime_req_valid && host_ram_write && host_prime),
      .addr(prime_req_valid ? PRIME_ADDR_W'(prime_req.index) : PRIME_ADDR_W'(host_entry)),
      .wdata(prime_merged),
      .rdata(prime_rdata)
  );

  // the schedule row of the F job's logn, as the scalar rows are chosen
  assign sched_row = SCHED_ADDR_W'({logn_f - 4'(RF_MIN_LOGN), sched_req.depth});

  rf_ram_sp #(
      .WIDTH($bits(sched_row_t)),
      .DEPTH(SCHED_ROWS)
  ) u_sched (
      .clk(clk),
      .enable(sched_req_valid || (host_sched && (host_ram_read || host_ram_write))),
      .write(!sched_req_valid && host_ram_write && host_sched),
      .addr(sched_req_valid ? sched_row : SCHED_ADDR_W'(host_entry)),
      .wdata(sched_merged),
      .rdata(sched_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prime_pending <= 1'b0;
      sched_pending <= 1'b0;
    end else begin
      prime_pending <= prime_req_valid;
      sched_pending <= sched_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (prime_pending) prime_data <= prime_t'(prime_rdata);
    if (sched_pending) sched_data <= sched_t'(sched_rdata);
  end

  always_comb begin
    host_rdata = '0;
    if (held_area == AREA_FFT) begin
      host_rdata = held_part[1] ? im_rdata[held_entry[0]] : re_rdata[held_entry[0]];
    end else begin
      host_rdata = 64'(ntt_rdata[0]);
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < PIPES; p++) begin : g_tw_check
    a_tw_entry :
    assert property (@(posedge clk) disable iff (!rst_n) tw_req_valid[p] |-> !tw_index[p][10]);
  end
  if (PIPES > 1) begin : g_tw_banks
    a_tw_banks :
    assert property (@(posedge clk) disable iff (!rst_n)
      tw_req_valid[0] && tw_req_valid[1] |->
        tw_index[0] == tw_index[1] || tw_index[0][0] != tw_index[1][0]);
  end
  for (genvar l = 0; l < NTT_LANES; l++) begin : g_ntt_tw_check
    a_ntt_tw_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      ntt_tw_req_valid[l] |-> 32'(ntt_tw_index[l]) < NTT_ENTRIES);
  end
  a_tw_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tw_req_valid != '0 || ntt_tw_req_valid != '0 || prime_req_valid || sched_req_valid) |-> lock);
  a_prime_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    prime_req_valid |-> 32'(prime_req.index) < PRIMES);
  a_sched_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_req_valid |-> 32'(sched_req.depth) <= 32'(logn_f) && 32'(logn_f) >= RF_MIN_LOGN);
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_addr
  ) && $stable(
      wr_data
  ));
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_addr
  ));
  a_host_ram_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) host != HOST_IDLE |-> !lock);
`endif

endmodule
