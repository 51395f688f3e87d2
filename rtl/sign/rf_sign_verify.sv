module rf_sign_verify #(
    parameter type region_req_t = rf_pkg::rf_region_req_t,
    parameter type region_rsp_t = rf_pkg::rf_region_rsp_t,
    parameter type ntt_cmd_t = rf_pkg::rf_ntt_cmd_t,
    parameter type ntt_done_t = rf_pkg::rf_ntt_done_t
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic clear,
    input logic [rf_sign_pkg::LOGN_W-1:0] logn,
    input logic [rf_sign_pkg::AW-1:0] n,
    input logic s2_range_bad,
    output logic done,
    output logic failed,

    // public key rows from the region
    output logic region_valid,
    output region_req_t region_req,
    input logic region_rsp_valid,
    input region_rsp_t region_rsp,

    // F partition of rf_ntt
    output logic ntt_cmd_valid,
    input logic ntt_cmd_ready,
    output ntt_cmd_t ntt_cmd,
    input logic ntt_done_valid,
    // only the flag of the verify is used here, raised when the check fails
    /* verilator lint_off UNUSEDSIGNAL */
    input ntt_done_t ntt_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ntt_load_valid,
    input logic ntt_load_ready,
    output logic [15:0] ntt_load
);

  import rf_pkg::*;
  import rf_sign_pkg::*;

  localparam int unsigned PK_COEFS = RF_ROW_W / RF_COEF_W;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PK,
    ST_VERIFY
  } state_e;

  state_e state;
  issue_e ntt_state;
  logic [4:0] step;

  // public key rows into the NTT partition at 2n
  logic [RF_ROW_W-1:0] pk_row_data;
  logic [$clog2(PK_COEFS+1)-1:0] pk_left;
  logic pk_pending;
  logic [AW-1:0] pk_read;
  logic [AW:0] pk_sent;
  logic pk_flow;

  assign pk_flow = state == ST_PK && ntt_state == ISSUE_WAIT && pk_left != '0;
  assign ntt_load_valid = pk_flow;
  assign ntt_load = pk_row_data[15:0];

  always_comb begin
    region_valid = state == ST_PK && step == 5'd1 && !pk_pending && pk_left == '0 &&
                   pk_sent != (AW + 1)'(n);
    region_req = '0;
    region_req.row = RF_RADDR_W'(rf_key_pk_row(32'(logn))) + RF_RADDR_W'(pk_read);
  end

  // NTT(h), then s1 + s2 h = c and the bound
  always_comb begin
    ntt_cmd_valid = 1'b0;
    ntt_cmd = '0;
    ntt_cmd.logn = logn;
    if (state == ST_PK) begin
      ntt_cmd_valid = step == '0;
      ntt_cmd.op = RF_NTT_LOAD;
      ntt_cmd.a = RF_NADDR_W'(n) << 1;
    end else if (state == ST_VERIFY) begin
      ntt_cmd_valid = 1'b1;
      ntt_cmd = verify_ntt(step, logn, n);
    end
    if (ntt_state != ISSUE_IDLE) ntt_cmd_valid = 1'b0;
  end

  assign done = state == ST_VERIFY && ntt_state == ISSUE_DONE && step == VERIFY_LAST;
  assign failed = state == ST_VERIFY && ntt_state == ISSUE_DONE && step == VERIFY_LAST &&
                  (ntt_done.flag || s2_range_bad);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      ntt_state <= ISSUE_IDLE;
      step <= '0;
      pk_row_data <= '0;
      pk_left <= '0;
      pk_pending <= 1'b0;
      pk_read <= '0;
      pk_sent <= '0;
    end else if (clear) begin
      state <= ST_IDLE;
      ntt_state <= ISSUE_IDLE;
      step <= '0;
      pk_row_data <= '0;
      pk_left <= '0;
      pk_pending <= 1'b0;
      pk_read <= '0;
      pk_sent <= '0;
    end else begin
      if (ntt_cmd_valid && ntt_cmd_ready) ntt_state <= ISSUE_WAIT;
      if (ntt_state == ISSUE_WAIT && ntt_done_valid) ntt_state <= ISSUE_DONE;

      unique case (state)
        ST_IDLE: begin
          if (start) begin
            step <= '0;
            pk_read <= '0;
            pk_sent <= '0;
            pk_left <= '0;
            pk_pending <= 1'b0;
            state <= ST_PK;
          end
        end

        ST_PK: begin
          if (step == '0 && ntt_state != ISSUE_IDLE) step <= 5'd1;
          if (region_valid) begin
            pk_pending <= 1'b1;
            pk_read <= pk_read + 1'b1;
          end
          if (region_rsp_valid && pk_pending) begin
            pk_pending <= 1'b0;
            pk_row_data <= region_rsp.rdata;
            pk_left <= ((pk_sent + (AW + 1)'(PK_COEFS)) > (AW + 1)'(n)) ?
                $bits(pk_left)'(n) : $bits(pk_left)'(PK_COEFS);
          end
          if (pk_flow && ntt_load_ready) begin
            pk_row_data <= pk_row_data >> RF_COEF_W;
            pk_left <= pk_left - 1'b1;
            pk_sent <= pk_sent + 1'b1;
          end
          if (step == 5'd1 && ntt_state == ISSUE_DONE) begin
            ntt_state <= ISSUE_IDLE;
            step <= '0;
            state <= ST_VERIFY;
          end
        end

        default: begin
          if (ntt_state == ISSUE_DONE) begin
            ntt_state <= ISSUE_IDLE;
            step <= step + 1'b1;
          end
          if (done) begin
            step <= '0;
            pk_row_data <= '0;
            state <= ST_IDLE;
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE);
  a_ntt_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    ntt_cmd_valid && !ntt_cmd_ready |=> ntt_cmd_valid && $stable(ntt_cmd));
`endif

endmodule
