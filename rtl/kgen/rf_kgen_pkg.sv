package rf_kgen_pkg;

  localparam int unsigned KGEN_LOGN_W = 4;

  // read request to response
  localparam int unsigned KGEN_READ_LATENCY = 3;

  typedef enum logic [1:0] {
    KGEN_PASS   = 2'd0,
    KGEN_RANGE  = 2'd1,
    KGEN_PARITY = 2'd2,
    KGEN_NORM   = 2'd3
  } rf_kgen_reason_e;

  typedef struct packed {logic [KGEN_LOGN_W-1:0] logn;} rf_kgen_sample_cmd_t;

  typedef struct packed {rf_kgen_reason_e reason;} rf_kgen_sample_done_t;

  // store read, f (g = 0) or g coefficient index
  typedef struct packed {
    logic g;
    logic [rf_pkg::RF_LOGN_LIMIT-1:0] index;
  } rf_kgen_read_req_t;

  typedef struct packed {logic [rf_pkg::RF_COEF_W-1:0] value;} rf_kgen_read_rsp_t;

  // candidate checks after sampling
  typedef enum logic [1:0] {
    KGEN_CHECK_PASS         = 2'd0,
    KGEN_CHECK_GRAM_SCHMIDT = 2'd1,
    KGEN_CHECK_INVERTIBLE   = 2'd2
  } rf_kgen_check_reason_e;

  typedef struct packed {logic [KGEN_LOGN_W-1:0] logn;} rf_kgen_check_cmd_t;

  typedef struct packed {rf_kgen_check_reason_e reason;} rf_kgen_check_done_t;

  // key source image
  typedef struct packed {logic [KGEN_LOGN_W-1:0] logn;} rf_kgen_image_cmd_t;

  // phase of the KEYGEN flow, seen by the phase-count checks of the testbench
  typedef enum logic [3:0] {
    KG_PH_IDLE      = 4'd0,
    KG_PH_SEED      = 4'd1,
    KG_PH_SAMPLE    = 4'd2,
    KG_PH_CHECK     = 4'd3,
    KG_PH_SOLVE     = 4'd4,
    KG_PH_EXPAND    = 4'd5,
    KG_PH_OUT_H     = 4'd6,
    KG_PH_OUT_IMAGE = 4'd7,
    KG_PH_FINISH    = 4'd8
  } rf_kgen_phase_e;

  // cycles of rf_kgen_check from its start handshake to done_valid by FP_PIPES and logn, for a
  // candidate that reaches the NTT and a start on an even cycle of rf_fft
  localparam int unsigned KGEN_CHECK_CYCLES[2][11] = '{
      '{0, 0, 317, 460, 696, 1133, 1949, 3628, 7104, 14232, 28849},
      '{0, 0, 316, 454, 681, 1083, 1856, 3354, 6439, 12763, 25651}
  };

  // The CHECK phase ends on this count of its timer, which reads zero in the cycle of the start
  // handshake. One cycle is added for a start on an odd cycle of rf_fft and one because done_valid
  // is seen in the cycle after the one that the count above ends on.
  function automatic int unsigned kgen_check_cycles(int unsigned pipes,
                                                    logic [KGEN_LOGN_W-1:0] logn);
    return KGEN_CHECK_CYCLES[pipes-1][logn] + 2;
  endfunction

endpackage
