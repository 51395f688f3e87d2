module rf_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 4,
    parameter bit CLEAR_ON_FLUSH = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    output logic in_ready,
    input data_t in_data,
    output logic out_valid,
    input logic out_ready,
    output data_t out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  data_t store[DEPTH];
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] wr_ptr;
  logic push;
  logic pop;

  assign in_ready = (count != DEPTH[$clog2(DEPTH+1)-1:0]);
  assign out_valid = (count != '0);
  assign out_data = store[rd_ptr];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else if (flush) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= next_ptr(wr_ptr);
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      if (push && !pop) count <= count + 1'b1;
      else if (pop && !push) count <= count - 1'b1;
    end
  end

  // entries that can hold key-dependent data are zeroed by a flush as well as by reset
  if (CLEAR_ON_FLUSH) begin : g_cleared
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < DEPTH; i++) store[i] <= '0;
      end else if (flush) begin
        for (int i = 0; i < DEPTH; i++) store[i] <= '0;
      end else if (push) begin
        store[wr_ptr] <= in_data;
      end
    end
  end else begin : g_kept
    always_ff @(posedge clk) begin
      if (push) store[wr_ptr] <= in_data;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush) in_valid && !in_ready |=> in_valid);
  if (CLEAR_ON_FLUSH) begin : g_clear_check
    a_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == '0 && store[0] == '0);
  end
`endif

endmodule
