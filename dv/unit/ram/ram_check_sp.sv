module ram_check_sp #(
    parameter int unsigned WIDTH = 128,
    parameter int unsigned DEPTH = 512
) (
    input logic clk,
    input logic run,
    output int unsigned errors,
    output int unsigned reads
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic enable = 1'b0;
  logic write = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] held;
  logic read_q = 1'b0;
  int unsigned filled = 0;

  rf_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .enable(enable),
      .write(write),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = WIDTH'($urandom()) << i;
    return word;
  endfunction

  initial begin
    errors = 0;
    reads = 0;
  end

  // every word written once, then random reads and writes, the output held between reads
  always @(negedge clk) begin
    if (read_q) begin
      held = rdata;
      if (rdata !== expected) begin
        errors++;
        if (errors < 5) $display("ERROR rf_ram_sp %0d x %0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end else if (reads != 0 && rdata !== held) begin
      errors++;
      if (errors < 5) $display("ERROR rf_ram_sp %0d x %0d: output changed without a read", DEPTH, WIDTH);
    end
    enable = 1'b0;
    write = 1'b0;
    if (run && filled < DEPTH) begin
      enable = 1'b1;
      write = 1'b1;
      addr = ADDR_W'(filled);
      wdata = random_word();
    end else if (run) begin
      enable = ($urandom_range(99, 0) < 80);
      write = ($urandom_range(99, 0) < 40);
      addr = ADDR_W'($urandom_range(DEPTH - 1, 0));
      wdata = random_word();
    end
  end

  always @(posedge clk) begin
    read_q <= enable && !write;
    if (enable && !write) begin
      expected <= model[addr];
      reads <= reads + 1;
    end
    if (enable && write) begin
      model[addr] <= wdata;
      if (filled < DEPTH) filled <= filled + 1;
    end
  end

endmodule
