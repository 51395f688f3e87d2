module rf_dma_rd_buffer #(
    parameter type rbeat_t = rf_pkg::rf_dma_rbeat_t,
    parameter int unsigned DEPTH = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic clear,
    input logic cmd_valid,
    output logic cmd_ready,
    input logic [3:0] cmd_offset,
    input logic [31:0] cmd_len,
    input logic reserve_valid,
    input logic [4:0] reserve_beats,
    output logic [COUNT_W-1:0] free_beats,
    input logic raw_valid,
    input logic [rf_pkg::RF_AXI_DATA_W-1:0] raw_data,
    input logic raw_err,
    output logic beat_valid,
    input logic beat_ready,
    output rbeat_t beat,
    output logic idle,
    output logic clean
);

  localparam int unsigned DATA_W = rf_pkg::RF_AXI_DATA_W;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef struct packed {
    logic [3:0]  offset;
    logic [31:0] len;
  } cmd_entry_t;

  typedef struct packed {
    logic err;
    logic [DATA_W-1:0] data;
  } raw_entry_t;

  // commands waiting for their data
  cmd_entry_t cmd_in;
  cmd_entry_t cmd_head;
  logic cmd_head_valid;
  logic cmd_pop;
  // verilator lint_off UNUSEDSIGNAL
  // the command queue is checked through its ready
  logic [1:0] cmd_count;
  // verilator lint_on UNUSEDSIGNAL

  assign cmd_in = '{offset: cmd_offset, len: cmd_len};

  rf_fifo #(
      .data_t(cmd_entry_t),
      .DEPTH (2)
  ) u_cmd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(cmd_valid),
      .in_ready(cmd_ready),
      .in_data(cmd_in),
      .out_valid(cmd_head_valid),
      .out_ready(cmd_pop),
      .out_data(cmd_head),
      .count(cmd_count)
  );

  // raw beat store
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] stored;
  logic [COUNT_W-1:0] reserved;
  logic ram_read;
  raw_entry_t ram_wdata;
  raw_entry_t head;
  logic head_valid;
  logic head_pop;

  // store clear
  logic dirty;
  logic sweep;
  logic [PTR_W-1:0] sweep_ptr;
  logic ram_write;
  logic [PTR_W-1:0] ram_waddr;
  logic [PTR_W-1:0] ram_raddr;
  logic ram_read_any;

  assign ram_wdata = sweep ? '0 : '{err: raw_err, data: raw_data};
  assign ram_read = (stored != '0) && (!head_valid || head_pop) && !flush;
  assign free_beats = COUNT_W'(DEPTH) - reserved;

  assign ram_write = raw_valid || sweep;
  assign ram_waddr = sweep ? sweep_ptr : wr_ptr;
  assign ram_read_any = ram_read || (sweep && sweep_ptr != '0);
  assign ram_raddr = sweep ? '0 : rd_ptr;
  assign clean = !dirty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty <= 1'b1;
      sweep_ptr <= '0;
    end else if (raw_valid) begin
      dirty <= 1'b1;
      sweep_ptr <= '0;
    end else if (sweep) begin
      sweep_ptr <= sweep_ptr + 1'b1;
      if (sweep_ptr == PTR_W'(DEPTH - 1)) dirty <= 1'b0;
    end
  end

  rf_ram_1r1w #(
      .WIDTH($bits(raw_entry_t)),
      .DEPTH(DEPTH)
  ) u_store (
      .clk  (clk),
      .write(ram_write),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .read (ram_read_any),
      .raddr(ram_raddr),
      .rdata(head)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      stored <= '0;
      reserved <= '0;
      head_valid <= 1'b0;
    end else if (flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      stored <= '0;
      reserved <= '0;
      head_valid <= 1'b0;
    end else begin
      if (raw_valid) wr_ptr <= wr_ptr + 1'b1;
      if (ram_read) rd_ptr <= rd_ptr + 1'b1;
      stored   <= stored + COUNT_W'(raw_valid) - COUNT_W'(ram_read);
      reserved <= reserved + (reserve_valid ? COUNT_W'(reserve_beats) : '0) - COUNT_W'(head_pop);
      if (ram_read) head_valid <= 1'b1;
      else if (head_pop) head_valid <= 1'b0;
    end
  end

  // realignment
  logic busy;
  logic [3:0] offset;
  logic [31:0] remaining;
  logic hold_valid;
  logic [DATA_W-1:0] hold;
  logic err_seen;
  logic [4:0] head_room;
  logic fits_hold;
  logic is_last;
  logic emit_empty;
  logic emit_hold;
  logic emit_pair;
  logic load;
  logic out_valid;
  logic out_ready;
  logic skid_valid;
  logic skid_ready;
  logic fire;
  logic [2*DATA_W-1:0] window;
  logic [DATA_W-1:0] shifted;
  logic [4:0] out_bytes;
  rbeat_t out_beat;

  assign head_room = 5'(BEAT_BYTES) - {1'b0, offset};
  assign fits_hold = remaining <= 32'(head_room);
  assign is_last = remaining <= 32'(BEAT_BYTES);
  assign emit_empty = busy && !hold_valid && (remaining == '0);
  assign emit_hold = busy && hold_valid && fits_hold;
  assign emit_pair = busy && hold_valid && !fits_hold && head_valid;
  assign load = busy && !hold_valid && (remaining != '0) && head_valid;
  assign out_valid = (emit_empty || emit_hold || emit_pair) && !flush;
  assign fire = out_valid && out_ready;
  assign head_pop = load || (emit_pair && fire);
  assign cmd_pop = !busy && cmd_head_valid && !flush;

  assign window = {head.data, hold};
  assign shifted = DATA_W'(window >> {offset, 3'b000});
  assign out_bytes = is_last ? remaining[4:0] : 5'(BEAT_BYTES);

  // bytes past the end are zeroed so no stale data leaves the buffer
  always_comb begin
    out_beat = '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (5'(i) < out_bytes) out_beat.data[8*i+:8] = shifted[8*i+:8];
    end
    out_beat.bytes = out_bytes;
    out_beat.last  = is_last;
    out_beat.err   = is_last && (err_seen || (emit_pair && head.err));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      offset <= '0;
      remaining <= '0;
      hold_valid <= 1'b0;
      err_seen <= 1'b0;
    end else if (flush) begin
      busy <= 1'b0;
      hold_valid <= 1'b0;
      err_seen <= 1'b0;
    end else if (!busy) begin
      if (cmd_head_valid) begin
        busy <= 1'b1;
        offset <= cmd_head.offset;
        remaining <= cmd_head.len;
        hold_valid <= 1'b0;
        err_seen <= 1'b0;
      end
    end else begin
      if (load) begin
        hold_valid <= 1'b1;
        err_seen   <= err_seen || head.err;
      end
      if (fire) begin
        if (is_last) begin
          busy <= 1'b0;
          hold_valid <= 1'b0;
        end else begin
          remaining <= remaining - 32'(BEAT_BYTES);
        end
        if (emit_pair) err_seen <= err_seen || head.err;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sweep) hold <= '0;
    else if (load || (emit_pair && fire)) hold <= head.data;
  end

  // output skid buffer, its data registers zeroed by the sweep
  rbeat_t skid_main;
  rbeat_t skid_spare;
  logic   skid_spare_valid;

  assign out_ready = !skid_spare_valid;
  assign beat = skid_main;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
      skid_spare_valid <= 1'b0;
    end else if (skid_ready || !skid_valid) begin
      skid_valid <= skid_spare_valid || out_valid;
      skid_spare_valid <= 1'b0;
    end else if (out_valid && !skid_spare_valid) begin
      skid_spare_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep) begin
      skid_main  <= '0;
      skid_spare <= '0;
    end else if (skid_ready || !skid_valid) begin
      skid_main <= skid_spare_valid ? skid_spare : out_beat;
    end else if (out_valid && !skid_spare_valid) begin
      skid_spare <= out_beat;
    end
  end

  // a flush drains the output skid buffer instead of delivering it
  assign beat_valid = skid_valid && !flush;
  assign skid_ready = beat_ready || flush;
  assign idle = !busy && !cmd_head_valid && !skid_valid && (reserved == '0);

  // the sweep rewrites every entry with zero and then reads entry 0 back, so the
  // head register reads zero as well. A beat that arrives restarts it.
  assign sweep = clear && dirty && idle && !raw_valid && !head_valid;

`ifndef SYNTHESIS
  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved) <= DEPTH);
  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(stored) + 32'(head_valid) <= 32'(reserved));
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
    raw_valid |-> 32'(stored) + 32'(head_valid) < 32'(reserved));
  a_reserve_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    reserve_valid |-> 32'(reserve_beats) <= 32'(free_beats));
  a_sweep_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !beat_valid && !skid_spare_valid);
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    skid_valid && !skid_ready |=> skid_valid && $stable(
      beat
  ));
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {emit_empty, emit_hold, emit_pair, load}
  ));
  // realignment data is held only within a command, from reset on
  a_no_hold_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !hold_valid);
`endif

endmodule
