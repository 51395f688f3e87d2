`timescale 1ns / 1ps

module tb_rf_ntt;

  import rf_pkg::*;

  localparam int unsigned CTX = 2;
  localparam int unsigned TIMEOUT_CYCLES = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] flush = '0;
  logic [1:0] cmd_valid = '0;
  logic [1:0] cmd_ready;
  rf_ntt_cmd_t [1:0] cmd = '0;
  logic [1:0] done_valid;
  rf_ntt_done_t [1:0] done;
  logic [1:0] coef_in_valid = '0;
  logic [1:0] coef_in_ready;
  logic [1:0][15:0] coef_in = '0;
  logic [1:0] coef_out_valid;
  logic [1:0] coef_out_ready = '0;
  logic [1:0][15:0] coef_out;
  rf_scalars_t [1:0] scalars = '0;
  logic [1:0] tw_req_valid;
  logic [1:0] tw_inverse;
  logic [1:0][9:0] tw_index;
  logic [1:0][15:0] tw_data;

  logic [15:0] forward_table[1024];
  logic [15:0] inverse_table[1024];
  int unsigned errors = 0;
  int unsigned commands = 0;
  bit [1:0] finished = '0;

  always #1.5 clk = ~clk;

  rf_ntt dut (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd(cmd),
    .done_valid(done_valid),
    .done(done),
    .coef_in_valid(coef_in_valid),
    .coef_in_ready(coef_in_ready),
    .coef_in(coef_in),
    .coef_out_valid(coef_out_valid),
    .coef_out_ready(coef_out_ready),
    .coef_out(coef_out),
    .scalars(scalars),
    .tw_req_valid(tw_req_valid),
    .tw_inverse(tw_inverse),
    .tw_index(tw_index),
    .tw_data(tw_data)
  );

  // twiddle lanes of the constant store: data two cycles after the request
  logic [1:0][15:0] tw_stage;

  always @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      if (tw_req_valid[l]) tw_stage[l] <= tw_inverse[l] ? inverse_table[tw_index[l]] : forward_table[tw_index[l]];
      else tw_stage[l] <= 16'hXXXX;
    end
    tw_data <= tw_stage;
  end

  task automatic fail(int c, string what);
    errors++;
    if (errors <= 20) $display("ERROR context %0d: %s", c, what);
  endtask

  // the core reads its memory only for a running command, so an idle core never reads
  always @(posedge clk) begin
    if (rst_n && dut.u_core.ex == 2'd0 && dut.u_core.rd_valid != '0) fail(0, "memory read while the core is idle");
  end

  task automatic send(int c, rf_ntt_cmd_t request);
    @(negedge clk);
    cmd[c] = request;
    cmd_valid[c] = 1'b1;
    do @(posedge clk); while (!cmd_ready[c]);
    @(negedge clk);
    cmd_valid[c] = 1'b0;
  endtask

  task automatic wait_done(int c, output rf_ntt_done_t result, output int unsigned cycles);
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!done_valid[c]);
    result = done[c];
  endtask

  task automatic feed(int c, int fd, int count);
    logic [15:0] value;
    for (int i = 0; i < count; i++) begin
      void'($fscanf(fd, "%h", value));
      @(negedge clk);
      while ($urandom_range(5) == 0) begin
        coef_in_valid[c] = 1'b0;
        @(negedge clk);
      end
      coef_in[c] = value;
      coef_in_valid[c] = 1'b1;
      do @(posedge clk); while (!coef_in_ready[c]);
    end
    @(negedge clk);
    coef_in_valid[c] = 1'b0;
  endtask

  task automatic drain(int c, int fd, int count);
    logic [15:0] expected;
    int taken = 0;
    while (taken < count) begin
      @(negedge clk);
      coef_out_ready[c] = ($urandom_range(3) != 0);
      @(posedge clk);
      if (coef_out_valid[c] && coef_out_ready[c]) begin
        void'($fscanf(fd, "%h", expected));
        if (coef_out[c] !== expected) begin
          fail(c, $sformatf("store value %0d: got %04x expected %04x", taken, coef_out[c], expected));
        end
        taken++;
      end
    end
    @(negedge clk);
    coef_out_ready[c] = 1'b0;
  endtask

  task automatic run_context(int c, string dir);
    int fd;
    string word;
    int op;
    int logn;
    int a;
    int b;
    int y;
    int signed_load;
    longint flag;
    longint norm;
    int limit;
    int unsigned cycles;
    int unsigned worst = 0;
    rf_ntt_done_t result;
    rf_ntt_op_e operation;
    string name;
    fd = $fopen($sformatf("%s/ctx%0d.txt", dir, c), "r");
    if (fd == 0) begin
      fail(c, "cannot open script");
      finished[c] = 1'b1;
      return;
    end
    forever begin
      if ($fscanf(fd, "%s", word) != 1) begin
        fail(c, "script ended without end");
        break;
      end
      if (word == "end") break;
      if (word == "scal") begin
        int bound;
        int ninv;
        void'($fscanf(fd, "%d %d %d", logn, bound, ninv));
        @(negedge clk);
        scalars[c].bound = 32'(bound);
        scalars[c].ninv = RF_Q_W'(ninv);
        continue;
      end
      if (word == "flush_after") begin
        void'($fscanf(fd, "%s %d %d %d %d %d", name, logn, a, b, y, limit));
        send(c, '{op: RF_NTT_FWD, logn: 4'(logn), a: RF_NADDR_W'(a), b: RF_NADDR_W'(b),
                  y: RF_NADDR_W'(y), signed_load: 1'b0});
        repeat (limit) @(posedge clk);
        @(negedge clk);
        flush[c] = 1'b1;
        @(negedge clk);
        flush[c] = 1'b0;
        repeat (3) @(posedge clk);
        if (done_valid[c]) fail(c, "done after flush");
        continue;
      end
      if (word != "cmd") begin
        fail(c, {"unknown script word ", word});
        break;
      end
      void'($fscanf(fd, "%d %d %d %d %d %d %d %d", op, logn, a, b, y, signed_load, flag, norm));
      send(c, '{op: rf_ntt_op_e'(op), logn: 4'(logn), a: RF_NADDR_W'(a), b: RF_NADDR_W'(b),
                y: RF_NADDR_W'(y), signed_load: 1'(signed_load)});
      commands++;
      fork
        begin
          if (rf_ntt_op_e'(op) == RF_NTT_LOAD) feed(c, fd, 1 << logn);
          else if (rf_ntt_op_e'(op) == RF_NTT_STORE) drain(c, fd, 1 << logn);
        end
        wait_done(c, result, cycles);
      join
      if (cycles > worst && rf_ntt_op_e'(op) == RF_NTT_VERIFY) worst = cycles;
      operation = rf_ntt_op_e'(op);
      name = operation.name();
      if (flag >= 0 && result.flag !== flag[0]) begin
        fail(c, $sformatf("%s at logn %0d: flag %0d expected %0d", name, logn, result.flag, flag));
      end
      if (norm >= 0 && result.norm !== norm[31:0]) begin
        fail(c, $sformatf("%s at logn %0d: norm %0d expected %0d", name, logn, result.norm, norm));
      end
    end
    $fclose(fd);
    if (c == 1) $display("context 1: longest VERIFY pass %0d cycles", worst);
    finished[c] = 1'b1;
  endtask

  initial begin
    string dir;
    string path;
    int fd;
    int q_value;
    longint barrett_value;
    if (!$value$plusargs("cases=%s", dir)) dir = "cases";
    void'($urandom(11));
    path = {dir, "/twiddles.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED rf_ntt: cannot open %s", path);
    for (int k = 0; k < 1024; k++) begin
      if ($fscanf(fd, "%h %h", forward_table[k], inverse_table[k]) != 2) begin
        $fatal(1, "TEST FAILED rf_ntt: short twiddle file");
      end
    end
    $fclose(fd);
    path = {dir, "/q.txt"};
    fd = $fopen(path, "r");
    if (fd == 0 || $fscanf(fd, "%d %d", q_value, barrett_value) != 2) begin
      $fatal(1, "TEST FAILED rf_ntt: cannot read %s", path);
    end
    $fclose(fd);
    for (int c = 0; c < CTX; c++) begin
      scalars[c].q = RF_Q_W'(q_value);
      scalars[c].barrett = barrett_value[31:0];
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    fork
      run_context(0, dir);
      run_context(1, dir);
    join
    repeat (4) @(posedge clk);
    if (errors != 0 || commands == 0) begin
      $fatal(1, "TEST FAILED rf_ntt: %0d errors over %0d commands", errors, commands);
    end
    $display("TEST PASSED rf_ntt: %0d commands checked", commands);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED rf_ntt: timeout, contexts finished %b", finished);
  end

endmodule
