package rf_tree_pkg;

  localparam int unsigned ADDR_W = rf_pkg::RF_WADDR_W;
  localparam int unsigned LEAF_LOGN = 2;

  // walker steps of a node above the leaf engine
  typedef enum logic [2:0] {
    STEP_SPLIT_T1 = 3'd0,
    STEP_RIGHT = 3'd1,
    STEP_MERGE_Z1 = 3'd2,
    STEP_TB0 = 3'd3,
    STEP_SPLIT_TB = 3'd4,
    STEP_LEFT = 3'd5,
    STEP_MERGE_Z0 = 3'd6,
    STEP_RETURN = 3'd7
  } step_e;

  // one node in progress, polynomials in work-memory entries and the node as a region entry
  typedef struct packed {
    logic [3:0] logn;
    step_e step;
    logic [ADDR_W-1:0] node;
    logic [ADDR_W-1:0] t0;
    logic [ADDR_W-1:0] t1;
    logic [ADDR_W-1:0] z0;
    logic [ADDR_W-1:0] z1;
    logic [ADDR_W-1:0] scratch;
  } frame_t;

  // leaf engine job, a node of logn 2
  typedef struct packed {
    logic [ADDR_W-1:0] node;
    logic [ADDR_W-1:0] t0;
    logic [ADDR_W-1:0] t1;
    logic [ADDR_W-1:0] z0;
    logic [ADDR_W-1:0] z1;
  } leaf_job_t;

  // exact conversion of a sampled integer
  function automatic logic [63:0] int_to_f64(logic signed [31:0] value);
    logic [31:0] magnitude;
    logic [30:0] shifted;
    int unsigned lead;
    magnitude = value[31] ? 32'(-value) : 32'(value);
    if (magnitude == '0) return 64'd0;
    lead = 0;
    for (int i = 0; i < 32; i++) begin
      if (magnitude[i]) lead = 31 - i;
    end
    shifted = 31'(magnitude << lead);
    return {value[31], 11'(1023 + 31 - lead), shifted, 21'd0};
  endfunction

endpackage
