`timescale 1ns / 1ps

module tb_rf_keccak;

  import rf_pkg::*;

  localparam int unsigned S = RF_SPONGES;
  localparam int unsigned TIMEOUT_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [S-1:0] flush = '0;
  logic [S-1:0] cmd_valid = '0;
  logic [S-1:0] cmd_ready;
  rf_spg_cmd_t [S-1:0] cmd = '0;
  logic [S-1:0] cmd_done;
  logic [S-1:0] absorb_valid = '0;
  logic [S-1:0] absorb_ready;
  rf_byte_beat_t [S-1:0] absorb = '0;
  logic [S-1:0] out_valid;
  logic [S-1:0] out_ready = '0;
  rf_byte_beat_t [S-1:0] out;
  logic [S-1:0] coef_valid;
  logic [S-1:0] coef_ready = '0;
  logic [S-1:0][15:0] coef;
  logic tape_valid;
  logic tape_ready = 1'b0;
  rf_tape_rec_t tape;
  logic [S-1:0] state_out_valid;
  logic [S-1:0][RF_KECCAK_W-1:0] state_out;
  logic [S-1:0][7:0] state_pos;
  logic [S-1:0][RF_KECCAK_W-1:0] state_in = '0;

  int unsigned errors = 0;
  int unsigned checked = 0;
  bit [S-1:0] finished = '0;
  int unsigned round_wait[S];
  int unsigned longest_wait = 0;

  always #1.5 clk = ~clk;

  rf_keccak dut (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd(cmd),
    .cmd_done(cmd_done),
    .absorb_valid(absorb_valid),
    .absorb_ready(absorb_ready),
    .absorb(absorb),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out(out),
    .coef_valid(coef_valid),
    .coef_ready(coef_ready),
    .coef(coef),
    .tape_valid(tape_valid),
    .tape_ready(tape_ready),
    .tape(tape),
    .state_out_valid(state_out_valid),
    .state_out(state_out),
    .state_pos(state_pos),
    .state_in(state_in)
  );

  task automatic fail(int s, string what);
    errors++;
    if (errors <= 20) $display("ERROR sponge %0d: %s", s, what);
  endtask

  task automatic send(int s, rf_spg_op_e op, logic [31:0] count = '0, logic [RF_Q_W-1:0] q = '0,
                      logic [15:0] kq = '0);
    @(negedge clk);
    cmd[s] = '{op: op, count: count, q: q, kq: kq};
    cmd_valid[s] = 1'b1;
    do @(posedge clk); while (!cmd_ready[s]);
    @(negedge clk);
    cmd_valid[s] = 1'b0;
  endtask

  task automatic wait_done(int s, output int unsigned cycles);
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!cmd_done[s]);
  endtask

  task automatic drive_beats(int s, int fd, int total, int stop_after);
    int size;
    int last;
    logic [127:0] data;
    for (int i = 0; i < total; i++) begin
      void'($fscanf(fd, "%d %h %d", size, data, last));
      if (i >= stop_after) continue;
      @(negedge clk);
      while ($urandom_range(3) == 0) begin
        absorb_valid[s] = 1'b0;
        @(negedge clk);
      end
      absorb[s] = '{data: data, bytes: 5'(size), last: last[0]};
      absorb_valid[s] = 1'b1;
      do @(posedge clk); while (!absorb_ready[s]);
    end
    @(negedge clk);
    absorb_valid[s] = 1'b0;
  endtask

  task automatic collect_bytes(int s, int fd, int count);
    byte unsigned expected[$];
    byte unsigned got[$];
    logic [127:0] chunk;
    bit seen_last = 1'b0;
    for (int i = 0; i < (count + 15) / 16; i++) begin
      void'($fscanf(fd, "%h", chunk));
      for (int b = 0; b < 16 && expected.size() < count; b++) expected.push_back(chunk[8*b+:8]);
    end
    while (!seen_last && count > 0) begin
      @(negedge clk);
      out_ready[s] = ($urandom_range(3) != 0);
      @(posedge clk);
      if (out_valid[s] && out_ready[s]) begin
        if (out[s].bytes == 0 || out[s].bytes > 16) fail(s, $sformatf("beat of %0d bytes", out[s].bytes));
        for (int b = 0; b < int'(out[s].bytes); b++) got.push_back(out[s].data[8*b+:8]);
        seen_last = out[s].last;
      end
    end
    @(negedge clk);
    out_ready[s] = 1'b0;
    if (got.size() != count) fail(s, $sformatf("squeezed %0d bytes, expected %0d", got.size(), count));
    for (int b = 0; b < count && b < got.size(); b++) begin
      if (got[b] != expected[b]) begin
        fail(s, $sformatf("squeeze byte %0d of %0d: got %02x expected %02x", b, count, got[b], expected[b]));
        break;
      end
    end
    checked++;
  endtask

  task automatic collect_coefs(int s, int fd, int count);
    logic [15:0] expected;
    int taken = 0;
    while (taken < count) begin
      @(negedge clk);
      coef_ready[s] = ($urandom_range(4) != 0);
      @(posedge clk);
      if (coef_valid[s] && coef_ready[s]) begin
        void'($fscanf(fd, "%h", expected));
        if (coef[s] !== expected) begin
          fail(s, $sformatf("coefficient %0d: got %0d expected %0d", taken, coef[s], expected));
        end
        taken++;
      end
    end
    @(negedge clk);
    coef_ready[s] = 1'b0;
    checked++;
  endtask

  task automatic collect_tape(int fd, int records);
    logic [71:0] base;
    int sign;
    logic [63:0] accept;
    int taken = 0;
    while (taken < records) begin
      @(negedge clk);
      tape_ready = ($urandom_range(2) != 0);
      @(posedge clk);
      if (tape_valid && tape_ready) begin
        void'($fscanf(fd, "%h %d %h", base, sign, accept));
        if (tape.base !== base || tape.sign !== sign[0] || tape.accept !== accept) begin
          fail(0, $sformatf("tape record %0d: got %h %b %h expected %h %0d %h", taken, tape.base,
                            tape.sign, tape.accept, base, sign, accept));
        end
        taken++;
      end
    end
    @(negedge clk);
    tape_ready = 1'b0;
    checked++;
  endtask

  task automatic run_sponge(int s, string dir);
    int fd;
    string word;
    int arg0;
    int arg1;
    int arg2;
    int unsigned cycles;
    logic [RF_KECCAK_W-1:0] saved_state = '0;
    logic [7:0] saved_pos = '0;
    fd = $fopen($sformatf("%s/sponge%0d.txt", dir, s), "r");
    if (fd == 0) begin
      fail(s, "cannot open script");
      finished[s] = 1'b1;
      return;
    end
    forever begin
      if ($fscanf(fd, "%s", word) != 1) begin
        fail(s, "script ended without end");
        break;
      end
      if (word == "end") break;
      case (word)
        "init": begin
          send(s, RF_SPG_INIT);
          wait_done(s, cycles);
        end
        "wait": begin
          void'($fscanf(fd, "%d", arg0));
          repeat (arg0) @(posedge clk);
        end
        "absorb": begin
          void'($fscanf(fd, "%d", arg0));
          send(s, RF_SPG_ABSORB);
          fork
            drive_beats(s, fd, arg0, arg0);
            wait_done(s, cycles);
          join
        end
        "absorb_cut": begin
          void'($fscanf(fd, "%d %d", arg0, arg1));
          send(s, RF_SPG_ABSORB);
          drive_beats(s, fd, arg0, arg1);
          @(negedge clk);
          flush[s] = 1'b1;
          @(negedge clk);
          flush[s] = 1'b0;
        end
        "final": begin
          send(s, RF_SPG_FINAL);
          wait_done(s, cycles);
        end
        "final_timed": begin
          void'($fscanf(fd, "%d", arg0));
          send(s, RF_SPG_FINAL);
          wait_done(s, cycles);
          if (cycles > arg0) fail(s, $sformatf("lone FINAL took %0d cycles, limit %0d", cycles, arg0));
          else $display("sponge %0d: lone FINAL done in %0d cycles", s, cycles);
        end
        "bytes": begin
          void'($fscanf(fd, "%d", arg0));
          send(s, RF_SPG_SQUEEZE_BYTES, arg0);
          fork
            collect_bytes(s, fd, arg0);
            wait_done(s, cycles);
          join
        end
        "coefs": begin
          void'($fscanf(fd, "%d %d %d", arg0, arg1, arg2));
          send(s, RF_SPG_SQUEEZE_COEFS, arg0, RF_Q_W'(arg1), 16'(arg2));
          fork
            collect_coefs(s, fd, arg0);
            wait_done(s, cycles);
          join
        end
        "tape": begin
          void'($fscanf(fd, "%d", arg0));
          send(s, RF_SPG_SQUEEZE_TAPE);
          wait_done(s, cycles);
          collect_tape(fd, arg0);
        end
        "flush": begin
          @(negedge clk);
          flush[s] = 1'b1;
          @(negedge clk);
          flush[s] = 1'b0;
          if (s == 0) begin
            repeat (2) @(posedge clk);
            if (tape_valid) fail(s, "tape record left after flush");
          end
        end
        "save": begin
          send(s, RF_SPG_SAVE);
          do @(posedge clk); while (!state_out_valid[s]);
          saved_state = state_out[s];
          saved_pos = state_pos[s];
          wait_done(s, cycles);
        end
        "restore": begin
          state_in[s] = saved_state;
          send(s, RF_SPG_RESTORE, 32'(saved_pos));
          wait_done(s, cycles);
        end
        default: begin
          fail(s, {"unknown script word ", word});
          break;
        end
      endcase
    end
    $fclose(fd);
    finished[s] = 1'b1;
  endtask

  initial begin
    string dir;
    int unsigned seed;
    if (!$value$plusargs("cases=%s", dir)) dir = "cases";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    fork
      run_sponge(0, dir);
      run_sponge(1, dir);
      run_sponge(2, dir);
    join
    repeat (4) @(posedge clk);
    if (errors != 0 || checked == 0) begin
      $fatal(1, "TEST FAILED rf_keccak: %0d errors, %0d streams checked", errors, checked);
    end
    if (longest_wait != S - 1) begin
      $fatal(1, "TEST FAILED rf_keccak: longest round wait %0d cycles, so the sponges never all permuted together",
             longest_wait);
    end
    $display("TEST PASSED rf_keccak: %0d streams checked, longest round wait %0d cycles", checked, longest_wait);
    $finish;
  end

  // round sharing: the round is shared round-robin, so a sponge waits at most S - 1 cycles for it
  always @(posedge clk) begin
    for (int s = 0; s < S; s++) begin
      if (!rst_n || !dut.round_request[s] || dut.round_grant[s]) begin
        round_wait[s] <= 0;
      end else begin
        round_wait[s] <= round_wait[s] + 1;
        if (round_wait[s] + 1 > longest_wait) longest_wait <= round_wait[s] + 1;
        if (round_wait[s] + 1 == S) fail(s, $sformatf("waited %0d cycles for a round", S));
      end
    end
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED rf_keccak: timeout, sponges finished %b", finished);
  end

endmodule
