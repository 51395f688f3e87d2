`timescale 1ns / 1ps

module tb_rf_ntru_gcd;

  import rf_ntru_gcd_pkg::*;

  localparam rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT;
  localparam int unsigned MEM_LATENCY = 2;
  localparam int unsigned MAX_WORDS = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic [LOGN_W-1:0] logn = '0;
  logic wipe = 1'b0;
  logic kill = 1'b0;
  logic busy;
  logic done;
  logic gcd_ok;
  logic mem_req_valid;
  gcd_req_t mem_req;
  logic mem_rsp_valid;
  gcd_rsp_t mem_rsp;

  always #1.5 clk = ~clk;

  rf_ntru_gcd #(
      .CFG(CFG),
      .MEM_LATENCY(MEM_LATENCY)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .logn(logn),
      .wipe(wipe),
      .kill(kill),
      .busy(busy),
      .done(done),
      .gcd_ok(gcd_ok),
      .mem_req_valid(mem_req_valid),
      .mem_req(mem_req),
      .mem_rsp_valid(mem_rsp_valid),
      .mem_rsp(mem_rsp)
  );

  // solver memory model: read data MEM_LATENCY cycles after the request
  logic [WORD_W-1:0] value_rf[MAX_WORDS];
  logic [WORD_W-1:0] value_rg[MAX_WORDS];
  logic [WORD_W-1:0] value_u[MAX_WORDS];
  logic [WORD_W-1:0] value_v[MAX_WORDS];
  int unsigned writes_u[MAX_WORDS];
  int unsigned writes_v[MAX_WORDS];
  logic rsp_pipe_valid[MEM_LATENCY];
  logic [WORD_W-1:0] rsp_pipe_data[MEM_LATENCY];
  int unsigned errors = 0;
  int unsigned requests_after_kill = 0;
  bit watch_kill = 1'b0;

  assign mem_rsp_valid = rsp_pipe_valid[MEM_LATENCY-1];
  assign mem_rsp.rdata = rsp_pipe_data[MEM_LATENCY-1];

  always @(posedge clk) begin
    for (int i = MEM_LATENCY - 1; i > 0; i--) begin
      rsp_pipe_valid[i] <= rsp_pipe_valid[i-1];
      rsp_pipe_data[i]  <= rsp_pipe_data[i-1];
    end
    // rf_ntru_ctrl_rows drops the reads in flight on a flush, and the model does the same on a kill
    rsp_pipe_valid[0] <= mem_req_valid && !mem_req.write && !kill;
    if (kill) begin
      for (int i = 1; i < MEM_LATENCY; i++) rsp_pipe_valid[i] <= 1'b0;
    end
    rsp_pipe_data[0] <= 'x;
    if (mem_req_valid && watch_kill) requests_after_kill++;
    if (mem_req_valid && !mem_req.write) begin
      case (mem_req.value)
        VALUE_RF: rsp_pipe_data[0] <= value_rf[mem_req.index];
        VALUE_RG: rsp_pipe_data[0] <= value_rg[mem_req.index];
        default:  fail("read of an output value");
      endcase
    end
    if (mem_req_valid && mem_req.write) begin
      case (mem_req.value)
        VALUE_U: begin
          value_u[mem_req.index] <= mem_req.wdata;
          writes_u[mem_req.index]++;
        end
        VALUE_V: begin
          value_v[mem_req.index] <= mem_req.wdata;
          writes_v[mem_req.index]++;
        end
        default: fail("write of an input value");
      endcase
    end
  end

  initial begin
    for (int i = 0; i < MEM_LATENCY; i++) rsp_pipe_valid[i] = 1'b0;
  end

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s", what);
  endfunction

  task automatic launch(int unsigned job_logn);
    @(negedge clk);
    logn  = LOGN_W'(job_logn);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  task automatic wait_done(output int unsigned cycles);
    cycles = 1;
    while (!done) begin
      @(posedge clk);
      #0.1;
      cycles++;
      if (cycles > 2000000) begin
        fail("no done");
        break;
      end
    end
  endtask

  // cycle count per logn, the same for every operand
  int unsigned latency_of[16];

  // the case in hand
  string case_name;
  int unsigned case_logn;
  int unsigned case_words;
  int unsigned case_ok;
  logic [WORD_W-1:0] expect_u[MAX_WORDS];
  logic [WORD_W-1:0] expect_v[MAX_WORDS];

  task automatic read_case(int fd);
    void'($fscanf(fd, "%s %d %d %d", case_name, case_logn, case_words, case_ok));
    for (int i = 0; i < case_words; i++) void'($fscanf(fd, "%h", value_rf[i]));
    for (int i = 0; i < case_words; i++) void'($fscanf(fd, "%h", value_rg[i]));
    for (int i = 0; i < case_words; i++) void'($fscanf(fd, "%h", expect_u[i]));
    for (int i = 0; i < case_words; i++) void'($fscanf(fd, "%h", expect_v[i]));
  endtask

  function automatic void clear_writes();
    for (int i = 0; i < MAX_WORDS; i++) begin
      writes_u[i] = 0;
      writes_v[i] = 0;
    end
  endfunction

  // the job started by the caller runs to its done, then its count, flag and words are checked
  task automatic finish_case(string name);
    int unsigned cycles;
    wait_done(cycles);

    // done comes with the last write request, which the memory takes at the next edge
    @(posedge clk);
    @(negedge clk);
    if (latency_of[case_logn] == 0) begin
      latency_of[case_logn] = cycles;
      $display("logn %0d words %0d: %0d cycles", case_logn, case_words, cycles);
    end else if (cycles != latency_of[case_logn]) begin
      fail($sformatf(
           "%s logn %0d: %0d cycles, earlier cases %0d",
           name,
           case_logn,
           cycles,
           latency_of[case_logn]
           ));
    end
    if (gcd_ok !== 1'(case_ok))
      fail($sformatf("%s logn %0d: gcd flag %0d expected %0d", name, case_logn, gcd_ok, case_ok));
    for (int i = 0; i < case_words; i++) begin
      if (writes_u[i] != 1 || writes_v[i] != 1)
        fail($sformatf(
             "%s logn %0d: word %0d written %0d, %0d times",
             name,
             case_logn,
             i,
             writes_u[i],
             writes_v[i]
             ));
      if (case_ok != 0 && (value_u[i] !== expect_u[i] || value_v[i] !== expect_v[i])) begin
        fail($sformatf(
             "%s logn %0d word %0d: u %08x v %08x expected %08x %08x",
             name,
             case_logn,
             i,
             value_u[i],
             value_v[i],
             expect_u[i],
             expect_v[i]
             ));
      end
    end
    for (int i = case_words; i < MAX_WORDS; i++) begin
      if (writes_u[i] != 0 || writes_v[i] != 0)
        fail($sformatf("%s: write past the words at %0d", name, i));
    end
  endtask

  task automatic run_case(int fd);
    read_case(fd);
    clear_writes();
    launch(case_logn);
    finish_case(case_name);
  endtask

  // lane registers seen from the testbench
  logic [  SUM_W-1:0] lane_sum  [LANES];
  logic [CARRY_W-1:0] lane_carry[LANES];
  logic [ WORD_W-1:0] lane_word [LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane_view
    assign lane_sum[l]   = dut.u_datapath.g_lane[l].u_lane.sum_q;
    assign lane_carry[l] = dut.u_datapath.g_lane[l].u_lane.carry_q;
    assign lane_word[l]  = dut.u_datapath.g_lane[l].u_lane.out;
  end

  // after a wipe every RAM row and every datapath register that held an operand is zero
  task automatic run_wipe();
    int unsigned held = 0;
    for (int r = 0; r <= gcd_words(CFG.max_logn); r++) begin
      if (dut.u_e.g_flops.array[r] != '0 || dut.u_o.g_flops.array[r] != '0) held++;
    end
    if (held == 0) fail("nothing to wipe");
    @(negedge clk);
    wipe = 1'b1;
    @(negedge clk);
    wipe = 1'b0;
    check_wipe();
  endtask

  task automatic check_wipe();
    int unsigned cycles;
    wait_done(cycles);
    @(negedge clk);
    if (cycles != gcd_wipe_latency(gcd_words(CFG.max_logn)))
      fail($sformatf("wipe took %0d cycles", cycles));
    for (int r = 0; r <= gcd_words(CFG.max_logn); r++) begin
      if (dut.u_fg.g_flops.array[r] != '0 || dut.u_e.g_flops.array[r] != '0 ||
          dut.u_o.g_flops.array[r] != '0 || dut.u_in.g_flops.array[r] != '0)
        fail($sformatf("RAM row %0d not wiped", r));
    end
    if (dut.word_q != '0 || dut.load_row != '0 || dut.rg_word != '0 || dut.odd_low != '0 ||
        dut.f_low != '0 || dut.mem_req.wdata != '0)
      fail("word registers not wiped");
    for (int m = 0; m < MULS; m++) begin
      if (dut.coef_a[m] != '0 || dut.coef_b[m] != '0 || dut.u_datapath.mul_y[m] != '0)
        fail($sformatf("multiplier %0d not wiped", m));
    end
    if (dut.u_matrix.u != '0 || dut.u_matrix.v != '0 || dut.u_matrix.q != '0 ||
        dut.u_matrix.r != '0 || dut.u_matrix.t_f != '0 || dut.u_matrix.t_g != '0 ||
        dut.u_matrix.f_q != '0 || dut.u_matrix.g_q != '0 ||
        dut.u_matrix.neg_inverse != '0 || dut.u_matrix.inverse_product != '0)
      fail("matrix not wiped");
    for (int l = 0; l < LANES; l++) begin
      if (lane_sum[l] != '0 || lane_carry[l] != '0 || lane_word[l] != '0)
        fail($sformatf("lane %0d not wiped", l));
    end
  endtask

  task automatic run_kill(int fd);
    int unsigned job_logn;
    int unsigned words;
    int unsigned after;
    void'($fscanf(fd, "%d %d %d", job_logn, words, after));
    launch(job_logn);
    repeat (after) @(negedge clk);
    kill = 1'b1;
    @(negedge clk);
    kill = 1'b0;
    watch_kill = 1'b1;
    if (busy) fail($sformatf("busy the cycle after a kill at logn %0d", job_logn));
    repeat (40) @(negedge clk);
    watch_kill = 1'b0;
    if (requests_after_kill != 0) fail($sformatf("%0d requests after a kill", requests_after_kill));
    if (done) fail("done after a kill");
  endtask

  // a case killed after each count of cycles from first to one past its done, restarted in the
  // cycle after the kill, then killed again at the same count and wiped from the cycle after it
  task automatic run_sweep(int fd);
    int unsigned first;
    int unsigned last;
    void'($fscanf(fd, "%d", first));
    read_case(fd);
    last = gcd_latency(case_words, MEM_LATENCY) + 1;
    for (int unsigned after = first; after <= last; after++) begin
      launch(case_logn);
      repeat (after) @(negedge clk);
      kill = 1'b1;
      @(negedge clk);
      kill  = 1'b0;
      start = 1'b1;
      clear_writes();
      @(negedge clk);
      start = 1'b0;
      finish_case($sformatf("%s killed after %0d", case_name, after));

      launch(case_logn);
      repeat (after) @(negedge clk);
      kill = 1'b1;
      @(negedge clk);
      kill = 1'b0;
      wipe = 1'b1;
      watch_kill = 1'b1;
      @(negedge clk);
      wipe = 1'b0;
      check_wipe();
      watch_kill = 1'b0;
      if (requests_after_kill != 0)
        fail($sformatf("%s: %0d requests after a kill at %0d", case_name, requests_after_kill, after
             ));
      requests_after_kill = 0;
    end
    $display("%s logn %0d: killed after %0d to %0d cycles", case_name, case_logn, first, last);
  endtask

  initial begin
    string path;
    string word;
    int fd;
    int unsigned cases = 0;
    for (int i = 0; i < 16; i++) latency_of[i] = 0;
    if (!$value$plusargs("cases=%s", path)) path = "cases.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    forever begin
      if ($fscanf(fd, "%s", word) != 1) begin
        fail("case file ended without end");
        break;
      end
      if (word == "end") break;
      if (word == "case") begin
        run_case(fd);
        cases++;
      end else if (word == "kill") begin
        run_kill(fd);
      end else if (word == "sweep") begin
        run_sweep(fd);
      end else if (word == "wipe") begin
        run_wipe();
      end else begin
        fail({"unknown case word ", word});
        break;
      end
    end
    $display("%0d cases", cases);
    if (errors == 0 && cases > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
