module rf_formal_skid #(
  parameter int unsigned DATA_W = 2,
  parameter int unsigned INDEX_W = 3
) (
  input logic clk,
  input logic rst_n,
  input logic in_valid,
  input logic [DATA_W-1:0] in_data,
  input logic out_ready
);

  logic in_ready;
  logic out_valid;
  logic [DATA_W-1:0] out_data;

  rf_skid #(
    .data_t(logic [DATA_W-1:0])
  ) u_skid (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ghost push and pop indices
  logic [INDEX_W-1:0] pushed;
  logic [INDEX_W-1:0] popped;
  logic [INDEX_W-1:0] held;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign held = pushed - popped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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

  always_ff @(posedge clk) watch_index <= watch_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_held <= 1'b0;
      watch_data <= '0;
    end else if (push && pushed == watch_index) begin
      watch_held <= 1'b1;
      watch_data <= in_data;
    end else if (pop && popped == watch_index) begin
      watch_held <= 1'b0;
    end
  end

  // stall input for the output hold check
  logic stalled;
  logic [DATA_W-1:0] stalled_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled <= 1'b0;
      stalled_data <= '0;
    end else begin
      stalled <= out_valid && !out_ready;
      stalled_data <= out_data;
    end
  end

  // checks
  always_comb begin
    if (started && rst_n) begin
      assert (held <= 2);
      assert (out_valid == (held != 0));
      assert (in_ready == (held < 2));
      if (stalled) begin
        assert (out_valid);
        assert (out_data == stalled_data);
      end
      if (pop && popped == watch_index) begin
        assert (watch_held);
        assert (out_data == watch_data);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (held == 2 && pop);
    end
  end

endmodule
