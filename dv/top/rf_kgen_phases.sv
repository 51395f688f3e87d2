module rf_kgen_phases #(
    parameter int unsigned LOGN_W   = rf_kgen_pkg::KGEN_LOGN_W,
    parameter int unsigned SEGMENTS = 8192
) (
    input logic clk,
    input logic rst_n,
    input rf_kgen_pkg::rf_kgen_phase_e phase,
    input logic [LOGN_W-1:0] logn
);
  import rf_kgen_pkg::*;

  typedef logic [63:0] count_t;

  // expected segments from +kgen_phases
  int unsigned expected_logn[SEGMENTS];
  int unsigned expected_phase[SEGMENTS];
  longint unsigned expected_cycles[SEGMENTS];
  int unsigned expected_total = 0;
  bit checking = 1'b0;
  string list_name;

  initial begin
    if ($value$plusargs("kgen_phases=%s", list_name)) begin
      int fd;
      int unsigned line_logn;
      int unsigned line_phase;
      longint unsigned line_cycles;
      fd = $fopen(list_name, "r");
      if (fd == 0) $fatal(1, "rf_kgen_phases: cannot open %s", list_name);
      while ($fscanf(
          fd, "%d %d %d\n", line_logn, line_phase, line_cycles
      ) == 3) begin
        if (expected_total == SEGMENTS)
          $fatal(1, "rf_kgen_phases: %s holds over %0d phases", list_name, SEGMENTS);
        expected_logn[expected_total]   = line_logn;
        expected_phase[expected_total]  = line_phase;
        expected_cycles[expected_total] = line_cycles;
        expected_total++;
      end
      if (!$feof(fd))
        $fatal(1, "rf_kgen_phases: unparsed line %0d of %s", expected_total + 1, list_name);
      $fclose(fd);
      if (expected_total == 0) $fatal(1, "rf_kgen_phases: %s is empty", list_name);
      checking = 1'b1;
    end
  end

  // phase tracking
  rf_kgen_phase_e phase_q;
  logic [LOGN_W-1:0] logn_q;
  count_t cycles_q;
  count_t clock_q;
  int unsigned segment_q;
  logic phase_end;

  assign phase_end = phase_q != KG_PH_IDLE && phase != phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= KG_PH_IDLE;
      logn_q <= '0;
      cycles_q <= '0;
      clock_q <= '0;
      segment_q <= 0;
    end else begin
      clock_q  <= clock_q + 1;
      phase_q  <= phase;
      cycles_q <= phase == phase_q ? cycles_q + 1 : count_t'(1);
      if (phase_q == KG_PH_IDLE && phase != KG_PH_IDLE) logn_q <= logn;
      if (phase_end) begin
        $display("KGEN_PHASE %0d logn=%0d phase=%s cycles=%0d end=%0d", segment_q, logn_q,
                 phase_q.name(), cycles_q, clock_q);
        segment_q <= segment_q + 1;
      end
    end
  end

  final begin
    if (checking) begin
      $display("KGEN_PHASES checked %0d of %0d", segment_q, expected_total);
    end else begin
      $display("KGEN_PHASES logged %0d", segment_q);
    end
  end

  // every phase against its stated count
  phase_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    checking && phase_end |-> segment_q < expected_total
      && int'(phase_q) == expected_phase[segment_q]
      && int'(logn_q) == expected_logn[segment_q]
      && cycles_q == expected_cycles[segment_q])
  else
    $error(
        "KGEN_PHASE_MISMATCH %0d: logn %0d %s took %0d cycles, listed logn %0d phase %0d %0d",
        segment_q,
        logn_q,
        phase_q.name(),
        cycles_q,
        expected_logn[segment_q],
        expected_phase[segment_q],
        expected_cycles[segment_q]
    );

endmodule
