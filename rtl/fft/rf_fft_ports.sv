module rf_fft_ports #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type leaf_req_t = rf_pkg::rf_leaf_mem_req_t,
    parameter type region_req_t = rf_pkg::rf_region_req_t,
    parameter type region_rsp_t = rf_pkg::rf_region_rsp_t,
    parameter int unsigned WRITE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    // leaf engine
    input logic leaf_mem_valid,
    output logic leaf_mem_ready,
    input leaf_req_t leaf_mem_req,
    output logic leaf_mem_rsp_valid,
    output rf_pkg::rf_cplx_t leaf_mem_rsp,
    // key region
    output logic region_req_valid,
    input logic region_req_ready,
    output region_req_t region_req,
    input logic region_rsp_valid,
    input region_rsp_t region_rsp,
    // leaf access to the work memory
    output logic mem_valid,
    output logic mem_urgent,
    output logic mem_write,
    output logic [rf_fft_pkg::ROW_W-1:0] mem_row,
    output logic [rf_fft_pkg::LANES-1:0] mem_mask,
    output rf_pkg::rf_cplx_t mem_data,
    input logic mem_grant,
    input rf_pkg::rf_cplx_t [rf_fft_pkg::LANES-1:0] mem_rdata,
    output logic hold_issue,
    input logic mem_block,
    // pass operand reads from the region
    input logic read_valid,
    input logic [rf_pkg::RF_RADDR_W-1:0] read_row,
    input logic [1:0] read_slot,
    input logic read_half,
    output logic read_fire,
    // pass results to the region
    input logic write_push,
    input region_req_t write_req,
    output logic [$clog2(WRITE_DEPTH+1)-1:0] write_count,
    output logic port_busy,
    // region read data for the operand buffer
    output logic fill_valid,
    output logic [1:0] fill_slot,
    output logic fill_half,
    output rf_pkg::rf_cplx_t [1:0] fill_data
);

  import rf_fft_pkg::*;

  localparam int unsigned P = CFG.fp_pipes;
  localparam int unsigned LP = (P == 2) ? 1 : 0;
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned URGENT_WAIT = 2;
  localparam int unsigned HOLD_WAIT = 6;

  typedef struct packed {
    logic leaf;
    logic [1:0] slot;
    logic half;
  } order_t;

  logic leaf_is_region;
  logic leaf_region_go;
  logic [3:0] leaf_wait;
  logic leaf_read_q;
  logic leaf_lane_q;
  logic [3:0] leaf_region_out;
  logic leaf_rsp_valid_q;
  rf_pkg::rf_cplx_t leaf_rsp_q;

  logic write_valid;
  logic write_pop;
  logic write_room;
  region_req_t write_head;
  logic region_fire;
  logic port_valid;
  region_req_t port_req;
  logic skid_ready;
  logic order_push;
  logic order_room;
  logic order_space;
  logic order_valid;
  logic order_pop;
  order_t order_in;
  order_t order_head;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic [7:0] outstanding;
  logic [7:0] drop;
  logic use_rsp;

  rf_fifo #(
      .data_t(region_req_t),
      .DEPTH(WRITE_DEPTH),
      .CLEAR_ON_FLUSH(1'b1)
  ) u_writes (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(write_push),
      .in_ready(write_room),
      .in_data(write_req),
      .out_valid(write_valid),
      .out_ready(write_pop),
      .out_data(write_head),
      .count(write_count)
  );

  // region port: leaf first, then pass writes, then pass reads
  assign leaf_is_region = leaf_mem_req.src == rf_pkg::RF_SRC_REGION;
  assign leaf_region_go = leaf_mem_valid && leaf_is_region && !leaf_read_q &&
                          (leaf_mem_req.write || order_space);

  always_comb begin
    port_req   = '0;
    port_valid = 1'b1;
    if (leaf_region_go) begin
      port_req.write = leaf_mem_req.write;
      port_req.row   = rf_pkg::RF_RADDR_W'(leaf_mem_req.addr >> 1);
      port_req.wdata = {leaf_mem_req.data, leaf_mem_req.data};
    end else if (write_valid) begin
      port_req = write_head;
    end else if (read_valid && order_space) begin
      port_req.write = 1'b0;
      port_req.row   = read_row;
    end else begin
      port_valid = 1'b0;
    end
  end

  // the skid keeps a request steady until the region takes it, through a flush too
  rf_skid #(
      .data_t(region_req_t)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(port_valid),
      .in_ready(skid_ready),
      .in_data(port_req),
      .out_valid(region_req_valid),
      .out_ready(region_req_ready),
      .out_data(region_req)
  );

  assign region_fire = port_valid && skid_ready;
  assign port_busy   = region_req_valid;
  assign write_pop   = region_fire && !leaf_region_go;
  assign read_fire   = region_fire && !leaf_region_go && !write_valid;

  always_comb begin
    order_in.leaf = leaf_region_go;
    order_in.slot = read_slot;
    order_in.half = leaf_region_go ? leaf_mem_req.addr[0] : read_half;
  end
  assign order_push  = region_fire && !port_req.write && (leaf_region_go || read_fire);
  assign order_space = 32'(order_count) < ORDER_DEPTH - 1;

  rf_fifo #(
      .data_t(order_t),
      .DEPTH (ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(order_push),
      .in_ready(order_room),
      .in_data(order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data(order_head),
      .count(order_count)
  );

  assign use_rsp = region_rsp_valid && drop == '0 && order_valid;
  assign order_pop = use_rsp;
  assign fill_valid = use_rsp && !order_head.leaf;
  assign fill_slot = order_head.slot;
  assign fill_half = order_head.half;
  assign fill_data = region_rsp.rdata;

  // responses to reads issued before a flush are dropped by count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      drop <= '0;
    end else begin
      outstanding <= outstanding + 8'(order_push) - 8'(region_rsp_valid);
      if (flush) drop <= outstanding + 8'(order_push) - 8'(region_rsp_valid);
      else if (region_rsp_valid && drop != '0) drop <= drop - 1'b1;
    end
  end

  // leaf reads of the work memory wait for leaf region reads, so responses stay in order
  // and work-memory accesses wait for pending pass writes of their row
  assign mem_valid = leaf_mem_valid && !leaf_is_region && leaf_region_out == '0 && !mem_block;
  assign mem_urgent = leaf_wait >= 4'(URGENT_WAIT);
  assign mem_write = leaf_mem_req.write;
  assign mem_row = ROW_W'(leaf_mem_req.addr >> LP);
  assign mem_mask = (P == 2) ? (LANES'(1) << leaf_mem_req.addr[0]) : LANES'(1);
  assign mem_data = leaf_mem_req.data;
  assign hold_issue = leaf_wait >= 4'(HOLD_WAIT);
  assign leaf_mem_ready = leaf_is_region ? (leaf_region_go && skid_ready) : mem_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_wait <= '0;
      leaf_read_q <= 1'b0;
      leaf_lane_q <= 1'b0;
      leaf_region_out <= '0;
      leaf_rsp_valid_q <= 1'b0;
    end else if (flush) begin
      leaf_wait <= '0;
      leaf_read_q <= 1'b0;
      leaf_region_out <= '0;
      leaf_rsp_valid_q <= 1'b0;
    end else begin
      if (mem_valid && !mem_grant) begin
        if (leaf_wait != '1) leaf_wait <= leaf_wait + 1'b1;
      end else begin
        leaf_wait <= '0;
      end
      leaf_read_q <= mem_grant && !leaf_mem_req.write;
      leaf_lane_q <= (P == 2) && leaf_mem_req.addr[0];
      leaf_region_out <= leaf_region_out + 4'(leaf_region_go && region_fire && !leaf_mem_req.write) -
                         4'(use_rsp && order_head.leaf);
      leaf_rsp_valid_q <= leaf_read_q || (use_rsp && order_head.leaf);
    end
  end

  always_ff @(posedge clk) begin
    if (flush) leaf_rsp_q <= '0;
    else if (leaf_read_q) leaf_rsp_q <= mem_rdata[leaf_lane_q];
    else if (use_rsp) leaf_rsp_q <= region_rsp.rdata[order_head.half*128+:128];
  end

  assign leaf_mem_rsp_valid = leaf_rsp_valid_q;
  assign leaf_mem_rsp = leaf_rsp_q;

`ifndef SYNTHESIS
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_room);
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_room);
  a_region_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    region_rsp_valid && drop == '0 |-> order_valid);
  a_leaf_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || flush) leaf_wait < 4'd15);
  a_leaf_region_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    leaf_mem_valid && leaf_is_region |-> !leaf_mem_req.write);
  a_no_rsp_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(leaf_read_q && use_rsp && order_head.leaf));
  a_region_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    region_req_valid && !region_req_ready |=> region_req_valid && $stable(
      region_req
  ));
  a_leaf_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    leaf_mem_valid && !leaf_mem_ready |=> leaf_mem_valid);
  a_leaf_row_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    mem_valid && !mem_grant |=> !mem_valid || $stable(
      mem_row
  ));
  // an urgent leaf loses only to pass writes, which hit one bank on at most five
  // cycles in a row, so the count stops at URGENT_WAIT + 5
  a_leaf_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush) leaf_wait <= 4'(URGENT_WAIT + 5));
`endif

endmodule
