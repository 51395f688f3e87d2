module rf_formal_fifo #(
  parameter int unsigned DEPTH = 4,
  parameter int unsigned DATA_W = 2,
  parameter int unsigned INDEX_W = 4
) (
  input logic clk,
  input logic rst_n,
  input logic flush,
  input logic in_valid,
  input logic [DATA_W-1:0] in_data,
  input logic out_ready
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic in_ready;
  logic out_valid;
  logic [DATA_W-1:0] out_data;
  logic [COUNT_W-1:0] count;

  rf_fifo #(
    .data_t(logic [DATA_W-1:0]),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ghost push and pop indices, restarted by a flush
  logic [INDEX_W-1:0] pushed;
  logic [INDEX_W-1:0] popped;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
    end else if (flush) begin
      pushed <= '0;
      popped <= '0;
    end else begin
      if (push) pushed <= pushed + 1'b1;
      if (pop) popped <= popped + 1'b1;
    end
  end

  // one watched entry at an arbitrary index
  logic [INDEX_W-1:0] watch_index;
  logic [DATA_W-1:0] watch_data;
  logic watch_held;

  // no initial value, so the solver picks the index
  always_ff @(posedge clk) watch_index <= watch_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_held <= 1'b0;
      watch_data <= '0;
    end else if (flush) begin
      watch_held <= 1'b0;
    end else if (push && pushed == watch_index) begin
      watch_held <= 1'b1;
      watch_data <= in_data;
    end else if (pop && popped == watch_index) begin
      watch_held <= 1'b0;
    end
  end

  // checks
  always_comb begin
    if (started && rst_n) begin
      assert (32'(count) <= DEPTH);
      assert (count == COUNT_W'(pushed - popped));
      assert (32'(INDEX_W'(pushed - popped)) <= DEPTH);
      assert (out_valid == (pushed != popped));
      assert (in_ready == (32'(count) < DEPTH));
      if (!flush && pop && popped == watch_index) begin
        assert (watch_held);
        assert (out_data == watch_data);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (count == COUNT_W'(DEPTH) && pushed == INDEX_W'(DEPTH + 1) && pop);
    end
  end

endmodule
