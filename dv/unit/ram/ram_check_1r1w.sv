module ram_check_1r1w #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 1024
) (
    input logic clk,
    input logic run,
    output int unsigned errors,
    output int unsigned reads
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic write = 1'b0;
  logic read = 1'b0;
  logic [ADDR_W-1:0] waddr = '0;
  logic [ADDR_W-1:0] raddr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] held;
  logic read_q = 1'b0;
  int unsigned filled = 0;

  rf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .write(write),
      .waddr(waddr),
      .wdata(wdata),
      .read (read),
      .raddr(raddr),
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

  // every word written once, then random traffic with a third of the reads on the written address
  always @(negedge clk) begin
    if (read_q) begin
      held = rdata;
      if (rdata !== expected) begin
        errors++;
        if (errors < 5) $display("ERROR rf_ram_1r1w %0d x %0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end else if (reads != 0 && rdata !== held) begin
      errors++;
      if (errors < 5) $display("ERROR rf_ram_1r1w %0d x %0d: output changed without a read", DEPTH, WIDTH);
    end
    write = 1'b0;
    read = 1'b0;
    if (run && filled < DEPTH) begin
      write = 1'b1;
      waddr = ADDR_W'(filled);
      wdata = random_word();
    end else if (run) begin
      write = ($urandom_range(99, 0) < 60);
      read = ($urandom_range(99, 0) < 60);
      waddr = ADDR_W'($urandom_range(DEPTH - 1, 0));
      raddr = ($urandom_range(2, 0) == 0) ? waddr : ADDR_W'($urandom_range(DEPTH - 1, 0));
      wdata = random_word();
    end
  end

  // a read of the address being written returns the old word
  always @(posedge clk) begin
    read_q <= read;
    if (read) begin
      expected <= model[raddr];
      reads <= reads + 1;
    end
    if (write) begin
      model[waddr] <= wdata;
      if (filled < DEPTH) filled <= filled + 1;
    end
  end

endmodule
