module rf_ntt #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type cmd_t = rf_pkg::rf_ntt_cmd_t,
    parameter type done_t = rf_pkg::rf_ntt_done_t
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] flush,

    input  logic  [1:0] cmd_valid,
    output logic  [1:0] cmd_ready,
    input  cmd_t  [1:0] cmd,
    output logic  [1:0] done_valid,
    output done_t [1:0] done,

    input logic [1:0] coef_in_valid,
    output logic [1:0] coef_in_ready,
    input logic [1:0][rf_pkg::RF_COEF_W-1:0] coef_in,
    output logic [1:0] coef_out_valid,
    input logic [1:0] coef_out_ready,
    output logic [1:0][rf_pkg::RF_COEF_W-1:0] coef_out,

    input rf_pkg::rf_scalars_t [1:0] scalars,

    output logic [1:0] tw_req_valid,
    output logic [1:0] tw_inverse,
    output logic [1:0][9:0] tw_index,
    input logic [1:0][15:0] tw_data
);

  import rf_pkg::*;

  localparam int unsigned CTX = 2;
  localparam int unsigned COEFS = rf_ntt_part_coefs(CFG);
  localparam int unsigned ADDR_W = $clog2(COEFS);
  localparam int unsigned C_W = RF_COEF_W;

  typedef logic [ADDR_W-1:0] addr_t;

  // command accept

  logic [CTX-1:0] busy;
  logic [CTX-1:0] accept;
  logic [CTX-1:0] port_start;
  logic [CTX-1:0] core_start;
  logic [CTX-1:0] port_busy;
  logic [CTX-1:0] port_finish;
  logic [CTX-1:0] core_finish;
  logic [CTX-1:0] core_flag;
  logic [CTX-1:0][31:0] core_norm;
  logic [CTX-1:0][31:0] running_norm;
  logic [CTX-1:0] norm_clear;
  logic [CTX-1:0] norm_add_valid;
  logic [CTX-1:0][31:0] norm_add_value;

  always_comb begin
    for (int unsigned c = 0; c < CTX; c++) begin
      cmd_ready[c] = !busy[c] && !flush[c];
      accept[c] = cmd_valid[c] && cmd_ready[c];
      port_start[c] = accept[c] && (cmd[c].op inside {RF_NTT_LOAD, RF_NTT_STORE, RF_NTT_CLEAR});
      core_start[c] = accept[c] && !port_start[c];
      norm_clear[c] = port_start[c] && (cmd[c].op == RF_NTT_CLEAR || cmd[c].signed_load);
    end
  end

  // every command ends with one done beat, the norm is the context's running sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
      done_valid <= '0;
      done <= '0;
    end else begin
      for (int unsigned c = 0; c < CTX; c++) begin
        done_valid[c] <= 1'b0;
        if (flush[c]) begin
          busy[c] <= 1'b0;
          done[c] <= '0;
        end else begin
          if (accept[c]) busy[c] <= 1'b1;
          if (port_finish[c] || core_finish[c]) begin
            busy[c] <= 1'b0;
            done_valid[c] <= 1'b1;
            done[c] <= '0;
            done[c].flag <= core_finish[c] && core_flag[c];
            done[c].norm <= core_finish[c] ? core_norm[c] : running_norm[c];
          end
        end
      end
    end
  end

  // shared datapath

  logic core_owner;
  logic [3:0] core_rd_valid;
  logic [3:0][ADDR_W-1:0] core_rd_addr;
  logic [3:0][C_W-1:0] core_rd_data;
  logic [3:0] core_wr_valid;
  logic [3:0][ADDR_W-1:0] core_wr_addr;
  logic [3:0][C_W-1:0] core_wr_data;

  rf_ntt_core #(
      .CFG(CFG),
      .cmd_t(cmd_t),
      .ADDR_W(ADDR_W)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(core_start),
      .cmd(cmd),
      .finish(core_finish),
      .finish_flag(core_flag),
      .norm(core_norm),
      .running_norm(running_norm),
      .scalars(scalars),
      .norm_clear(norm_clear),
      .norm_add_valid(norm_add_valid),
      .norm_add_value(norm_add_value),
      .tw_req_valid(tw_req_valid),
      .tw_inverse(tw_inverse),
      .tw_index(tw_index),
      .tw_data(tw_data),
      .owner(core_owner),
      .rd_valid(core_rd_valid),
      .rd_addr(core_rd_addr),
      .rd_data(core_rd_data),
      .wr_valid(core_wr_valid),
      .wr_addr(core_wr_addr),
      .wr_data(core_wr_data)
  );

  // one partition and one stream port per context

  logic [CTX-1:0][3:0][C_W-1:0] part_rd_data;
  logic [CTX-1:0] port_rd_valid;
  addr_t [CTX-1:0] port_rd_addr;
  logic [CTX-1:0][3:0] port_wr_valid;
  logic [CTX-1:0][3:0][ADDR_W-1:0] port_wr_addr;
  logic [CTX-1:0][3:0][C_W-1:0] port_wr_data;
  logic [1:0] core_owner_q;

  // the partitions answer two cycles after the request
  always_ff @(posedge clk) core_owner_q <= {core_owner_q[0], core_owner};

  assign core_rd_data = part_rd_data[core_owner_q[1]];

  for (genvar c = 0; c < CTX; c++) begin : g_ctx
    logic mine;
    logic [3:0] rd_valid;
    logic [3:0][ADDR_W-1:0] rd_addr;
    logic [3:0] wr_valid;
    logic [3:0][ADDR_W-1:0] wr_addr;
    logic [3:0][C_W-1:0] wr_data;

    rf_ntt_port #(
        .ADDR_W(ADDR_W)
    ) u_port (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush[c]),
        .start(port_start[c]),
        .op(cmd[c].op),
        .base(addr_t'(cmd[c].a)),
        .logn(cmd[c].logn),
        .signed_load(cmd[c].signed_load),
        .q(scalars[c].q),
        .barrett(scalars[c].barrett),
        .busy(port_busy[c]),
        .finish(port_finish[c]),
        .norm_valid(norm_add_valid[c]),
        .norm_value(norm_add_value[c]),
        .coef_in_valid(coef_in_valid[c]),
        .coef_in_ready(coef_in_ready[c]),
        .coef_in(coef_in[c]),
        .coef_out_valid(coef_out_valid[c]),
        .coef_out_ready(coef_out_ready[c]),
        .coef_out(coef_out[c]),
        .rd_valid(port_rd_valid[c]),
        .rd_addr(port_rd_addr[c]),
        .rd_data(part_rd_data[c][0]),
        .wr_valid(port_wr_valid[c]),
        .wr_addr(port_wr_addr[c]),
        .wr_data(port_wr_data[c])
    );

    // a context runs one command at a time, so the two sources never overlap
    assign mine = (core_owner == 1'(c));

    always_comb begin
      rd_valid = mine ? core_rd_valid : 4'b0000;
      rd_addr  = core_rd_addr;
      if (port_rd_valid[c]) begin
        rd_valid[0] = 1'b1;
        rd_addr[0]  = port_rd_addr[c];
      end
      wr_valid = port_wr_valid[c];
      wr_addr  = port_wr_addr[c];
      wr_data  = port_wr_data[c];
      if (mine && core_wr_valid != '0) begin
        wr_valid = core_wr_valid;
        wr_addr  = core_wr_addr;
        wr_data  = core_wr_data;
      end
    end

    rf_ntt_mem #(
        .COEFS(COEFS)
    ) u_mem (
        .clk(clk),
        .rst_n(rst_n),
        .rd_valid(rd_valid),
        .rd_addr(rd_addr),
        .rd_data(part_rd_data[c]),
        .wr_valid(wr_valid),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < CTX; c++) begin : g_check
    a_port_alone_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_rd_valid[c] |-> !(core_owner == 1'(c) && core_rd_valid != '0));
    a_port_alone_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_wr_valid[c] != '0 |-> !(core_owner == 1'(c) && core_wr_valid != '0));
    a_cmd_hold :
    assert property (@(posedge clk) disable iff (!rst_n || flush[c])
      cmd_valid[c] && !cmd_ready[c] |=> cmd_valid[c]);
    a_one_finish :
    assert property (@(posedge clk) disable iff (!rst_n) !(port_finish[c] && core_finish[c]));
    a_done_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      (port_finish[c] || core_finish[c]) |-> busy[c]);
    a_port_op :
    assert property (@(posedge clk) disable iff (!rst_n) port_start[c] |-> !port_busy[c]);
  end
`endif

endmodule
