module rf_ntt_port #(
    parameter int unsigned ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic start,
    input rf_pkg::rf_ntt_op_e op,
    input logic [ADDR_W-1:0] base,
    input logic [3:0] logn,
    input logic signed_load,
    input logic [rf_pkg::RF_Q_W-1:0] q,
    input logic [31:0] barrett,
    output logic busy,
    output logic finish,

    output logic norm_valid,
    output logic [31:0] norm_value,

    input logic coef_in_valid,
    output logic coef_in_ready,
    input logic [rf_pkg::RF_COEF_W-1:0] coef_in,

    output logic coef_out_valid,
    input logic coef_out_ready,
    output logic [rf_pkg::RF_COEF_W-1:0] coef_out,

    output logic rd_valid,
    output logic [ADDR_W-1:0] rd_addr,
    input logic [rf_pkg::RF_COEF_W-1:0] rd_data,

    output logic [3:0] wr_valid,
    output logic [3:0][ADDR_W-1:0] wr_addr,
    output logic [3:0][rf_pkg::RF_COEF_W-1:0] wr_data
);

  import rf_pkg::*;

  localparam int unsigned C_W = RF_COEF_W;
  localparam int unsigned Q_W = RF_Q_W;
  localparam int unsigned REDUCE_STAGES = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned COUNT_W = RF_LOGN_LIMIT + 1;

  typedef enum logic [1:0] {
    PORT_IDLE,
    PORT_LOAD,
    PORT_STORE,
    PORT_CLEAR
  } port_e;

  port_e state;
  logic [ADDR_W-1:0] origin;
  logic [COUNT_W-1:0] total;
  logic [COUNT_W-1:0] issued;
  logic [COUNT_W-1:0] retired;
  logic signed_mode;

  assign busy = (state != PORT_IDLE);

  // load: reduce each value mod q on the way in

  logic accept;
  logic [C_W-1:0] magnitude;
  logic negative;
  logic [REDUCE_STAGES-1:0] load_valid;
  logic [REDUCE_STAGES-1:0] load_negative;
  logic [REDUCE_STAGES-1:0][ADDR_W-1:0] load_addr;
  logic [C_W-1:0] magnitude_q;
  logic [C_W+Q_W-1:0] unused_product;
  logic [Q_W-1:0] remainder;
  logic [Q_W-1:0] stored;

  assign coef_in_ready = (state == PORT_LOAD) && (issued != total);
  assign accept = coef_in_valid && coef_in_ready;
  assign negative = signed_mode && coef_in[C_W-1];
  assign magnitude = negative ? C_W'(-coef_in) : coef_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= '0;
    end else if (flush) begin
      load_valid <= '0;
    end else begin
      load_valid <= {load_valid[REDUCE_STAGES-2:0], accept};
    end
  end

  // values move only with an accepted coefficient, so the reduction stages drain to zero
  always_ff @(posedge clk) begin
    magnitude_q <= accept ? magnitude : '0;
    load_negative <= {load_negative[REDUCE_STAGES-2:0], accept && negative};
    load_addr <= {load_addr[REDUCE_STAGES-2:0], origin + ADDR_W'(issued)};
  end

  rf_ntt_modmul #(
      .A_W(C_W)
  ) u_reduce (
      .clk(clk),
      .q(q),
      .barrett(barrett),
      .a(magnitude_q),
      .b(Q_W'(1)),
      .product(unused_product),
      .result(remainder)
  );

  assign stored = (load_negative[REDUCE_STAGES-1] && remainder != '0) ? q - remainder : remainder;

  // squared norm of signed loads, from the values as given
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) norm_valid <= 1'b0;
    else norm_valid <= accept && signed_mode && !flush;
  end

  always_ff @(posedge clk) begin
    norm_value <= accept ? 32'(magnitude) * 32'(magnitude) : '0;
  end

  // store: reads run ahead of the output fifo by at most its depth, and the memory answers
  // two cycles after the request

  logic read_now;
  logic read_sent;
  logic read_back;
  logic out_push_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_pop;

  assign read_now = (state == PORT_STORE) && (issued != total) &&
    (32'(out_count) + 32'(read_sent) + 32'(read_back) < OUT_DEPTH);
  assign out_pop = coef_out_valid && coef_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_sent <= 1'b0;
      read_back <= 1'b0;
    end else if (flush) begin
      read_sent <= 1'b0;
      read_back <= 1'b0;
    end else begin
      read_sent <= read_now;
      read_back <= read_sent;
    end
  end

  rf_fifo #(
      .data_t(logic [C_W-1:0]),
      .DEPTH(OUT_DEPTH),
      .CLEAR_ON_FLUSH(1'b1)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(read_back),
      .in_ready(out_push_ready),
      .in_data(rd_data),
      .out_valid(coef_out_valid),
      .out_ready(coef_out_ready),
      .out_data(coef_out),
      .count(out_count)
  );

  // clear: four banks per cycle

  logic clear_now;

  assign clear_now = (state == PORT_CLEAR) && (issued != total);

  // memory requests

  // a clear also reads back the group it wrote the cycle before, which leaves zero in the
  // read register of every bank once the partition has been cleared
  always_comb begin
    rd_valid = read_now || (clear_now && issued != '0);
    rd_addr  = clear_now ? origin + ADDR_W'(issued) - ADDR_W'(4) : origin + ADDR_W'(issued);
    wr_valid = '0;
    wr_addr  = '0;
    wr_data  = '0;
    if (load_valid[REDUCE_STAGES-1]) begin
      wr_valid[0] = 1'b1;
      wr_addr[0]  = load_addr[REDUCE_STAGES-1];
      wr_data[0]  = C_W'(stored);
    end
    if (clear_now) begin
      for (int unsigned p = 0; p < 4; p++) begin
        wr_valid[p] = 1'b1;
        wr_addr[p]  = origin + ADDR_W'(issued) + ADDR_W'(p);
      end
    end
  end

  // sequence

  logic [COUNT_W-1:0] step;

  always_comb begin
    step = '0;
    if (accept || read_now) step = COUNT_W'(1);
    else if (clear_now) step = COUNT_W'(4);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PORT_IDLE;
      origin <= '0;
      total <= '0;
      issued <= '0;
      retired <= '0;
      signed_mode <= 1'b0;
      finish <= 1'b0;
    end else if (flush) begin
      state   <= PORT_IDLE;
      issued  <= '0;
      retired <= '0;
      finish  <= 1'b0;
    end else begin
      finish <= 1'b0;
      issued <= issued + step;
      if (load_valid[REDUCE_STAGES-1] || out_pop) retired <= retired + COUNT_W'(1);
      if (clear_now) retired <= retired + COUNT_W'(4);
      unique case (state)
        PORT_IDLE: begin
          if (start) begin
            origin <= base;
            total <= COUNT_W'(1) << logn;
            issued <= '0;
            retired <= '0;
            signed_mode <= signed_load;
            unique case (op)
              RF_NTT_LOAD: state <= PORT_LOAD;
              RF_NTT_STORE: state <= PORT_STORE;
              default: state <= PORT_CLEAR;
            endcase
          end
        end
        default: begin
          if (retired == total) begin
            state  <= PORT_IDLE;
            finish <= 1'b1;
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_back |-> out_push_ready);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == PORT_IDLE);
  a_one_retire :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_valid[REDUCE_STAGES-1] && out_pop));
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    coef_in_valid && !coef_in_ready && state == PORT_LOAD |=> coef_in_valid);
`endif

endmodule
