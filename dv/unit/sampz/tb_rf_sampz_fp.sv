module tb_rf_sampz_fp;

  typedef logic [63:0] word_t;
  typedef logic [31:0] tag_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic add_valid;
  logic mul_valid;
  logic sub_op;
  word_t in_a;
  word_t in_b;
  tag_t in_tag;
  logic add_out_valid;
  logic mul_out_valid;
  word_t add_y;
  word_t mul_y;
  tag_t add_tag;
  tag_t mul_tag;

  always #5 clk = ~clk;

  rf_sampz_fadd #(
    .tag_t(tag_t)
  ) u_add (
    .clk(clk),
    .rst_n(rst_n),
    .kill(1'b0),
    .in_valid(add_valid),
    .in_a(in_a),
    .in_b(in_b),
    .in_sub(sub_op),
    .in_tag(in_tag),
    .out_valid(add_out_valid),
    .out_y(add_y),
    .out_tag(add_tag)
  );

  rf_sampz_fmul #(
    .tag_t(tag_t)
  ) u_mul (
    .clk(clk),
    .rst_n(rst_n),
    .kill(1'b0),
    .in_valid(mul_valid),
    .in_a(in_a),
    .in_b(in_b),
    .in_tag(in_tag),
    .out_valid(mul_out_valid),
    .out_y(mul_y),
    .out_tag(mul_tag)
  );

  localparam int unsigned MAX_VECTORS = 100000;
  word_t vec_a[MAX_VECTORS];
  word_t vec_b[MAX_VECTORS];
  word_t vec_y[MAX_VECTORS];
  int unsigned vec_op[MAX_VECTORS];
  int unsigned vectors;
  int unsigned checked;
  int unsigned errors;

  function automatic bit is_nan(word_t w);
    return (w[62:52] == '1) && (w[51:0] != '0);
  endfunction

  task automatic check(word_t got, tag_t index);
    word_t want;
    want = vec_y[index];
    checked++;
    if (is_nan(want) ? !is_nan(got) : (got !== want)) begin
      errors++;
      if (errors < 20) begin
        $display("mismatch op %0d a %016x b %016x got %016x want %016x", vec_op[index],
                 vec_a[index], vec_b[index], got, want);
      end
    end
  endtask

  always_ff @(posedge clk) begin
    if (add_out_valid) check(add_y, add_tag);
    if (mul_out_valid) check(mul_y, mul_tag);
  end

  initial begin
    int fd;
    int code;
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors file");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    vectors = 0;
    while (!$feof(fd) && vectors < MAX_VECTORS) begin
      code = $fscanf(fd, "%h %h %h %h\n", vec_op[vectors], vec_a[vectors], vec_b[vectors],
                     vec_y[vectors]);
      if (code == 4) vectors++;
      else if (code > 0) $fatal(1, "unparsed vector line %0d", vectors);
      else break;
    end
    $fclose(fd);
    if (vectors == 0) $fatal(1, "no vectors read");
    add_valid = 1'b0;
    mul_valid = 1'b0;
    checked = 0;
    errors = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int unsigned i = 0; i < vectors; i++) begin
      @(negedge clk);
      in_a = vec_a[i];
      in_b = vec_b[i];
      in_tag = i;
      sub_op = (vec_op[i] == 1);
      add_valid = (vec_op[i] != 2);
      mul_valid = (vec_op[i] == 2);
    end
    @(negedge clk);
    add_valid = 1'b0;
    mul_valid = 1'b0;
    repeat (10) @(posedge clk);
    if (checked != vectors) $fatal(1, "checked %0d of %0d vectors", checked, vectors);
    if (errors != 0) $fatal(1, "%0d of %0d vectors wrong", errors, vectors);
    $display("TEST PASSED rf_sampz fp units: %0d vectors", vectors);
    $finish;
  end

endmodule
