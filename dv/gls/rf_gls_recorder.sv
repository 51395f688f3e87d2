module rf_gls_recorder #(
    parameter int unsigned IN_W = 1,
    parameter int unsigned OUT_W = 1,
    parameter int unsigned RTL_IN_W = 1,
    parameter int unsigned RTL_OUT_W = 1
) (
    input logic clk,
    input logic [IN_W-1:0] in_bits,
    input logic [OUT_W-1:0] out_bits
);

  string target;
  string file_name;
  int fd = 0;
  longint unsigned cycles = 0;

  // a port list taken from the netlist must cover the RTL ports bit for bit
  if (IN_W != RTL_IN_W || OUT_W != RTL_OUT_W) begin : g_width_check
    $error("netlist and RTL port widths differ");
  end

  // every instance of the unit carries a recorder, only the named one writes
  initial begin
    if (!$value$plusargs("gls_target=%s", target)) $fatal(1, "missing +gls_target=<instance>");
    if (!$value$plusargs("gls_record=%s", file_name)) $fatal(1, "missing +gls_record=<file>");
    if ($test$plusargs("gls_list")) $display("gls: recorder at %m");
    if ($sformatf("%m") == {target, ".u_gls_recorder"}) begin
      fd = $fopen(file_name, "w");
      if (fd == 0) $fatal(1, "cannot open %s", file_name);
      $fdisplay(fd, "widths %0d %0d", IN_W, OUT_W);
      $display("gls: recording %s into %s", target, file_name);
    end
  end

  // values just before each rising edge, as the netlist will see them
  always @(posedge clk) begin
    if (fd != 0) begin
      $fdisplay(fd, "%h %h", in_bits, out_bits);
      cycles <= cycles + 1;
    end
  end

  final begin
    if (fd != 0) begin
      $fclose(fd);
      $display("gls: %0d cycles recorded", cycles);
    end
  end

endmodule
