module rf_ntru_clear #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type cmd_t = rf_ntru_pkg::rf_ntru_cmd_t,
    parameter type done_t = rf_ntru_pkg::rf_ntru_done_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic  cmd_valid,
    output logic  cmd_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the kind of the command is read
    input  cmd_t  cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  done_valid,
    output done_t done,
    output logic  busy,

    output logic [rf_ntru_pkg::GROUP_ROWS-1:0] rd_valid,
    output rf_ntru_pkg::row_addr_t [rf_ntru_pkg::GROUP_ROWS-1:0] rd_row,

    output logic [rf_ntru_pkg::GROUP_ROWS-1:0] wr_valid,
    output rf_ntru_pkg::row_addr_t [rf_ntru_pkg::GROUP_ROWS-1:0] wr_row,
    output rf_ntru_pkg::row_t [rf_ntru_pkg::GROUP_ROWS-1:0] wr_data
);

  import rf_ntru_pkg::*;

  localparam int unsigned ROWS = 2 << CFG.max_logn;
  localparam int unsigned STEPS = ROWS / GROUP_ROWS;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned COUNT_W = 16;

  typedef logic [STEP_W-1:0] step_t;

  logic  running;
  logic  sweep;
  step_t step;

  assign cmd_ready = !running && !sweep && !flush;
  assign busy = running || sweep;

  // four consecutive rows from a multiple of four take the four banks
  always_comb begin
    for (int unsigned q = 0; q < GROUP_ROWS; q++) begin
      wr_valid[q] = running;
      wr_row[q]   = row_addr_t'({step, 2'(q)});
      wr_data[q]  = '0;
    end
  end

  // the read registers of the banks still hold the last rows read before the clear, so a
  // read of rows 0 to 3, already zero, replaces them
  always_comb begin
    for (int unsigned q = 0; q < GROUP_ROWS; q++) begin
      rd_valid[q] = sweep;
      rd_row[q]   = row_addr_t'(q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      sweep <= 1'b0;
      step <= '0;
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      done_valid <= 1'b0;
      if (cmd_valid && cmd_ready) begin
        running <= 1'b1;
        step <= '0;
      end
      if (running) begin
        step <= step + step_t'(1);
        if (step == step_t'(STEPS - 1)) begin
          running <= 1'b0;
          sweep   <= 1'b1;
        end
      end
      if (sweep) begin
        sweep <= 1'b0;
        done_valid <= 1'b1;
        done.op <= NTRU_CLEAR;
      end
      if (flush) begin
        running <= 1'b0;
        sweep <= 1'b0;
        done_valid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [COUNT_W-1:0] elapsed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) elapsed <= '0;
    else if (cmd_valid && cmd_ready) elapsed <= COUNT_W'(1);
    else if (busy) elapsed <= elapsed + COUNT_W'(1);
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    done_valid |-> 32'(elapsed) == op_cycles(
      NTRU_CLEAR, CFG.max_logn
  ));
  a_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |-> cmd.op == NTRU_CLEAR);
`endif

endmodule
