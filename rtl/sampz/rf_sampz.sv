module rf_sampz
  import rf_sampz_pkg::*;
#(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type req_t = rf_pkg::rf_pair_req_t,
    parameter type rsp_t = rf_pkg::rf_pair_rsp_t,
    parameter type rec_t = rf_pkg::rf_tape_rec_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic clear,
    input logic pair_valid,
    output logic pair_ready,
    input req_t pair_req,
    output logic pair_rsp_valid,
    output rsp_t pair_rsp,
    input logic tape_valid,
    output logic tape_ready,
    input rec_t tape,
    input logic [63:0] sigma_min,
    input logic [63:0] inv_2sigma2_max,
    input logic [63:0] inv_ln2,
    input logic [63:0] ln2,
    input rf_pkg::rf_exp_coefs_t exp_coefs,
    input rf_pkg::rf_cdt_t cdt
);

  localparam int unsigned LANES = CFG.sampler_lanes;
  localparam int unsigned DEPTH = rf_pkg::rf_tape_depth(CFG);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned REC_W = $bits(rec_t);
  localparam int unsigned MAX_RECORDS = 2 * rf_pkg::RF_SAMPZ_MAX_ROUNDS;
  localparam int unsigned COUNT_W = $clog2(MAX_RECORDS + 1);
  localparam int unsigned ROUND_W = $clog2(rf_pkg::RF_SAMPZ_MAX_ROUNDS);

  // tape buffer, a window from the oldest unconsumed record
  logic [PTR_W:0] head;
  logic [PTR_W:0] tail;
  logic [PTR_W:0] read_ptr;
  logic [PTR_W:0] head_next;
  logic [PTR_W:0] fill;
  logic write_fire;
  logic read_fire;
  logic [REC_W-1:0] read_data;

  // every flush zeroes the buffer, one entry a cycle, so records of a finished
  // or stopped job never stay behind for the next one
  logic [PTR_W:0] clear_left;
  logic clearing;

  assign clearing = clear_left != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_left <= (PTR_W + 1)'(DEPTH);
    else if (flush) clear_left <= (PTR_W + 1)'(DEPTH);
    else if (clearing) clear_left <= clear_left - 1'b1;
  end

  assign fill = tail - head;
  assign tape_ready = (fill != (PTR_W + 1)'(DEPTH)) && !flush && !clearing;
  assign write_fire = tape_valid && tape_ready;

  // the buffer output keeps the last record read, so after a flush it reads the first
  // record written, which is a zero record when the context wipes the buffer
  logic scrub;
  logic scrub_read;

  assign scrub_read = scrub && (tail != head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub <= 1'b0;
    else if (flush) scrub <= 1'b1;
    else if (scrub_read || read_fire) scrub <= 1'b0;
  end

  rf_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk  (clk),
      .write(write_fire || clearing),
      .waddr(clearing ? PTR_W'(clear_left - 1'b1) : tail[PTR_W-1:0]),
      .wdata(clearing ? '0 : tape),
      .read (read_fire || scrub_read),
      .raddr(read_ptr[PTR_W-1:0]),
      .rdata(read_data)
  );

  // pair front end, floor of both centers and then their exact float values
  typedef struct packed {
    logic [63:0] center;
    logic signed [31:0] whole;
    logic [63:0] whole_float;
  } call_t;

  function automatic logic signed [31:0] f64_floor(logic [63:0] x);
    int signed exponent;
    logic [52:0] mant;
    logic [52:0] frac_mask;
    logic [31:0] magnitude;
    logic fraction;
    exponent = int'(x[62:52]) - 1023;
    mant = {1'b1, x[51:0]};
    if (x[62:0] == '0) begin
      magnitude = '0;
      fraction  = 1'b0;
    end else if (exponent < 0) begin
      magnitude = '0;
      fraction  = 1'b1;
    end else if (exponent >= 31) begin
      magnitude = 32'h7FFF_FFFF;
      fraction  = 1'b0;
    end else begin
      magnitude = 32'(mant >> (52 - exponent));
      frac_mask = ~(53'h1F_FFFF_FFFF_FFFF << (52 - exponent));
      fraction  = (mant & frac_mask) != '0;
    end
    if (!x[63]) return $signed(magnitude);
    return fraction ? -$signed(magnitude) - 32'sd1 : -$signed(magnitude);
  endfunction

  logic front_load;
  logic front_convert;
  logic pair_active;
  call_t calls[2];
  logic [63:0] isigma;
  logic [7:0] pair_tag;
  logic finish;

  assign pair_ready = !pair_active && !front_load && !front_convert && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_load <= 1'b0;
      front_convert <= 1'b0;
      pair_active <= 1'b0;
    end else if (flush) begin
      front_load <= 1'b0;
      front_convert <= 1'b0;
      pair_active <= 1'b0;
    end else begin
      front_load <= pair_valid && pair_ready;
      front_convert <= front_load;
      if (front_convert) pair_active <= 1'b1;
      else if (finish) pair_active <= 1'b0;
    end
  end

  // a flush zeroes the pair data in the cycle after it
  always_ff @(posedge clk) begin
    if (flush) begin
      calls[0] <= '0;
      calls[1] <= '0;
      isigma   <= '0;
      pair_tag <= '0;
    end else begin
      if (pair_valid && pair_ready) begin
        calls[0].center <= pair_req.center0;
        calls[1].center <= pair_req.center1;
        isigma <= pair_req.leaf;
        pair_tag <= pair_req.tag;
      end
      if (front_load) begin
        calls[0].whole <= f64_floor(calls[0].center);
        calls[1].whole <= f64_floor(calls[1].center);
      end
      if (front_convert) begin
        calls[0].whole_float <= int_to_f64(calls[0].whole);
        calls[1].whole_float <= int_to_f64(calls[1].whole);
      end
    end
  end

  // read ahead into the staged record, then hand records to lanes in order
  logic staged;
  logic staged_call;
  logic [COUNT_W-1:0] issued;
  logic [LANES-1:0] lane_can_start;
  logic [LANES-1:0] lane_start;
  logic start_fire;

  always_comb begin
    lane_start = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (lane_can_start[l]) lane_start = LANES'(1) << l;
    end
    start_fire = staged && pair_active && (lane_can_start != '0) && !finish && !flush;
    if (!start_fire) lane_start = '0;
    read_fire = (!staged || start_fire) && (read_ptr != tail) &&
      (issued != COUNT_W'(MAX_RECORDS)) && !finish && !flush;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      read_ptr <= '0;
      issued <= '0;
      staged <= 1'b0;
      staged_call <= 1'b0;
    end else if (flush) begin
      head <= '0;
      tail <= '0;
      read_ptr <= '0;
      issued <= '0;
      staged <= 1'b0;
      staged_call <= 1'b0;
    end else begin
      head <= head_next;
      if (write_fire) tail <= tail + 1'b1;
      if (finish) begin
        read_ptr <= head_next;
        issued   <= '0;
        staged   <= 1'b0;
      end else if (read_fire) begin
        read_ptr <= read_ptr + 1'b1;
        issued <= issued + 1'b1;
        staged <= 1'b1;
        staged_call <= issued[0];
      end else if (start_fire) begin
        staged <= 1'b0;
      end
    end
  end

  // lanes
  logic [LANES-1:0] result_valid;
  logic [LANES-1:0] result_call;
  logic [LANES-1:0] result_accept;
  logic signed [Z_W-1:0] result_z[LANES];
  rec_t staged_rec;

  assign staged_rec = rec_t'(read_data);

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    rf_sampz_lane #(
        .rec_t(rec_t)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .kill(finish || flush || clear),
        .wipe(flush || clear),
        .sigma_min(sigma_min),
        .inv_2sigma2_max(inv_2sigma2_max),
        .inv_ln2(inv_ln2),
        .ln2(ln2),
        .exp_coefs(exp_coefs),
        .cdt(cdt),
        .can_start(lane_can_start[l]),
        .start(lane_start[l]),
        .start_call(staged_call),
        .start_center(calls[staged_call].center),
        .start_floor(calls[staged_call].whole_float),
        .start_isigma(isigma),
        .start_rec(staged_rec),
        .result_valid(result_valid[l]),
        .result_call(result_call[l]),
        .result_z(result_z[l]),
        .result_accept(result_accept[l])
    );
  end

  // results come back in record order, one per cycle at most
  logic res_valid;
  logic res_call;
  logic res_accept;
  logic signed [Z_W-1:0] res_z;

  always_comb begin
    res_valid = 1'b0;
    res_call = 1'b0;
    res_accept = 1'b0;
    res_z = '0;
    for (int l = 0; l < LANES; l++) begin
      if (result_valid[l]) begin
        res_valid = 1'b1;
        res_call = result_call[l];
        res_accept = result_accept[l];
        res_z = result_z[l];
      end
    end
  end

  logic accepted[2];
  logic signed [Z_W-1:0] offset[2];
  logic [ROUND_W-1:0] round;
  logic round_end;
  logic second_accepted;
  logic signed [Z_W-1:0] second_offset;
  logic both;

  always_comb begin
    round_end = res_valid && res_call && pair_active;
    second_accepted = accepted[1] || res_accept;
    second_offset = accepted[1] ? offset[1] : res_z;
    both = accepted[0] && second_accepted;
    finish = round_end && (both || (round == ROUND_W'(rf_pkg::RF_SAMPZ_MAX_ROUNDS - 1)));
    head_next = head + (round_end ? (PTR_W + 1)'(2) : '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= '{default: 1'b0};
      round <= '0;
      pair_rsp_valid <= 1'b0;
    end else if (flush || finish) begin
      accepted <= '{default: 1'b0};
      round <= '0;
      pair_rsp_valid <= finish && !flush;
    end else begin
      pair_rsp_valid <= 1'b0;
      if (res_valid && pair_active) begin
        if (!res_call && res_accept) accepted[0] <= 1'b1;
        if (res_call) begin
          accepted[1] <= second_accepted;
          round <= round + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      offset[0] <= '0;
      offset[1] <= '0;
      pair_rsp  <= '0;
    end else begin
      if (res_valid && pair_active && !res_call && res_accept && !accepted[0]) offset[0] <= res_z;
      if (round_end) offset[1] <= second_offset;
      if (finish) begin
        pair_rsp.z0 <= accepted[0] ? calls[0].whole + 32'(offset[0]) : '0;
        pair_rsp.z1 <= second_accepted ? calls[1].whole + 32'(second_offset) : '0;
        pair_rsp.rounds <= 7'(round) + 7'd1;
        pair_rsp.limit <= !both;
        pair_rsp.tag <= pair_tag;
      end
    end
  end

`ifndef SYNTHESIS
  a_results_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(result_valid));
  a_read_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n) 32'((PTR_W + 1)'(read_ptr - head)) <= DEPTH);
  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fill) <= DEPTH);
  a_result_needs_pair :
  assert property (@(posedge clk) disable iff (!rst_n || flush) res_valid |-> pair_active);
  a_start_order :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_start));
  a_pair_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pair_valid && !pair_ready |=> pair_valid && $stable(
      pair_req
  ));
  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) clearing |-> !write_fire && fill == '0);
  a_tape_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    tape_valid && !tape_ready |=> tape_valid && $stable(
      tape
  ));
  a_one_pair :
  assert property (@(posedge clk) disable iff (!rst_n) pair_valid && pair_ready |-> !pair_active);
`endif

endmodule
