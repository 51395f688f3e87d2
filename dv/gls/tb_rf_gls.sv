`timescale 1ns / 1ps
module tb_rf_gls;

  logic clk = 1'b0;

`include "gls_ports.svh"

  logic [IN_W-1:0] in_value;
  logic [OUT_W-1:0] out_value;
  string file_name;
  int fd;
  int in_w;
  int out_w;
  int skip;
  longint unsigned limit;
  longint unsigned cycle = 0;
  longint unsigned checked = 0;
  longint unsigned errors = 0;
  bit seen_reset = 1'b0;
  bit checking = 1'b0;

  task automatic report(longint unsigned at, logic [OUT_W-1:0] expected, logic [OUT_W-1:0] seen);
    int shown = 0;
    for (int i = 0; i < OUT_W && shown < 4; i++) begin
      if (seen[i] !== expected[i]) begin
        $display("ERROR cycle %0d: %s is %b, the RTL gave %b", at, port_of(i), seen[i], expected[i]);
        shown++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("record=%s", file_name)) $fatal(1, "missing +record=<file>");
    if (!$value$plusargs("skip=%d", skip)) skip = 0;
    if (!$value$plusargs("cycles=%d", limit)) limit = 0;
    fd = $fopen(file_name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", file_name);
    if ($fscanf(fd, "widths %d %d\n", in_w, out_w) != 2) $fatal(1, "%s has no widths line", file_name);
    if (in_w != IN_W || out_w != OUT_W) $fatal(1, "%s was recorded for other port widths", file_name);

    // inputs after the falling edge, outputs compared just before the rising edge
    // the cell models run a few dozen cycles a second, so a long recording is cut at +cycles
    while ((limit == 0 || cycle < limit) && $fscanf(fd, "%h %h\n", in_value, out_value) == 2) begin
      in_bits = in_value;
      if (RESET_BIT >= 0) begin
        if (!in_value[RESET_BIT]) seen_reset = 1'b1;
        else if (seen_reset) checking = 1'b1;
      end else if (cycle >= skip) begin
        checking = 1'b1;
      end
      #4;
      if (checking) begin
        checked++;
        if (out_bits !== out_value) begin
          errors++;
          if (errors <= 20) report(cycle, out_value, out_bits);
        end
      end
      #1 clk = 1'b1;
      #5 clk = 1'b0;
      cycle++;
      if (cycle % 1000 == 0) $display("gls: %0d cycles, %0d differ", cycle, errors);
    end
    if (cycle != limit && !$feof(fd)) $fatal(1, "%s: cannot parse the line after cycle %0d", file_name, cycle);

    if (checked == 0) begin
      $display("TEST FAILED: no cycle was compared");
    end else if (errors == 0) begin
      $display("TEST PASSED: %0d cycles replayed, %0d compared", cycle, checked);
    end else begin
      $display("TEST FAILED: %0d of %0d compared cycles differ", errors, checked);
    end
    $finish;
  end

endmodule
