module rf_ntru_ctrl_rows #(
    parameter type beat_t = rf_pkg::rf_small_beat_t,
    parameter type gcd_req_t = rf_ntru_gcd_pkg::gcd_req_t,
    parameter type gcd_rsp_t = rf_ntru_gcd_pkg::gcd_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic job_valid,
    input rf_ntru_solve_pkg::row_job_e job_kind,
    input rf_ntru_pkg::row_addr_t job_base0,
    input rf_ntru_pkg::row_addr_t job_base1,
    input rf_ntru_pkg::row_addr_t job_dest0,
    input rf_ntru_pkg::row_addr_t job_dest1,
    input rf_ntru_pkg::row_addr_t job_rows,
    output logic job_done,
    output logic range_ok,

    input  logic  small_in_valid,
    output logic  small_in_ready,
    input  beat_t small_in,

    output logic  small_out_valid,
    input  logic  small_out_ready,
    output beat_t small_out,

    input logic gcd_serve,
    input rf_ntru_pkg::row_addr_t gcd_rf,
    input rf_ntru_pkg::row_addr_t gcd_rg,
    input rf_ntru_pkg::row_addr_t gcd_u,
    input rf_ntru_pkg::row_addr_t gcd_v,
    input logic gcd_req_valid,
    input gcd_req_t gcd_req,
    output logic gcd_rsp_valid,
    output gcd_rsp_t gcd_rsp,

    output logic row_valid,
    input logic row_ready,
    output logic row_write,
    output rf_ntru_pkg::row_addr_t row_addr,
    output rf_ntru_pkg::row_t row_wdata,
    input logic row_rvalid,
    input rf_ntru_pkg::row_t row_rdata
);

  import rf_ntru_pkg::*;
  import rf_ntru_solve_pkg::*;

  localparam int unsigned COEF_W = rf_pkg::RF_COEF_W;
  localparam int unsigned ITEM_W = ROW_ADDR_W + 1;
  localparam int unsigned READ_LATENCY = 2;
  localparam int signed RANGE_LIMIT = 127;

  typedef logic [ITEM_W-1:0] item_t;
  typedef logic [ROW_WORDS-1:0][COEF_W-1:0] coefs_t;

  // the factor -q of F = q v and G = q u, low digit then the top word
  localparam word_t KQ_LOW = word_t'((1 << DIGIT_W) - FALCON_Q);
  localparam word_t KQ_HIGH = '1;

  row_job_e kind_q;
  row_addr_t base0_q;
  row_addr_t base1_q;
  row_addr_t dest0_q;
  row_addr_t dest1_q;
  item_t rows_q;
  item_t issue_q;
  item_t retire_q;
  logic slot_q;
  logic [READ_LATENCY-1:0] read_q;
  row_t hold_q;
  logic hold_valid_q;
  logic [1:0] coef_count_q;
  coefs_t coefs_q;
  logic full_q;
  logic bad_q;
  logic [1:0] beat_q;

  item_t total;
  logic issue_read;
  logic issue_write;
  item_t write_item;
  logic last_write;
  logic last_check;
  logic in_fire;
  logic out_fire;

  // item i is row i of the first block, then row i - rows of the second
  function automatic row_addr_t item_row(row_addr_t first, row_addr_t second, item_t rows,
                                         item_t item);
    if (item < rows) return first + row_addr_t'(item);
    return second + row_addr_t'(item - rows);
  endfunction

  function automatic logic digit_in_range(logic [DIGIT_W-1:0] digit);
    int signed value;
    value = 32'(signed'(digit));
    return value >= -RANGE_LIMIT && value <= RANGE_LIMIT;
  endfunction

  assign total = (kind_q == JOB_FILL) ? 2 * rows_q + item_t'(KQ_ROWS) : 2 * rows_q;

  // request of the active job, one a cycle

  assign in_fire = small_in_valid && small_in_ready;
  assign small_in_ready = kind_q == JOB_INTAKE && !full_q;
  assign out_fire = small_out_valid && small_out_ready;

  always_comb begin
    issue_read  = 1'b0;
    issue_write = 1'b0;
    write_item  = issue_q;
    unique case (kind_q)
      JOB_INTAKE: issue_write = full_q;
      JOB_FILL: issue_write = issue_q < total;
      JOB_MOVE: begin
        issue_read  = !slot_q && issue_q < total;
        issue_write = slot_q && hold_valid_q;
        write_item  = retire_q;
      end
      JOB_CHECK: issue_read = issue_q < total;
      JOB_READ: issue_read = issue_q < total && !hold_valid_q && read_q == '0 && beat_q == '0;
      default: ;
    endcase
  end

  always_comb begin
    row_valid = issue_read || issue_write;
    row_write = issue_write;
    row_addr  = item_row(base0_q, base1_q, rows_q, issue_q);
    row_wdata = '0;
    unique case (kind_q)
      JOB_INTAKE: begin
        for (int w = 0; w < ROW_WORDS; w++) row_wdata[w] = word_t'(signed'(coefs_q[w]));
      end
      JOB_FILL: begin
        if (issue_q == 2 * rows_q) begin
          row_addr = dest0_q;
          row_wdata[0] = KQ_LOW;
        end else if (issue_q == 2 * rows_q + 1) begin
          row_addr = dest0_q + row_addr_t'(1);
          row_wdata[0] = KQ_HIGH;
        end
      end
      JOB_MOVE: begin
        if (issue_write) begin
          row_addr  = item_row(dest0_q, dest1_q, rows_q, write_item);
          row_wdata = hold_q;
        end
      end
      default: ;
    endcase
    if (gcd_serve) begin
      row_valid = gcd_req_valid;
      row_write = gcd_req.write;
      row_wdata = '0;
      row_wdata[0] = word_t'(gcd_req.wdata);
      unique case (gcd_req.value)
        rf_ntru_gcd_pkg::VALUE_RF: row_addr = gcd_rf + row_addr_t'(gcd_req.index);
        rf_ntru_gcd_pkg::VALUE_RG: row_addr = gcd_rg + row_addr_t'(gcd_req.index);
        rf_ntru_gcd_pkg::VALUE_U: row_addr = gcd_u + row_addr_t'(gcd_req.index);
        default: row_addr = gcd_v + row_addr_t'(gcd_req.index);
      endcase
    end
  end

  assign last_write = issue_write && write_item + 1 == total;
  assign last_check = kind_q == JOB_CHECK && retire_q == total;

  always_comb begin
    job_done = 1'b0;
    unique case (kind_q)
      JOB_INTAKE, JOB_FILL, JOB_MOVE: job_done = last_write;
      JOB_CHECK: job_done = last_check;
      JOB_READ: job_done = out_fire && small_out.last;
      default: ;
    endcase
  end
  assign range_ok = !bad_q;

  // output beats of a read job, four a row
  assign small_out_valid = kind_q == JOB_READ && hold_valid_q;
  assign small_out.value = COEF_W'(hold_q[beat_q]);
  assign small_out.last = retire_q + 1 == total && beat_q == 2'd3;

  // job registers, cleared whenever no job runs
  logic clear;

  assign clear = flush || job_done || (kind_q == JOB_NONE && !job_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= JOB_NONE;
      base0_q <= '0;
      base1_q <= '0;
      dest0_q <= '0;
      dest1_q <= '0;
      rows_q <= '0;
      issue_q <= '0;
      retire_q <= '0;
      slot_q <= 1'b0;
      read_q <= '0;
      hold_q <= '0;
      hold_valid_q <= 1'b0;
      coef_count_q <= '0;
      coefs_q <= '0;
      full_q <= 1'b0;
      bad_q <= 1'b0;
      beat_q <= '0;
    end else if (clear) begin
      kind_q <= JOB_NONE;
      base0_q <= '0;
      base1_q <= '0;
      dest0_q <= '0;
      dest1_q <= '0;
      rows_q <= '0;
      issue_q <= '0;
      retire_q <= '0;
      slot_q <= 1'b0;
      read_q <= '0;
      hold_q <= '0;
      hold_valid_q <= 1'b0;
      coef_count_q <= '0;
      coefs_q <= '0;
      full_q <= 1'b0;
      bad_q <= 1'b0;
      beat_q <= '0;
    end else if (kind_q == JOB_NONE) begin
      kind_q  <= job_kind;
      base0_q <= job_base0;
      base1_q <= job_base1;
      dest0_q <= job_dest0;
      dest1_q <= job_dest1;
      rows_q  <= item_t'(job_rows);
    end else begin
      slot_q <= !slot_q;
      read_q <= {read_q[READ_LATENCY-2:0], issue_read};
      if (issue_read || issue_write && kind_q != JOB_MOVE) issue_q <= issue_q + 1;

      unique case (kind_q)
        JOB_INTAKE: begin
          if (in_fire) begin
            coefs_q[coef_count_q] <= small_in.value;
            coef_count_q <= coef_count_q + 1;
            full_q <= coef_count_q == 2'd3;
          end
          if (issue_write) full_q <= 1'b0;
        end
        JOB_MOVE: begin
          if (row_rvalid) begin
            hold_q <= row_rdata;
            hold_valid_q <= 1'b1;
          end else if (issue_write) begin
            hold_valid_q <= 1'b0;
          end
          if (issue_write) retire_q <= retire_q + 1;
        end
        JOB_CHECK: begin
          if (row_rvalid) begin
            retire_q <= retire_q + 1;
            for (int w = 0; w < ROW_WORDS; w++) begin
              if (!digit_in_range(row_rdata[w][DIGIT_W-1:0])) bad_q <= 1'b1;
            end
          end
        end
        JOB_READ: begin
          if (row_rvalid) begin
            hold_q <= row_rdata;
            hold_valid_q <= 1'b1;
          end
          if (out_fire) begin
            beat_q <= beat_q + 1;
            if (beat_q == 2'd3) begin
              hold_valid_q <= 1'b0;
              retire_q <= retire_q + 1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // gcd reads return in order, two cycles after their request
  logic [READ_LATENCY-1:0] gcd_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gcd_pipe_q <= '0;
    else if (flush || !gcd_serve) gcd_pipe_q <= '0;
    else gcd_pipe_q <= {gcd_pipe_q[READ_LATENCY-2:0], gcd_req_valid && !gcd_req.write};
  end

  assign gcd_rsp_valid = gcd_pipe_q[READ_LATENCY-1];
  assign gcd_rsp.rdata = row_rdata[0][DIGIT_W-1:0];

`ifndef SYNTHESIS
  a_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> row_ready);
  a_job_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> kind_q == JOB_NONE && !gcd_serve);
  a_gcd_alone :
  assert property (@(posedge clk) disable iff (!rst_n) gcd_serve |-> kind_q == JOB_NONE);
  a_gcd_response :
  assert property (@(posedge clk) disable iff (!rst_n) gcd_rsp_valid |-> row_rvalid);
  a_intake_last :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> small_in.last == (issue_q + 1 == total && coef_count_q == 2'd3));
  a_move_slot :
  assert property (@(posedge clk) disable iff (!rst_n) kind_q == JOB_MOVE && row_rvalid |-> !hold_valid_q || issue_write);
`endif

endmodule
