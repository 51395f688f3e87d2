module rf_fft_track #(
    parameter int unsigned DEPTH = 24,
    parameter int unsigned QUERIES = 5,
    parameter int unsigned EXTRA = 3
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    // issued items in issue order
    input logic push,
    output logic room,
    input rf_fft_pkg::rf_fft_desc_t push_desc,
    output logic head_valid,
    input logic pop,
    output rf_fft_pkg::rf_fft_desc_t head,
    output logic head_older,
    output logic [$clog2(DEPTH+1)-1:0] count,
    // a new phase makes every tracked write older
    input logic age,
    // rows still to be written after the table, the write-back stages
    input logic [EXTRA-1:0] extra_valid,
    input logic [EXTRA-1:0] extra_older,
    input logic [EXTRA-1:0][rf_fft_pkg::ROW_W-1:0] extra_row,
    // row checks, a phase read sees only older writes, the leaf port all of them
    input logic [QUERIES-1:0] query_all,
    input logic [QUERIES-1:0][rf_fft_pkg::ROW_W-1:0] query_row,
    output logic [QUERIES-1:0] query_hit
);

  import rf_fft_pkg::*;

  localparam int unsigned PTR_W = $clog2(DEPTH);

  rf_fft_desc_t store[DEPTH];
  logic [DEPTH-1:0] used;
  logic [DEPTH-1:0] older;
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] wr_ptr;
  logic do_push;
  logic do_pop;

  assign room = !used[wr_ptr];
  assign head_valid = used[rd_ptr];
  assign head = store[rd_ptr];
  assign head_older = older[rd_ptr];
  assign do_push = push && room;
  assign do_pop = pop && head_valid;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= '0;
      older <= '0;
      rd_ptr <= '0;
      wr_ptr <= '0;
      count <= '0;
    end else if (flush) begin
      used <= '0;
      older <= '0;
      rd_ptr <= '0;
      wr_ptr <= '0;
      count <= '0;
    end else begin
      if (age) older <= '1;
      if (do_pop) begin
        used[rd_ptr] <= 1'b0;
        rd_ptr <= next_ptr(rd_ptr);
      end
      if (do_push) begin
        used[wr_ptr] <= 1'b1;
        older[wr_ptr] <= 1'b0;
        wr_ptr <= next_ptr(wr_ptr);
      end
      count <= count + $bits(count)'(do_push) - $bits(count)'(do_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) store[wr_ptr] <= push_desc;
  end

  // row match against every pending write
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      query_hit[q] = 1'b0;
      for (int e = 0; e < DEPTH; e++) begin
        for (int d = 0; d < 2; d++) begin
          if (used[e] && (older[e] || query_all[q]) && store[e].enable[d] &&
              store[e].row[d] == query_row[q]) begin
            query_hit[q] = 1'b1;
          end
        end
      end
      for (int x = 0; x < EXTRA; x++) begin
        if (extra_valid[x] && (extra_older[x] || query_all[q]) && extra_row[x] == query_row[q]) begin
          query_hit[q] = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> room);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH && (count == '0) == (used == '0));
`endif

endmodule
