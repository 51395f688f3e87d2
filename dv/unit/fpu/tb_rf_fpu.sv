// expected values come from softfloatpy through gen_vectors.py. Every arithmetic NaN
// result of rf_fpu is the default quiet NaN 0x7FF8000000000000, which is also the NaN
// softfloatpy returns, so results are compared bit for bit, NaNs included.
module tb_rf_fpu #(
  parameter int unsigned FP_PIPES = 2
);
  import rf_pkg::*;

  localparam rf_cfg_t CFG = '{sampler_lanes: 2, fp_pipes: FP_PIPES, key_slots: 2, max_logn: 10};
  localparam longint MAX_CYCLES = 2_000_000;
  localparam int unsigned MAX_REPORTS = 20;

  typedef struct {
    rf_fpu_op_e op;
    rf_cplx_t x[4];
    rf_cplx_t y0;
    rf_cplx_t y1;
    int cls;
  } pipe_vec_t;

  typedef struct {
    rf_fdiv_op_e op;
    rf_f64_t a;
    rf_f64_t b;
    rf_f64_t y;
    int cls;
  } div_vec_t;

  typedef struct {
    int index;
    logic leaf;
    longint cycle;
  } issued_t;

  logic clk;
  logic rst_n = 1'b0;

  logic [FP_PIPES-1:0] pass_valid;
  logic [FP_PIPES-1:0] pass_ready;
  rf_fpu_req_t pass_req[FP_PIPES];
  logic [FP_PIPES-1:0] leaf_valid;
  logic [FP_PIPES-1:0] leaf_ready;
  rf_fpu_req_t leaf_req[FP_PIPES];
  logic [FP_PIPES-1:0] rsp_valid;
  logic [FP_PIPES-1:0] rsp_leaf;
  rf_fpu_rsp_t rsp[FP_PIPES];
  logic div_valid;
  logic div_ready;
  rf_fdiv_req_t div_req;
  logic div_rsp_valid;
  rf_fdiv_rsp_t div_rsp;

  rf_fpu #(
    .CFG(CFG)
  ) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (1'b0),
    .pass_valid   (pass_valid),
    .pass_ready   (pass_ready),
    .pass_req     (pass_req),
    .leaf_valid   (leaf_valid),
    .leaf_ready   (leaf_ready),
    .leaf_req     (leaf_req),
    .rsp_valid    (rsp_valid),
    .rsp_leaf     (rsp_leaf),
    .rsp          (rsp),
    .div_valid    (div_valid),
    .div_ready    (div_ready),
    .div_req      (div_req),
    .div_rsp_valid(div_rsp_valid),
    .div_rsp      (div_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  pipe_vec_t pipe_vecs[$];
  div_vec_t div_vecs[$];
  string class_names[$];
  issued_t pipe_sb[FP_PIPES][$];
  int div_sb[$];
  int pass_pending[FP_PIPES];

  longint cycle;
  int errors = 0;
  int reports = 0;
  int pipe_checked = 0;
  int div_checked = 0;
  int next_pipe = 0;
  int next_div = 0;
  int leaf_issued = 0;
  int pass_stalls = 0;
  logic div_hold = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  function automatic string class_name(int cls);
    return (cls < class_names.size()) ? class_names[cls] : "unknown";
  endfunction

  function automatic string cplx_str(rf_cplx_t value);
    return $sformatf("(%016h, %016h)", value.re, value.im);
  endfunction

  task automatic load_vectors();
    int fd;
    int count;
    string line;
    pipe_vec_t pv;
    div_vec_t dv;
    logic [63:0] w[14];

    fd = $fopen("classes.txt", "r");
    if (fd == 0) $fatal(1, "classes.txt missing");
    while ($fgets(line, fd) > 0) class_names.push_back(line.substr(0, line.len() - 2));
    $fclose(fd);

    fd = $fopen("pipe_vectors.txt", "r");
    if (fd == 0) $fatal(1, "pipe_vectors.txt missing");
    while (!$feof(fd)) begin
      count = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", w[0], w[1], w[2], w[3],
                      w[4], w[5], w[6], w[7], w[8], w[9], w[10], w[11], w[12], w[13]);
      if (count <= 0) break;
      if (count != 14) $fatal(1, "pipe vector %0d unparsed", pipe_vecs.size());
      pv.op = rf_fpu_op_e'(w[0][3:0]);
      for (int i = 0; i < 4; i++) pv.x[i] = '{re: w[1+2*i], im: w[2+2*i]};
      pv.y0 = '{re: w[9], im: w[10]};
      pv.y1 = '{re: w[11], im: w[12]};
      pv.cls = int'(w[13]);
      pipe_vecs.push_back(pv);
    end
    $fclose(fd);

    fd = $fopen("div_vectors.txt", "r");
    if (fd == 0) $fatal(1, "div_vectors.txt missing");
    while (!$feof(fd)) begin
      count = $fscanf(fd, "%h %h %h %h %h\n", w[0], w[1], w[2], w[3], w[4]);
      if (count <= 0) break;
      if (count != 5) $fatal(1, "div vector %0d unparsed", div_vecs.size());
      dv.op = rf_fdiv_op_e'(w[0][2:0]);
      dv.a = w[1];
      dv.b = w[2];
      dv.y = w[3];
      dv.cls = int'(w[4]);
      div_vecs.push_back(dv);
    end
    $fclose(fd);

    if (pipe_vecs.size() == 0 || div_vecs.size() == 0) $fatal(1, "no vectors");
    $display("loaded %0d pipe vectors, %0d divider vectors, %0d classes", pipe_vecs.size(),
             div_vecs.size(), class_names.size());
  endtask

  function automatic rf_fpu_req_t make_req(int index);
    pipe_vec_t pv;
    pv = pipe_vecs[index];
    return '{op: pv.op, x0: pv.x[0], x1: pv.x[1], x2: pv.x[2], x3: pv.x[3], tag: 16'(index)};
  endfunction

  task automatic fail(string message);
    errors++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("MISMATCH %s", message);
    end
  endtask

  // responses, sampled on the falling edge after the rising edge that produced them
  task automatic check_outputs();
    if (pass_ready != ~leaf_valid || leaf_ready != '1) begin
      fail($sformatf("pass_ready %b leaf_ready %b with leaf_valid %b at cycle %0d", pass_ready,
                     leaf_ready, leaf_valid, cycle));
    end
    for (int p = 0; p < FP_PIPES; p++) begin
      if (rsp_valid[p]) begin
        issued_t entry;
        pipe_vec_t pv;
        if (pipe_sb[p].size() == 0) begin
          fail($sformatf("pipe %0d response without a request at cycle %0d", p, cycle));
          continue;
        end
        entry = pipe_sb[p].pop_front();
        pv = pipe_vecs[entry.index];
        pipe_checked++;
        if (cycle != entry.cycle + longint'(RF_FPU_LATENCY)) begin
          fail($sformatf("pipe %0d vector %0d issued at %0d answered at %0d", p, entry.index,
                         entry.cycle, cycle));
        end
        if (rsp_leaf[p] != entry.leaf || rsp[p].tag != 16'(entry.index)) begin
          fail($sformatf("pipe %0d vector %0d leaf %0b tag %0h, expected leaf %0b tag %0h", p,
                         entry.index, rsp_leaf[p], rsp[p].tag, entry.leaf, 16'(entry.index)));
        end
        if (rsp[p].y0 !== pv.y0 || rsp[p].y1 !== pv.y1) begin
          fail($sformatf({"pipe %0d vector %0d class %s op %s\n  x0=%s x1=%s\n  x2=%s x3=%s\n",
                          "  expected y0=%s y1=%s\n  seen     y0=%s y1=%s"}, p, entry.index,
                         class_name(pv.cls), pv.op.name(), cplx_str(pv.x[0]), cplx_str(pv.x[1]),
                         cplx_str(pv.x[2]), cplx_str(pv.x[3]), cplx_str(pv.y0), cplx_str(pv.y1),
                         cplx_str(rsp[p].y0), cplx_str(rsp[p].y1)));
        end
      end
    end

    if (div_rsp_valid) begin
      if (div_sb.size() == 0) begin
        fail($sformatf("divider response without a request at cycle %0d", cycle));
      end else begin
        int index;
        div_vec_t dv;
        index = div_sb.pop_front();
        dv = div_vecs[index];
        div_checked++;
        if (div_rsp.tag != 8'(index) || div_rsp.y !== dv.y) begin
          fail($sformatf({"divider vector %0d class %s op %s a=%016h b=%016h\n",
                          "  expected %016h seen %016h tag %0h"}, index, class_name(dv.cls),
                         dv.op.name(), dv.a, dv.b, dv.y, div_rsp.y, div_rsp.tag));
        end
      end
    end
  endtask

  // stimulus for the next rising edge, accepted requests go to the scoreboards right away
  task automatic drive_inputs(int pass_load, int leaf_load, int div_load);
    for (int p = 0; p < FP_PIPES; p++) begin
      if (pass_pending[p] < 0 && next_pipe < pipe_vecs.size() && ($urandom % 100) < pass_load) begin
        pass_pending[p] = next_pipe;
        next_pipe++;
      end
      leaf_valid[p] = (next_pipe < pipe_vecs.size()) && (($urandom % 100) < leaf_load);
      leaf_req[p] = '0;
      if (leaf_valid[p]) begin
        leaf_req[p] = make_req(next_pipe);
        pipe_sb[p].push_back('{index: next_pipe, leaf: 1'b1, cycle: cycle});
        next_pipe++;
        leaf_issued++;
      end
      pass_valid[p] = (pass_pending[p] >= 0);
      pass_req[p] = pass_valid[p] ? make_req(pass_pending[p]) : '0;
      if (pass_valid[p] && leaf_valid[p]) pass_stalls++;
      if (pass_valid[p] && !leaf_valid[p]) begin
        pipe_sb[p].push_back('{index: pass_pending[p], leaf: 1'b0, cycle: cycle});
        pass_pending[p] = -1;
      end
    end

    if (!div_hold) begin
      div_valid = (next_div < div_vecs.size()) && (($urandom % 100) < div_load);
      div_req = '0;
      if (div_valid) begin
        div_req = '{op: div_vecs[next_div].op, a: div_vecs[next_div].a, b: div_vecs[next_div].b,
                    tag: 8'(next_div)};
      end
    end
    div_hold = div_valid && !div_ready;
    if (div_valid && div_ready) begin
      div_sb.push_back(next_div);
      next_div++;
    end
  endtask

  function automatic logic pass_waiting();
    for (int p = 0; p < FP_PIPES; p++) if (pass_pending[p] >= 0) return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    int pass_load;
    int leaf_load;
    int div_load;
    void'($urandom(32'd20251));
    for (int p = 0; p < FP_PIPES; p++) pass_pending[p] = -1;
    pass_valid = '0;
    leaf_valid = '0;
    div_valid = 1'b0;
    div_req = '0;
    for (int p = 0; p < FP_PIPES; p++) begin
      pass_req[p] = '0;
      leaf_req[p] = '0;
    end
    load_vectors();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    pass_load = 100;
    leaf_load = 30;
    div_load = 100;
    while ((next_pipe < pipe_vecs.size() || next_div < div_vecs.size() || pass_waiting()) &&
           cycle < MAX_CYCLES) begin
      @(negedge clk);
      check_outputs();
      if (cycle % 4000 == 0) begin
        pass_load = 30 + int'($urandom % 71);
        leaf_load = int'($urandom % 60);
        div_load = 20 + int'($urandom % 81);
      end
      drive_inputs(pass_load, leaf_load, div_load);
    end

    // the last requests enter on the next edge, then the pipes drain
    @(negedge clk);
    check_outputs();
    pass_valid = '0;
    leaf_valid = '0;
    div_valid = 1'b0;
    repeat (64) begin
      @(negedge clk);
      check_outputs();
    end

    if (cycle >= MAX_CYCLES) fail("time-out");
    if (pipe_checked != pipe_vecs.size()) begin
      fail($sformatf("%0d of %0d pipe vectors answered", pipe_checked, pipe_vecs.size()));
    end
    if (div_checked != div_vecs.size()) begin
      fail($sformatf("%0d of %0d divider vectors answered", div_checked, div_vecs.size()));
    end
    $display("checked %0d pipe vectors (%0d on the leaf port, %0d pass stalls)", pipe_checked,
             leaf_issued, pass_stalls);
    $display("checked %0d divider vectors in %0d cycles", div_checked, cycle);
    if (errors != 0) begin
      $display("TEST FAILED fpu fp_pipes %0d: %0d errors", FP_PIPES, errors);
      $fatal(1);
    end
    $display("TEST PASSED fpu fp_pipes %0d", FP_PIPES);
    $finish;
  end

endmodule
