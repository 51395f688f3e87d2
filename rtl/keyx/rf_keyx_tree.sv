module rf_keyx_tree #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type pass_cmd_t = rf_pkg::rf_pass_cmd_t,
    parameter type leaf_req_t = rf_pkg::rf_leaf_mem_req_t,
    parameter type region_req_t = rf_pkg::rf_region_req_t
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic clear,
    input logic [rf_keyx_pkg::LOGN_W-1:0] logn,
    input logic [rf_keyx_pkg::AW-1:0] half_n,
    // the leaves use the sigma scalars only
    /* verilator lint_off UNUSEDSIGNAL */
    input rf_pkg::rf_scalars_t scalars,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic done,
    output logic leaf_fail,

    // rf_fft passes and leaf access
    output logic pass_valid,
    input logic pass_ready,
    output pass_cmd_t pass_cmd,
    input logic passes_idle,
    output logic leaf_valid,
    input logic leaf_ready,
    output leaf_req_t leaf_req,
    input logic leaf_rsp_valid,
    input rf_pkg::rf_cplx_t leaf_rsp,

    // tree rows
    output logic region_valid,
    output region_req_t region_req
);

  import rf_pkg::*;
  import rf_keyx_pkg::*;

  localparam int unsigned WORK = rf_work_cplx(CFG);
  localparam int unsigned STACK = CFG.max_logn;
  localparam int unsigned SP_W = $clog2(STACK + 1);
  localparam logic [AW-1:0] ADDR_X = AW'(WORK - 8);
  localparam logic [AW-1:0] ADDR_Y1 = AW'(WORK - 6);
  localparam logic [AW-1:0] ADDR_Y2 = AW'(WORK - 4);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_BASIS,
    ST_NODE,
    ST_LEAF_LDL,
    ST_LEAF_READ,
    ST_LEAF_PACK,
    ST_LEAF_NORM,
    ST_LEAF_SCALE,
    ST_LEAF_FETCH,
    ST_LEAF_ROW,
    ST_POP
  } state_e;

  typedef struct packed {
    logic [LOGN_W-1:0] level;
    logic [AW-1:0] slot;
    logic [AW-1:0] offset;
  } frame_t;

  state_e state;
  logic [4:0] step;

  // work memory plan
  logic [AW-1:0] addr_d11;
  logic [AW-1:0] addr_l10;
  logic [AW-1:0] tree_entry;

  assign addr_d11 = half_n * AW'(3);
  assign addr_l10 = half_n << 2;
  assign tree_entry = half_n << 2;

  // walk
  frame_t node;
  frame_t stack[STACK];
  logic [SP_W-1:0] sp;
  logic [AW-1:0] node_half;
  logic [AW-1:0] left_offset;
  logic [AW-1:0] right_offset;

  assign node_half = AW'(1) << (node.level - 1'b1);
  assign left_offset = node.offset + node_half;
  assign right_offset = left_offset + (AW'(node.level) << (node.level - 4'd2));

  // Pushes reach the stack one cycle late, from a registered frame and a registered one-hot
  // select, to keep the pass handshake off the stack inputs. A pop is at least one leaf away.
  frame_t push_frame;
  frame_t push_frame_q;
  logic [STACK-1:0] push_sel;
  logic push_first;
  logic push_node;

  assign push_first = state == ST_BASIS && pass_valid && pass_ready && step == BASIS_LAST;
  assign push_node = state == ST_NODE && pass_valid && pass_ready && step == 5'd3;

  always_comb begin
    if (state == ST_BASIS) begin
      push_frame.level = logn - 1'b1;
      push_frame.slot = child_slot(logn - 1'b1, 1'b1, logn, half_n);
      push_frame.offset = half_n + (AW'(logn) << (logn - 4'd2));
    end else begin
      push_frame.level = node.level - 1'b1;
      push_frame.slot = child_slot(node.level - 1'b1, 1'b1, logn, half_n);
      push_frame.offset = right_offset;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_sel <= '0;
      push_frame_q <= '0;
    end else begin
      push_sel <= '0;
      push_frame_q <= push_frame;
      for (int i = 0; i < STACK; i++) begin
        if (!clear && ((push_first && i == 0) || (push_node && 32'(sp) == i))) push_sel[i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < STACK; i++) begin
      if (push_sel[i]) stack[i] <= push_frame_q;
    end
  end

  // leaf access
  logic [1:0] leaf_index;
  logic leaf_wait;
  rf_f64_t leaf_g0;
  rf_cplx_t leaf_pair;
  rf_cplx_t leaf_l10;
  rf_cplx_t leaf_min;
  logic [AW-1:0] leaf_read_addr;

  always_comb begin
    case (leaf_index)
      2'd0: leaf_read_addr = (state == ST_LEAF_READ) ? node.slot : ADDR_X;
      2'd1: leaf_read_addr = (state == ST_LEAF_READ) ? addr_d11 : addr_l10;
      2'd2: leaf_read_addr = ADDR_Y1;
      default: leaf_read_addr = ADDR_Y2;
    endcase
  end

  // leaf reads wait until every pass has written back, as a one-pass rf_fft does not order them
  assign leaf_valid = !leaf_wait && passes_idle &&
                      (state == ST_LEAF_READ || state == ST_LEAF_PACK || state == ST_LEAF_FETCH);
  always_comb begin
    leaf_req = '0;
    leaf_req.src = RF_SRC_WORK;
    leaf_req.write = state == ST_LEAF_PACK;
    leaf_req.addr = (state == ST_LEAF_PACK) ? ADDR_X : leaf_read_addr;
    leaf_req.data = leaf_pair;
  end

  // pass programs, each issued as soon as the one before is accepted
  always_comb begin
    pass_valid = 1'b0;
    pass_cmd   = '0;
    case (state)
      ST_BASIS: begin
        pass_valid = 1'b1;
        pass_cmd   = basis_step(step, logn, half_n, tree_entry);
      end
      ST_NODE: begin
        pass_valid = 1'b1;
        case (step)
          5'd0: begin
            pass_cmd = pass_op(RF_PASS_LDL, node.level, node.slot, node.slot + node_half, addr_d11);
            pass_cmd.c = node.slot;
            pass_cmd.y1 = addr_l10;
          end
          5'd1: begin
            pass_cmd = pass_op(RF_PASS_COPY, node.level, addr_l10, '0, tree_entry + node.offset);
            pass_cmd.dst_sel = RF_SRC_REGION;
          end
          5'd2: begin
            pass_cmd = pass_op(RF_PASS_SPLIT, node.level, node.slot, '0,
                               child_slot(node.level - 1'b1, 1'b0, logn, half_n));
            pass_cmd.y1 = child_slot(node.level - 1'b1, 1'b0, logn, half_n) + (node_half >> 1);
          end
          default: begin
            pass_cmd = pass_op(RF_PASS_SPLIT, node.level, addr_d11, '0,
                               child_slot(node.level - 1'b1, 1'b1, logn, half_n));
            pass_cmd.y1 = child_slot(node.level - 1'b1, 1'b1, logn, half_n) + (node_half >> 1);
          end
        endcase
      end
      ST_LEAF_LDL: begin
        pass_valid = 1'b1;
        pass_cmd = pass_op(RF_PASS_LDL, 4'd1, node.slot, node.slot + 1'b1, addr_d11);
        pass_cmd.c = node.slot;
        pass_cmd.y1 = addr_l10;
      end
      ST_LEAF_NORM: begin
        pass_valid = 1'b1;
        pass_cmd = pass_op(RF_PASS_LEAF_NORM, 4'd1, ADDR_X, '0, ADDR_X);
        pass_cmd.scalar = scalars.inv_sigma;
      end
      ST_LEAF_SCALE: begin
        pass_valid = 1'b1;
        pass_cmd = pass_op(RF_PASS_SCALE, 4'd1, ADDR_X, '0, step[0] ? ADDR_Y2 : ADDR_Y1);
        pass_cmd.scalar = step[0] ? scalars.sigma_max : scalars.sigma_min;
      end
      default: ;
    endcase
  end

  // a level 1 node fills one region row with its l10 and both leaves
  always_comb begin
    region_valid = state == ST_LEAF_ROW;
    region_req = '0;
    region_req.write = 1'b1;
    region_req.row = RF_RADDR_W'((tree_entry + node.offset) >> 1);
    region_req.wdata = {leaf_pair, leaf_l10};
  end

  assign leaf_fail = state == ST_LEAF_FETCH && leaf_wait && leaf_rsp_valid && leaf_index == 2'd3 &&
                     (!leaf_ok(leaf_pair.re, leaf_min.re, leaf_rsp.re) ||
                      !leaf_ok(leaf_pair.im, leaf_min.im, leaf_rsp.im));

  assign done = state == ST_POP && sp == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      step <= '0;
      node <= '0;
      sp <= '0;
      leaf_index <= '0;
      leaf_wait <= 1'b0;
      leaf_g0 <= '0;
      leaf_pair <= '0;
      leaf_l10 <= '0;
      leaf_min <= '0;
    end else if (clear) begin
      state <= ST_IDLE;
      step <= '0;
      node <= '0;
      sp <= '0;
      leaf_index <= '0;
      leaf_wait <= 1'b0;
      leaf_g0 <= '0;
      leaf_pair <= '0;
      leaf_l10 <= '0;
      leaf_min <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (start) begin
            step  <= '0;
            sp    <= '0;
            state <= ST_BASIS;
          end
        end

        ST_BASIS: begin
          if (pass_valid && pass_ready) begin
            step <= step + 1'b1;
            if (step == BASIS_LAST) begin
              step <= '0;
              node.level <= logn - 1'b1;
              node.slot <= child_slot(logn - 1'b1, 1'b0, logn, half_n);
              node.offset <= half_n;
              sp <= SP_W'(1);
              state <= (logn == 4'd2) ? ST_LEAF_LDL : ST_NODE;
            end
          end
        end

        // inner node of level 2 or more
        ST_NODE: begin
          if (pass_valid && pass_ready) begin
            step <= step + 1'b1;
            if (step == 5'd3) begin
              step <= '0;
              sp <= sp + 1'b1;
              node.level <= node.level - 1'b1;
              node.slot <= child_slot(node.level - 1'b1, 1'b0, logn, half_n);
              node.offset <= left_offset;
              state <= (node.level == 4'd2) ? ST_LEAF_LDL : ST_NODE;
            end
          end
        end

        // node of level 1, whose l10 and two leaves fill one region row
        ST_LEAF_LDL: begin
          if (pass_valid && pass_ready) begin
            leaf_index <= '0;
            state <= ST_LEAF_READ;
          end
        end

        ST_LEAF_READ: begin
          if (leaf_valid && leaf_ready) leaf_wait <= 1'b1;
          if (leaf_wait && leaf_rsp_valid) begin
            leaf_wait  <= 1'b0;
            leaf_index <= leaf_index + 1'b1;
            if (leaf_index == 2'd0) begin
              leaf_g0 <= leaf_rsp.re;
            end else begin
              leaf_pair <= '{re: leaf_g0, im: leaf_rsp.re};
              state <= ST_LEAF_PACK;
            end
          end
        end

        ST_LEAF_PACK: begin
          if (leaf_valid && leaf_ready) state <= ST_LEAF_NORM;
        end

        ST_LEAF_NORM: begin
          if (pass_valid && pass_ready) begin
            step <= '0;
            state <= ST_LEAF_SCALE;
          end
        end

        ST_LEAF_SCALE: begin
          if (pass_valid && pass_ready) begin
            step <= step + 1'b1;
            if (step[0]) begin
              step <= '0;
              leaf_index <= '0;
              state <= ST_LEAF_FETCH;
            end
          end
        end

        ST_LEAF_FETCH: begin
          if (leaf_valid && leaf_ready) leaf_wait <= 1'b1;
          if (leaf_wait && leaf_rsp_valid) begin
            leaf_wait  <= 1'b0;
            leaf_index <= leaf_index + 1'b1;
            case (leaf_index)
              2'd0: leaf_pair <= leaf_rsp;
              2'd1: leaf_l10 <= leaf_rsp;
              2'd2: leaf_min <= leaf_rsp;
              default: state <= ST_LEAF_ROW;
            endcase
          end
        end

        ST_LEAF_ROW: state <= ST_POP;

        default: begin
          if (sp != '0) begin
            sp <= sp - 1'b1;
            node <= stack[sp-1'b1];
            state <= (stack[sp-1'b1].level == 4'd1) ? ST_LEAF_LDL : ST_NODE;
          end
        end
      endcase

      if (done) begin
        step <= '0;
        leaf_g0 <= '0;
        leaf_pair <= '0;
        leaf_l10 <= '0;
        leaf_min <= '0;
        state <= ST_IDLE;
      end
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE);
  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    pass_valid && !pass_ready |=> pass_valid && $stable(pass_cmd));
  a_stack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sp) <= STACK);
  a_push_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(push_sel));
  // a pop never reads a frame whose push is still in flight
  a_pop_after_push :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    state == ST_POP && sp != '0 |-> !push_sel[sp-1'b1]);
  // a NaN leaf, or a NaN product with sigma_min or sigma_max, always fails the key
  logic leaf_nan;

  assign leaf_nan = fp_nan(leaf_pair.re[62:0]) || fp_nan(leaf_pair.im[62:0]) ||
                    fp_nan(leaf_min.re[62:0]) || fp_nan(leaf_min.im[62:0]) ||
                    fp_nan(leaf_rsp.re[62:0]) || fp_nan(leaf_rsp.im[62:0]);

  a_nan_leaf_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == ST_LEAF_FETCH && leaf_wait && leaf_rsp_valid && leaf_index == 2'd3 && leaf_nan |->
      leaf_fail);
  a_leaf_region_free :
  assert property (@(posedge clk) disable iff (!rst_n) region_valid |-> passes_idle);
`endif

endmodule
