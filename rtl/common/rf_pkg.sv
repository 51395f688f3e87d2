package rf_pkg;

  // build configuration
  typedef struct packed {
    int unsigned sampler_lanes;
    int unsigned fp_pipes;
    int unsigned key_slots;
    int unsigned max_logn;
  } rf_cfg_t;

  localparam rf_cfg_t RF_CFG_DEFAULT = '{
      sampler_lanes: 2,
      fp_pipes: 2,
      key_slots: 2,
      max_logn: 10
  };

  // widths fixed by the largest legal build
  localparam int unsigned RF_LOGN_LIMIT = 10;
  localparam int unsigned RF_MIN_LOGN = 2;
  localparam int unsigned RF_SLOT_LIMIT = 4;
  localparam int unsigned RF_REGION_LIMIT = 2 * RF_SLOT_LIMIT;
  localparam int unsigned RF_LANE_LIMIT = 4;
  localparam int unsigned RF_PIPE_LIMIT = 2;
  localparam int unsigned RF_QUEUES = 4;
  localparam int unsigned RF_RING_ENTRIES = 64;
  localparam int unsigned RF_CPL_ENTRIES = 256;

  localparam int unsigned RF_WADDR_W = 13;
  localparam int unsigned RF_RADDR_W = 13;
  localparam int unsigned RF_NADDR_W = 13;
  localparam int unsigned RF_ROW_W = 256;
  localparam int unsigned RF_AXI_ADDR_W = 64;
  localparam int unsigned RF_AXI_DATA_W = 128;
  localparam int unsigned RF_AXI_ID_W = 4;
  localparam int unsigned RF_LITE_ADDR_W = 16;
  localparam int unsigned RF_LITE_DATA_W = 32;
  localparam int unsigned RF_COEF_W = 16;
  localparam int unsigned RF_Q_W = 14;
  localparam int unsigned RF_TAPE_W = 144;
  localparam int unsigned RF_KECCAK_W = 1600;
  localparam int unsigned RF_FPU_LATENCY = 17;
  localparam int unsigned RF_TW_LATENCY = 2;
  localparam int unsigned RF_SAMPZ_MAX_ROUNDS = 64;

  typedef logic [63:0] rf_f64_t;

  typedef struct packed {
    rf_f64_t re;
    rf_f64_t im;
  } rf_cplx_t;

  // derived sizes
  function automatic int unsigned rf_max_n(rf_cfg_t cfg);
    return 1 << cfg.max_logn;
  endfunction

  function automatic int unsigned rf_regions(rf_cfg_t cfg);
    return 2 * cfg.key_slots;
  endfunction

  function automatic int unsigned rf_region_rows(rf_cfg_t cfg);
    return 2 << cfg.max_logn;
  endfunction

  function automatic int unsigned rf_work_words(rf_cfg_t cfg);
    return 8 << cfg.max_logn;
  endfunction

  function automatic int unsigned rf_work_cplx(rf_cfg_t cfg);
    return 4 << cfg.max_logn;
  endfunction

  function automatic int unsigned rf_work_bank_rows(rf_cfg_t cfg);
    return rf_work_cplx(cfg) / (4 * cfg.fp_pipes);
  endfunction

  function automatic int unsigned rf_ntt_part_coefs(rf_cfg_t cfg);
    return 4 << cfg.max_logn;
  endfunction

  function automatic int unsigned rf_tape_depth(rf_cfg_t cfg);
    return 4 * cfg.sampler_lanes;
  endfunction

  function automatic int unsigned rf_stack_frames(rf_cfg_t cfg);
    return cfg.max_logn + 1;
  endfunction

  // solver memory, 32-bit words
  function automatic int unsigned rf_ntru_words(rf_cfg_t cfg);
    return 8 << cfg.max_logn;
  endfunction

  function automatic bit rf_cfg_legal(rf_cfg_t cfg);
    return (cfg.sampler_lanes inside {1, 2, 4}) && (cfg.fp_pipes inside {1, 2}) &&
      (cfg.key_slots inside {[1 : 4]}) && (cfg.max_logn inside {9, 10});
  endfunction

  // descriptor and completion
  typedef enum logic [7:0] {
    RF_OP_NONE = 8'h00,
    RF_OP_LOAD_KEY = 8'h01,
    RF_OP_SIGN = 8'h02,
    RF_OP_SIGN_DET = 8'h03,
    RF_OP_VERIFY = 8'h04,
    RF_OP_ZEROIZE = 8'h05,
    RF_OP_KEYGEN = 8'h06
  } rf_opcode_e;

  typedef enum logic [3:0] {
    RF_ST_OK = 4'd0,
    RF_ST_VERIFY_FAIL = 4'd1,
    RF_ST_DMA_ERROR = 4'd2,
    RF_ST_ABORTED = 4'd3,
    RF_ST_INVALID = 4'd4,
    RF_ST_LIMIT = 4'd5
  } rf_status_e;

  typedef enum logic [1:0] {
    RF_CTX_F = 2'd0,
    RF_CTX_V = 2'd1,
    RF_CTX_Z = 2'd2
  } rf_ctx_e;

  // 64-byte descriptor, byte 0 in the low bits
  typedef struct packed {
    logic [63:0]  export_addr;
    logic [127:0] reserved;
    logic [31:0]  msg_len;
    logic [23:0]  reserved_hi;
    logic [7:0]   flags;
    logic [63:0]  sig_addr;
    logic [63:0]  key_addr;
    logic [63:0]  msg_addr;
    logic [31:0]  tag;
    logic [7:0]   half;
    logic [7:0]   slot;
    logic [7:0]   logn;
    rf_opcode_e   opcode;
  } rf_desc_t;

  // KEYGEN flags byte
  localparam int unsigned RF_KG_FLAG_SEED_MEMORY = 0;
  localparam int unsigned RF_KG_FLAG_EXPORT = 1;
  localparam int unsigned RF_KG_SEED_BYTES = 48;
  localparam int unsigned RF_KG_TRNG_WORDS = 6;
  localparam logic [15:0] RF_KG_LIMIT_RESET = 16'd1024;

  typedef logic [RF_REGION_LIMIT-1:0] rf_region_mask_t;

  // jobs that write a new key into their regions
  function automatic logic rf_builds_key(rf_opcode_e opcode);
    return opcode inside {RF_OP_LOAD_KEY, RF_OP_KEYGEN};
  endfunction

  // key regions of a job: the named region, and its partner when the named region
  // holds a key of logn max_logn or the job builds one. A slot or half outside the
  // build names no region, because folding it onto a real one would hold the job
  // behind a ZEROIZE of another key.
  function automatic rf_region_mask_t rf_job_regions(rf_cfg_t cfg, rf_desc_t desc,
                                                     rf_region_mask_t max_key);
    logic [2:0] named;
    logic pair;
    if (32'(desc.slot) >= cfg.key_slots || desc.half > 8'd1) return '0;
    named = {desc.slot[1:0], desc.half[0]};
    pair = max_key[named] || (rf_builds_key(desc.opcode) && desc.logn == 8'(cfg.max_logn));
    if (pair) return (rf_region_mask_t'(1) << named) | (rf_region_mask_t'(1) << (named ^ 3'd1));
    return rf_region_mask_t'(1) << named;
  endfunction

  // 16-byte completion entry, byte 0 in the low bits
  typedef struct packed {
    logic [31:0] tag;
    logic [31:0] cycles;
    logic [15:0] reserved_hi;
    logic [15:0] restarts;
    logic [7:0]  reserved_lo;
    logic [7:0]  index;
    logic [7:0]  queue_id;
    logic [3:0]  reserved_st;
    rf_status_e  status;
  } rf_cpl_t;

  // job handed from the host queues to the sequencer
  typedef struct packed {
    rf_desc_t desc;
    logic [1:0] queue_id;
    logic [5:0] index;
    logic aborted;
  } rf_job_t;

  typedef struct packed {
    rf_status_e  status;
    logic [15:0] restarts;
    logic [1:0]  queue_id;
    logic [5:0]  index;
    logic [31:0] tag;
  } rf_job_done_t;

  // register map (byte offsets on the AXI4-Lite port)
  localparam logic [15:0] RF_REG_ID = 16'h0000;
  localparam logic [15:0] RF_REG_BUILD = 16'h0004;
  localparam logic [15:0] RF_REG_CTRL = 16'h0008;
  localparam logic [15:0] RF_REG_STATUS = 16'h000C;
  localparam logic [15:0] RF_REG_CONST_VALID = 16'h0010;
  localparam logic [15:0] RF_REG_RESTART_LIMIT = 16'h0014;
  localparam logic [15:0] RF_REG_DMA_TIMEOUT = 16'h0018;
  localparam logic [15:0] RF_REG_ABORT = 16'h001C;
  localparam logic [15:0] RF_REG_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] RF_REG_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] RF_REG_WEIGHTS = 16'h0028;
  localparam logic [15:0] RF_REG_FAULT = 16'h002C;
  localparam logic [15:0] RF_REG_FAULT_ADDR_LO = 16'h0030;
  localparam logic [15:0] RF_REG_FAULT_ADDR_HI = 16'h0034;
  localparam logic [15:0] RF_REG_KEYGEN_LIMIT = 16'h003C;
  localparam logic [15:0] RF_REG_CONST_PAGE = 16'h0048;
  localparam logic [15:0] RF_REG_QUEUE_BASE = 16'h0100;
  localparam logic [15:0] RF_REG_QUEUE_STRIDE = 16'h0020;
  localparam logic [15:0] RF_REG_Q_BASE_LO = 16'h0000;
  localparam logic [15:0] RF_REG_Q_BASE_HI = 16'h0004;
  localparam logic [15:0] RF_REG_Q_HEAD = 16'h0008;
  localparam logic [15:0] RF_REG_Q_TAIL = 16'h000C;
  localparam logic [15:0] RF_REG_Q_ENABLE = 16'h0010;
  localparam logic [15:0] RF_REG_CPL_BASE_LO = 16'h0200;
  localparam logic [15:0] RF_REG_CPL_BASE_HI = 16'h0204;
  localparam logic [15:0] RF_REG_CPL_HEAD = 16'h0208;
  localparam logic [15:0] RF_REG_CPL_TAIL = 16'h020C;
  localparam logic [15:0] RF_REG_CONST_WINDOW = 16'h8000;

  // ID register, "RF" and version 1.1
  localparam logic [15:0] RF_ID_NAME = 16'h5246;
  localparam logic [7:0] RF_ID_MAJOR = 8'd1;
  localparam logic [7:0] RF_ID_MINOR = 8'd1;
  localparam logic [31:0] RF_ID_VALUE = {RF_ID_NAME, RF_ID_MAJOR, RF_ID_MINOR};

  // bit positions
  localparam int unsigned RF_CTRL_DISPATCH = 0;
  localparam int unsigned RF_CTRL_WEIGHTED = 1;
  localparam int unsigned RF_STATUS_IDLE = 0;
  localparam int unsigned RF_STATUS_WIPE_DONE = 1;
  localparam int unsigned RF_STATUS_FAULT = 2;
  localparam int unsigned RF_STATUS_CPL_ERROR = 3;
  localparam int unsigned RF_STATUS_ABORT_DROPPED = 4;
  localparam int unsigned RF_IRQ_CPL = 0;
  localparam int unsigned RF_IRQ_FAULT = 1;
  localparam int unsigned RF_IRQ_CPL_ERROR = 2;
  localparam int unsigned RF_IRQ_ABORT_DROPPED = 3;

  // constant store map (32-bit word index inside the window)
  localparam int unsigned RF_CW_Q = 0;
  localparam int unsigned RF_CW_QINV = 1;
  localparam int unsigned RF_CW_R2 = 2;
  localparam int unsigned RF_CW_BARRETT = 3;
  localparam int unsigned RF_CW_HASH_KQ = 4;
  localparam int unsigned RF_CW_SIGMA_MAX = 6;
  localparam int unsigned RF_CW_INV_2SIGMA2_MAX = 8;
  localparam int unsigned RF_CW_INV_LN2 = 10;
  localparam int unsigned RF_CW_LN2 = 12;
  localparam int unsigned RF_CW_INV_Q = 14;
  localparam int unsigned RF_CW_EXP_COEF = 16;
  localparam int unsigned RF_CW_EXP_COEFS = 13;
  localparam int unsigned RF_CW_CDT = 48;
  localparam int unsigned RF_CW_CDT_ENTRIES = 18;
  localparam int unsigned RF_CW_ROW = 128;
  localparam int unsigned RF_CW_ROW_STRIDE = 16;
  localparam int unsigned RF_CW_ROW_INV_SIGMA = 0;
  localparam int unsigned RF_CW_ROW_SIGMA_MIN = 2;
  localparam int unsigned RF_CW_ROW_BOUND = 4;
  localparam int unsigned RF_CW_ROW_NINV = 5;
  localparam int unsigned RF_CW_NTT_TW = 512;
  localparam int unsigned RF_CW_NTT_ITW = 1536;
  localparam int unsigned RF_CW_FFT_TW = 4096;

  // the window shows one page of the store at a time, selected by CONST_PAGE
  localparam int unsigned RF_CONST_PAGES = 2;
  localparam int unsigned RF_CONST_PAGE_W = $clog2(RF_CONST_PAGES);
  localparam int unsigned RF_CONST_WORD_W = 13;
  localparam int unsigned RF_CONST_ADDR_W = RF_CONST_PAGE_W + RF_CONST_WORD_W;

  // keygen page (word index inside page 1)
  localparam int unsigned RF_CW_KG_PAGE = 1;
  localparam int unsigned RF_CW_KG_CDT = 0;
  localparam int unsigned RF_CW_KG_CDT_ENTRIES = 26;
  localparam int unsigned RF_CW_KG_Q_SQUARED = 64;
  localparam int unsigned RF_CW_KG_K_LIMIT = 66;
  localparam int unsigned RF_CW_KG_SHARED_WORDS = 68;
  localparam int unsigned RF_CW_KG_ROW = 128;
  localparam int unsigned RF_CW_KG_ROW_STRIDE = 8;
  localparam int unsigned RF_CW_KG_ROW_FG_BITS = 0;
  localparam int unsigned RF_CW_KG_ROW_FG_BIG_BITS = 1;
  localparam int unsigned RF_CW_KG_ROW_NORM_BOUND = 2;
  localparam int unsigned RF_CW_KG_ROW_GS_BOUND = 4;
  localparam int unsigned RF_CW_KG_SCHED = 1024;
  localparam int unsigned RF_CW_KG_SCHED_LOGN_STRIDE = 128;
  localparam int unsigned RF_CW_KG_SCHED_STRIDE = 8;
  localparam int unsigned RF_CW_KG_SCHED_WORDS = 6;
  localparam int unsigned RF_CW_KG_PRIME = 4096;
  localparam int unsigned RF_CW_KG_PRIME_STRIDE = 8;
  localparam int unsigned RF_CW_KG_PRIME_P = 0;
  localparam int unsigned RF_CW_KG_PRIME_P0I = 1;
  localparam int unsigned RF_CW_KG_PRIME_R2 = 2;
  localparam int unsigned RF_CW_KG_PRIME_RADIX = 3;
  localparam int unsigned RF_CW_KG_PRIME_ROOT = 4;
  localparam int unsigned RF_CW_KG_PRIME_IROOT = 5;
  localparam int unsigned RF_CW_KG_PRIME_CRT = 6;
  localparam int unsigned RF_CW_KG_PRIME_HALF = 7;
  localparam int unsigned RF_KG_PRIME_LIMIT = 314;
  localparam int unsigned RF_KG_PRIME_W = 31;
  localparam int unsigned RF_KG_DEPTH_W = 4;

  // primes of the largest schedule count at the build's MAX_LOGN
  function automatic int unsigned rf_kg_primes(rf_cfg_t cfg);
    return (cfg.max_logn >= 10) ? RF_KG_PRIME_LIMIT : 159;
  endfunction

  // scalars from the constant store, one row selected by logn
  typedef struct packed {
    logic [RF_Q_W-1:0] q;
    logic [15:0] qinv;
    logic [RF_Q_W-1:0] r2;
    logic [31:0] barrett;
    logic [15:0] hash_kq;
    rf_f64_t sigma_max;
    rf_f64_t inv_2sigma2_max;
    rf_f64_t inv_ln2;
    rf_f64_t ln2;
    rf_f64_t inv_q;
    rf_f64_t inv_sigma;
    rf_f64_t sigma_min;
    logic [31:0] bound;
    logic [RF_Q_W-1:0] ninv;
  } rf_scalars_t;

  typedef logic [63:0] rf_exp_coefs_t[RF_CW_EXP_COEFS];
  typedef logic [71:0] rf_cdt_t[RF_CW_CDT_ENTRIES];

  // keygen items from the constant store
  typedef struct packed {
    logic [3:0]  fg_bits;
    logic [3:0]  fg_big_bits;
    logic [31:0] norm_bound;
    rf_f64_t     gs_bound;
    rf_f64_t     q_squared;
    rf_f64_t     k_limit;
  } rf_kg_scalars_t;

  typedef logic [62:0] rf_kg_cdt_t[RF_CW_KG_CDT_ENTRIES];

  typedef struct packed {logic [$clog2(RF_KG_PRIME_LIMIT)-1:0] index;} rf_prime_req_t;

  // one prime of the table, every constant in Montgomery form except p and p0i
  typedef struct packed {
    logic [31:0] half;
    logic [31:0] crt;
    logic [31:0] iroot;
    logic [31:0] root;
    logic [31:0] radix;
    logic [31:0] r2;
    logic [31:0] p0i;
    logic [31:0] p;
  } rf_prime_t;

  // schedule row of one depth, two 16-bit fields per store word with the first in the low half
  typedef struct packed {logic [RF_KG_DEPTH_W-1:0] depth;} rf_sched_req_t;

  typedef struct packed {
    logic [15:0] gcd_steps;
    logic [15:0] fg_big_words;
    logic [15:0] fg_big_bits;
    logic [15:0] steps;
    logic [15:0] kf_primes;
    logic [15:0] lift_primes;
    logic [15:0] lift_words;
    logic [15:0] lift_bits;
    logic [15:0] fg_primes;
    logic [15:0] fg_words;
    logic [15:0] hi;
    logic [15:0] lo;
  } rf_sched_t;

  // rf_fpu complex pipe
  typedef enum logic [3:0] {
    RF_FPU_BFLY = 4'd0,
    RF_FPU_IBFLY = 4'd1,
    RF_FPU_SPLIT = 4'd2,
    RF_FPU_CMUL = 4'd3,
    RF_FPU_CMULJ = 4'd4,
    RF_FPU_ADDSUB = 4'd5,
    RF_FPU_SCALE = 4'd6,
    RF_FPU_SCALEJ = 4'd7,
    RF_FPU_HALF = 4'd8,
    RF_FPU_TB0 = 4'd9,
    RF_FPU_NORM2 = 4'd10,
    RF_FPU_LSPLIT = 4'd11,
    RF_FPU_LMERGE = 4'd12,
    RF_FPU_PASS = 4'd13
  } rf_fpu_op_e;

  typedef struct packed {
    rf_fpu_op_e op;
    rf_cplx_t x0;
    rf_cplx_t x1;
    rf_cplx_t x2;
    rf_cplx_t x3;
    logic [15:0] tag;
  } rf_fpu_req_t;

  typedef struct packed {
    rf_cplx_t y0;
    rf_cplx_t y1;
    logic [15:0] tag;
  } rf_fpu_rsp_t;

  // rf_fpu iterative unit and conversions
  typedef enum logic [2:0] {
    RF_FDIV_DIV = 3'd0,
    RF_FDIV_SQRT = 3'd1,
    RF_FDIV_I2F = 3'd2,
    RF_FDIV_F2I_RNE = 3'd3,
    RF_FDIV_FLOOR = 3'd4,
    RF_FDIV_CMP_LE = 3'd5
  } rf_fdiv_op_e;

  typedef struct packed {
    rf_fdiv_op_e op;
    rf_f64_t a;
    rf_f64_t b;
    logic [7:0] tag;
  } rf_fdiv_req_t;

  typedef struct packed {
    rf_f64_t y;
    logic [7:0] tag;
  } rf_fdiv_rsp_t;

  // rf_fft pass commands
  typedef enum logic [4:0] {
    RF_PASS_FFT = 5'd0,
    RF_PASS_IFFT = 5'd1,
    RF_PASS_SPLIT = 5'd2,
    RF_PASS_MERGE = 5'd3,
    RF_PASS_ADD = 5'd4,
    RF_PASS_SUB = 5'd5,
    RF_PASS_CMUL = 5'd6,
    RF_PASS_CMULJ = 5'd7,
    RF_PASS_SCALE = 5'd8,
    RF_PASS_HALF = 5'd9,
    RF_PASS_TB0 = 5'd10,
    RF_PASS_NORM2 = 5'd11,
    RF_PASS_LDL = 5'd12,
    RF_PASS_LEAF_NORM = 5'd13,
    RF_PASS_LOAD_INT = 5'd14,
    RF_PASS_STORE_RND = 5'd15,
    RF_PASS_READ = 5'd16,
    RF_PASS_WRITE = 5'd17,
    RF_PASS_CLEAR = 5'd18,
    RF_PASS_COPY = 5'd19,
    RF_PASS_LOAD_F64 = 5'd20,
    RF_PASS_RDIV = 5'd21,
    RF_PASS_VSCALE = 5'd22,
    RF_PASS_STORE_K = 5'd23,
    RF_PASS_GS_SUM = 5'd24,
    RF_PASS_CMP_LE = 5'd25
  } rf_pass_op_e;

  typedef enum logic [1:0] {
    RF_SRC_WORK   = 2'd0,
    RF_SRC_REGION = 2'd1,
    RF_SRC_CONST  = 2'd2
  } rf_src_e;

  typedef struct packed {
    rf_pass_op_e op;
    logic [3:0] logn;
    rf_src_e src_a;
    rf_src_e src_b;
    rf_src_e src_c;
    rf_src_e dst_sel;
    logic [RF_WADDR_W-1:0] a;
    logic [RF_WADDR_W-1:0] b;
    logic [RF_WADDR_W-1:0] c;
    logic [RF_WADDR_W-1:0] d;
    logic [RF_WADDR_W-1:0] y0;
    logic [RF_WADDR_W-1:0] y1;
    rf_f64_t scalar;
    logic [7:0] tag;
  } rf_pass_cmd_t;

  typedef struct packed {
    logic [7:0] tag;
    logic flag;
  } rf_pass_done_t;

  // coefficient streams into and out of the work memory
  typedef struct packed {
    logic [31:0] value;
    logic last;
  } rf_coef_beat_t;

  // binary64 stream into the work memory (RF_PASS_LOAD_F64)
  typedef struct packed {
    rf_f64_t value;
    logic last;
  } rf_f64_beat_t;

  // few-value access for the leaf engine
  typedef struct packed {
    logic write;
    rf_src_e src;
    logic [RF_WADDR_W-1:0] addr;
    rf_cplx_t data;
  } rf_leaf_mem_req_t;

  // key region port (256-bit rows)
  typedef struct packed {
    logic write;
    logic [RF_RADDR_W-1:0] row;
    logic [RF_ROW_W-1:0] wdata;
  } rf_region_req_t;

  typedef struct packed {logic [RF_ROW_W-1:0] rdata;} rf_region_rsp_t;

  // constant twiddle reads
  typedef struct packed {logic [10:0] index;} rf_twiddle_req_t;

  // ffSampling walker
  typedef struct packed {
    logic [3:0] logn;
    logic [RF_WADDR_W-1:0] t0;
    logic [RF_WADDR_W-1:0] t1;
    logic [RF_WADDR_W-1:0] z0;
    logic [RF_WADDR_W-1:0] z1;
    logic [RF_WADDR_W-1:0] scratch;
    logic [RF_RADDR_W-1:0] tree_row;
  } rf_tree_cmd_t;

  typedef struct packed {logic limit;} rf_tree_done_t;

  // SamplerZ pair
  typedef struct packed {
    rf_f64_t center0;
    rf_f64_t center1;
    rf_f64_t leaf;
    logic [7:0] tag;
  } rf_pair_req_t;

  typedef struct packed {
    logic signed [31:0] z0;
    logic signed [31:0] z1;
    logic [6:0] rounds;
    logic limit;
    logic [7:0] tag;
  } rf_pair_rsp_t;

  typedef struct packed {
    logic [71:0] base;
    logic sign;
    logic [63:0] accept;
  } rf_tape_rec_t;

  // SHAKE256 sponges: 0 F target and tape, 1 V, 2 F seed
  localparam int unsigned RF_SPONGES = 3;

  typedef enum logic [2:0] {
    RF_SPG_INIT = 3'd0,
    RF_SPG_ABSORB = 3'd1,
    RF_SPG_FINAL = 3'd2,
    RF_SPG_SQUEEZE_BYTES = 3'd3,
    RF_SPG_SQUEEZE_COEFS = 3'd4,
    RF_SPG_SQUEEZE_TAPE = 3'd5,
    RF_SPG_SAVE = 3'd6,
    RF_SPG_RESTORE = 3'd7
  } rf_spg_op_e;

  typedef struct packed {
    rf_spg_op_e op;
    logic [31:0] count;
    logic [RF_Q_W-1:0] q;
    logic [15:0] kq;
  } rf_spg_cmd_t;

  typedef struct packed {
    logic [127:0] data;
    logic [4:0] bytes;
    logic last;
  } rf_byte_beat_t;

  // rf_ntt
  typedef enum logic [3:0] {
    RF_NTT_FWD = 4'd0,
    RF_NTT_INV = 4'd1,
    RF_NTT_PMUL = 4'd2,
    RF_NTT_PSUB = 4'd3,
    RF_NTT_BATCH_INV = 4'd4,
    RF_NTT_CHECK_ZERO = 4'd5,
    RF_NTT_VERIFY = 4'd6,
    RF_NTT_LOAD = 4'd7,
    RF_NTT_STORE = 4'd8,
    RF_NTT_CLEAR = 4'd9,
    RF_NTT_NORM_ADD = 4'd10
  } rf_ntt_op_e;

  typedef struct packed {
    rf_ntt_op_e op;
    logic [3:0] logn;
    logic [RF_NADDR_W-1:0] a;
    logic [RF_NADDR_W-1:0] b;
    logic [RF_NADDR_W-1:0] y;
    logic signed_load;
  } rf_ntt_cmd_t;

  typedef struct packed {
    logic flag;
    logic [31:0] norm;
  } rf_ntt_done_t;

  // rf_dma client channels
  typedef struct packed {
    logic [RF_AXI_ADDR_W-1:0] addr;
    logic [31:0] len;
  } rf_dma_cmd_t;

  typedef struct packed {
    logic [RF_AXI_DATA_W-1:0] data;
    logic [4:0] bytes;
    logic last;
    logic err;
  } rf_dma_rbeat_t;

  typedef struct packed {
    logic [RF_AXI_DATA_W-1:0] data;
    logic last;
  } rf_dma_wbeat_t;

  typedef struct packed {logic err;} rf_dma_wresp_t;

  localparam int unsigned RF_DMA_RD_CLIENTS = 3;
  localparam int unsigned RF_DMA_WR_CLIENTS = 2;
  localparam int unsigned RF_DMA_HOST = 0;
  localparam int unsigned RF_DMA_F = 1;
  localparam int unsigned RF_DMA_V = 2;

  typedef enum logic [2:0] {
    RF_CH_AR = 3'd0,
    RF_CH_R  = 3'd1,
    RF_CH_AW = 3'd2,
    RF_CH_W  = 3'd3,
    RF_CH_B  = 3'd4
  } rf_axi_ch_e;

  // region table
  typedef enum logic [2:0] {
    RF_REG_EMPTY = 3'd0,
    RF_REG_EXPANDING = 3'd1,
    RF_REG_VALID = 3'd2,
    RF_REG_IN_USE = 3'd3,
    RF_REG_ZEROIZING = 3'd4
  } rf_region_state_e;

  typedef enum logic [1:0] {
    RF_OWN_NONE = 2'd0,
    RF_OWN_F = 2'd1,
    RF_OWN_V = 2'd2,
    RF_OWN_WIPE = 2'd3
  } rf_region_owner_e;

  // F context job and result (rf_seq to rf_keyx and rf_sign)
  typedef struct packed {
    rf_desc_t   desc;
    logic [2:0] region;
    logic [3:0] logn;
  } rf_f_job_t;

  typedef struct packed {
    rf_status_e  status;
    logic [15:0] restarts;
  } rf_f_done_t;

  // NTRU solver (rf_kgen to rf_ntru)
  typedef struct packed {
    logic [3:0] logn;
    logic [7:0] tag;
  } rf_solve_cmd_t;

  typedef enum logic [2:0] {
    RF_SOLVE_OK = 3'd0,
    RF_SOLVE_GCD = 3'd1,
    RF_SOLVE_SIZE = 3'd2,
    RF_SOLVE_RANGE = 3'd3,
    RF_SOLVE_REDUCTION = 3'd4
  } rf_solve_result_e;

  typedef struct packed {
    rf_solve_result_e result;
    logic [7:0] tag;
  } rf_solve_done_t;

  // f and g into the solver, F and G out of it, coefficient 0 first, one per beat
  typedef struct packed {
    logic [RF_COEF_W-1:0] value;
    logic last;
  } rf_small_beat_t;

  // the key image that rf_kgen hands rf_keyx, beats as the DMA delivers a LOAD_KEY source
  typedef rf_dma_rbeat_t rf_kg_key_beat_t;

  // region row layout for a key of logn (rows of four binary64 words)
  function automatic int unsigned rf_key_basis_rows(int unsigned logn);
    return 1 << logn;
  endfunction

  function automatic int unsigned rf_key_tree_rows(int unsigned logn);
    return ((logn + 1) << logn) / 4;
  endfunction

  function automatic int unsigned rf_key_tree_row(int unsigned logn);
    return rf_key_basis_rows(logn);
  endfunction

  function automatic int unsigned rf_key_pk_row(int unsigned logn);
    return rf_key_tree_row(logn) + rf_key_tree_rows(logn);
  endfunction

  function automatic int unsigned rf_key_prefix_row(int unsigned logn);
    return rf_key_pk_row(logn) + ((1 << logn) + 15) / 16;
  endfunction

endpackage
