`timescale 1ns / 1ps
module tb_rf_gls;

  logic clk = 1'b0;

`include "gls_ports.svh"

  logic [IN_W-1:0] in_value;
  logic [OUT_W-1:0] out_value;
  logic [OUT_W-1:0] seen;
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

  // per output port: cycles with an unknown bit and cycles with a wrong known bit
  longint unsigned unknown_cycles[PORTS];
  longint unsigned wrong_cycles[PORTS];
  longint unsigned first_unknown[PORTS];
  longint unsigned first_wrong[PORTS];
  bit port_unknown[PORTS];
  bit port_wrong[PORTS];

  task automatic compare(longint unsigned at);
    int port;
    int shown = 0;
    for (int p = 0; p < PORTS; p++) begin
      port_unknown[p] = 1'b0;
      port_wrong[p]   = 1'b0;
    end
    for (int i = 0; i < OUT_W; i++) begin
      if (seen[i] !== out_value[i]) begin
        port = port_number(i);
        if (seen[i] === 1'bx || seen[i] === 1'bz) port_unknown[port] = 1'b1;
        else port_wrong[port] = 1'b1;
        if (errors < 20 && shown < 4) begin
          $display("ERROR cycle %0d: %s[%0d] is %b, the RTL gave %b", at, port_name(port),
                   i - port_low(port), seen[i], out_value[i]);
          shown++;
        end
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (port_unknown[p]) begin
        if (unknown_cycles[p] == 0) first_unknown[p] = at;
        unknown_cycles[p]++;
      end
      if (port_wrong[p]) begin
        if (wrong_cycles[p] == 0) first_wrong[p] = at;
        wrong_cycles[p]++;
      end
    end
  endtask

  initial begin
    for (int p = 0; p < PORTS; p++) begin
      unknown_cycles[p] = 0;
      wrong_cycles[p]   = 0;
    end
    if (!$value$plusargs("record=%s", file_name)) $fatal(1, "missing +record=<file>");
    if (!$value$plusargs("skip=%d", skip)) skip = 0;
    if (!$value$plusargs("cycles=%d", limit)) limit = 0;
    fd = $fopen(file_name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", file_name);
    if ($fscanf(fd, "widths %d %d\n", in_w, out_w) != 2) $fatal(1, "%s has no widths line", file_name);
    if (in_w != IN_W || out_w != OUT_W) $fatal(1, "%s was recorded for other port widths", file_name);

    // inputs after the falling edge, outputs compared just before the rising edge;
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
        seen = out_bits;
        if (seen !== out_value) begin
          compare(cycle);
          errors++;
        end
      end
      #1 clk = 1'b1;
      #5 clk = 1'b0;
      cycle++;
      if (cycle % 1000 == 0) $display("gls: %0d cycles, %0d differ", cycle, errors);
    end
    if (cycle != limit && !$feof(fd)) $fatal(1, "%s: cannot parse the line after cycle %0d", file_name, cycle);

    for (int p = 0; p < PORTS; p++) begin
      if (unknown_cycles[p] != 0)
        $display("gls: %s unknown in %0d cycles from cycle %0d", port_name(p), unknown_cycles[p],
                 first_unknown[p]);
      if (wrong_cycles[p] != 0)
        $display("gls: %s wrong in %0d cycles from cycle %0d", port_name(p), wrong_cycles[p],
                 first_wrong[p]);
    end
    if (checked == 0) begin
      $display("TEST FAILED: no cycle was compared");
    end else if (errors == 0) begin
      $display("TEST PASSED: %0d cycles replayed, %0d compared", cycle, checked);
    end else begin
      $display("TEST FAILED: %0d of %0d compared cycles differ, %0d replayed", errors, checked, cycle);
    end
    $finish;
  end

endmodule
