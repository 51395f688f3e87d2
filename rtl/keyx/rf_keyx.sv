module rf_keyx #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    parameter type job_t = rf_pkg::rf_f_job_t,
    parameter type done_t = rf_pkg::rf_f_done_t,
    parameter type dma_cmd_t = rf_pkg::rf_dma_cmd_t,
    parameter type dma_rbeat_t = rf_pkg::rf_dma_rbeat_t,
    parameter type spg_cmd_t = rf_pkg::rf_spg_cmd_t,
    parameter type byte_beat_t = rf_pkg::rf_byte_beat_t,
    parameter type pass_cmd_t = rf_pkg::rf_pass_cmd_t,
    parameter type coef_t = rf_pkg::rf_coef_beat_t,
    parameter type leaf_req_t = rf_pkg::rf_leaf_mem_req_t,
    parameter type region_req_t = rf_pkg::rf_region_req_t,
    parameter type ntt_cmd_t = rf_pkg::rf_ntt_cmd_t,
    parameter type ntt_done_t = rf_pkg::rf_ntt_done_t
) (
    input logic clk,
    input logic rst_n,

    // job
    input logic start,
    input job_t job,
    input logic job_abort,
    output logic busy,
    output logic done_valid,
    output done_t done,
    // the leaf checks use three of the scalars
    /* verilator lint_off UNUSEDSIGNAL */
    input rf_pkg::rf_scalars_t scalars,
    /* verilator lint_on UNUSEDSIGNAL */

    // DMA read client
    output logic dma_cmd_valid,
    input logic dma_cmd_ready,
    output dma_cmd_t dma_cmd,
    input logic dma_beat_valid,
    output logic dma_beat_ready,
    input dma_rbeat_t dma_beat,

    // sponge 2
    output logic spg_flush,
    output logic spg_cmd_valid,
    input logic spg_cmd_ready,
    output spg_cmd_t spg_cmd,
    input logic spg_cmd_done,
    output logic spg_absorb_valid,
    input logic spg_absorb_ready,
    output byte_beat_t spg_absorb,
    input logic spg_state_valid,
    input logic [rf_pkg::RF_KECCAK_W-1:0] spg_state,
    input logic [7:0] spg_state_pos,

    // rf_fft passes, coefficient stream and leaf access
    output logic pass_valid,
    input logic pass_ready,
    output pass_cmd_t pass_cmd,
    input logic pass_done,
    output logic coef_valid,
    input logic coef_ready,
    output coef_t coef,
    output logic leaf_valid,
    input logic leaf_ready,
    output leaf_req_t leaf_req,
    input logic leaf_rsp_valid,
    input rf_pkg::rf_cplx_t leaf_rsp,

    // key region rows
    output logic region_valid,
    output region_req_t region_req,

    // F partition of rf_ntt
    output logic ntt_cmd_valid,
    input logic ntt_cmd_ready,
    output ntt_cmd_t ntt_cmd,
    input logic ntt_done_valid,
    // only the flag of a check is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ntt_done_t ntt_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ntt_load_valid,
    input logic ntt_load_ready,
    output logic [15:0] ntt_load,
    input logic ntt_store_valid,
    output logic ntt_store_ready,
    input logic [15:0] ntt_store
);

  import rf_pkg::*;
  import rf_keyx_pkg::*;

  localparam int unsigned WORK = rf_work_cplx(CFG);
  localparam int unsigned STACK = CFG.max_logn;
  localparam int unsigned SP_W = $clog2(STACK + 1);
  localparam int unsigned COEF_IDX_W = $clog2(4 * rf_max_n(CFG) + 1);
  localparam int unsigned PREFIX_ROWS = 7;
  localparam int unsigned BEAT_COEFS = RF_AXI_DATA_W / RF_COEF_W;
  localparam int unsigned PK_COEFS = RF_ROW_W / RF_COEF_W;
  localparam logic [AW-1:0] ADDR_X = AW'(WORK - 8);
  localparam logic [AW-1:0] ADDR_Y1 = AW'(WORK - 6);
  localparam logic [AW-1:0] ADDR_Y2 = AW'(WORK - 4);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_LOAD,
    ST_SAVE,
    ST_PREFIX,
    ST_BASIS,
    ST_NODE,
    ST_LEAF_LDL,
    ST_LEAF_READ,
    ST_LEAF_PACK,
    ST_LEAF_NORM,
    ST_LEAF_SCALE,
    ST_LEAF_FETCH,
    ST_LEAF_ROW,
    ST_POP,
    ST_NTT,
    ST_CLEAR,
    ST_FINISH
  } state_e;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_WAIT,
    ISSUE_DONE
  } issue_e;

  typedef struct packed {
    logic [LOGN_W-1:0] level;
    logic [AW-1:0] slot;
    logic [AW-1:0] offset;
  } frame_t;

  state_e state;
  // the key address is the only descriptor field used after the start
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  rf_status_e status;
  logic [LOGN_W-1:0] logn;
  logic [AW-1:0] n;
  logic [AW-1:0] half_n;
  logic stop;
  logic key_bad;
  logic read_error;

  // one outstanding operation at a time on each port
  issue_e pass_state;
  issue_e ntt_state;
  logic [4:0] step;

  // key image stream
  logic cmd_sent;
  logic logn_beat_sent;
  logic image_done;
  logic absorb_started;
  logic [7:0] spg_step;
  logic gear_full;
  logic [RF_AXI_DATA_W-1:0] gear_data;
  logic [$clog2(BEAT_COEFS+1)-1:0] gear_left;
  logic [COEF_IDX_W-1:0] coef_index;
  logic [1:0] poly;
  logic poly_armed;
  logic poly_pass_sent;
  logic poly_ntt_sent;
  logic poly_flow;
  logic poly_fft_done;
  logic poly_ntt_done;
  logic coef_fire;
  logic beat_take;
  logic [AW-1:0] poly_coefs;
  logic load_done;

  assign dma_cmd_valid = state == ST_LOAD && !cmd_sent;
  always_comb begin
    dma_cmd = '0;
    dma_cmd.addr = job_q.desc.key_addr;
    dma_cmd.len = 32'(n) << 3;
  end

  // the image beat goes to the sponge and the coefficient gearbox together
  assign beat_take = state == ST_LOAD && absorb_started && logn_beat_sent && !gear_full &&
                     dma_beat_valid && spg_absorb_ready && !image_done;
  assign dma_beat_ready = beat_take;

  always_comb begin
    spg_absorb = '0;
    if (!logn_beat_sent) begin
      spg_absorb.data  = 128'(logn);
      spg_absorb.bytes = 5'd1;
    end else begin
      spg_absorb.data  = dma_beat.data;
      spg_absorb.bytes = dma_beat.bytes;
      spg_absorb.last  = dma_beat.last;
    end
  end
  assign spg_absorb_valid = state == ST_LOAD && absorb_started &&
                            (!logn_beat_sent || (dma_beat_valid && !gear_full && !image_done));

  assign coef_fire = gear_full && poly_flow && coef_ready && ntt_load_ready;
  assign coef_valid = gear_full && poly_flow && ntt_load_ready;
  assign ntt_load_valid = gear_full && poly_flow && coef_ready;
  assign coef.value = 32'($signed(gear_data[RF_COEF_W-1:0]));
  assign coef.last = poly_coefs == n - 1'b1;
  assign ntt_load = gear_data[RF_COEF_W-1:0];
  assign load_done = coef_index == COEF_IDX_W'(32'(n) << 2) && !poly_armed;

  // work memory plan
  logic [AW-1:0] addr_d11;
  logic [AW-1:0] addr_l10;
  logic [AW-1:0] tree_entry;
  logic [AW-1:0] pk_row;

  assign addr_d11 = half_n * AW'(3);
  assign addr_l10 = half_n << 2;
  assign tree_entry = n << 1;
  assign pk_row = AW'(rf_key_pk_row(32'(logn)));

  // tree walk
  frame_t node;
  frame_t stack[STACK];
  logic [SP_W-1:0] sp;
  logic [AW-1:0] node_half;
  logic [AW-1:0] left_offset;
  logic [AW-1:0] right_offset;

  assign node_half = AW'(1) << (node.level - 1'b1);
  assign left_offset = node.offset + node_half;
  assign right_offset = left_offset + (AW'(node.level) << (node.level - 4'd2));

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

  assign leaf_valid = !leaf_wait &&
                      (state == ST_LEAF_READ || state == ST_LEAF_PACK || state == ST_LEAF_FETCH);
  always_comb begin
    leaf_req = '0;
    leaf_req.src = RF_SRC_WORK;
    leaf_req.write = state == ST_LEAF_PACK;
    leaf_req.addr = (state == ST_LEAF_PACK) ? ADDR_X : leaf_read_addr;
    leaf_req.data = leaf_pair;
  end


  // pass and NTT issue
  pass_cmd_t pass_cmd_d;
  logic pass_want;
  ntt_cmd_t ntt_cmd_d;
  logic ntt_want;
  logic poly_issue;

  always_comb begin
    pass_want  = 1'b0;
    pass_cmd_d = '0;
    case (state)
      ST_LOAD: begin
        pass_want  = poly_armed && !poly_pass_sent;
        pass_cmd_d = pass_op(RF_PASS_LOAD_INT, logn, AW'(poly) * half_n, '0, AW'(poly) * half_n);
      end
      ST_BASIS: begin
        pass_want  = !stop;
        pass_cmd_d = basis_step(step, logn, half_n, tree_entry);
      end
      ST_NODE: begin
        pass_want = !stop;
        case (step)
          5'd0: begin
            pass_cmd_d =
                pass_op(RF_PASS_LDL, node.level, node.slot, node.slot + node_half, addr_d11);
            pass_cmd_d.c = node.slot;
            pass_cmd_d.y1 = addr_l10;
          end
          5'd1: begin
            pass_cmd_d = pass_op(RF_PASS_COPY, node.level, addr_l10, '0, tree_entry + node.offset);
            pass_cmd_d.dst_sel = RF_SRC_REGION;
          end
          5'd2: begin
            pass_cmd_d = pass_op(
              RF_PASS_SPLIT,
              node.level,
              node.slot,
              '0,
              child_slot(
                node.level - 1'b1, 1'b0, logn, half_n)
            );
            pass_cmd_d.y1 = child_slot(node.level - 1'b1, 1'b0, logn, half_n) + (node_half >> 1);
          end
          default: begin
            pass_cmd_d = pass_op(
              RF_PASS_SPLIT,
              node.level,
              addr_d11,
              '0,
              child_slot(
                node.level - 1'b1, 1'b1, logn, half_n)
            );
            pass_cmd_d.y1 = child_slot(node.level - 1'b1, 1'b1, logn, half_n) + (node_half >> 1);
          end
        endcase
      end
      ST_LEAF_LDL: begin
        pass_want = !stop;
        pass_cmd_d = pass_op(RF_PASS_LDL, 4'd1, node.slot, node.slot + 1'b1, addr_d11);
        pass_cmd_d.c = node.slot;
        pass_cmd_d.y1 = addr_l10;
      end
      ST_LEAF_NORM: begin
        pass_want = 1'b1;
        pass_cmd_d = pass_op(RF_PASS_LEAF_NORM, 4'd1, ADDR_X, '0, ADDR_X);
        pass_cmd_d.scalar = scalars.inv_sigma;
      end
      ST_LEAF_SCALE: begin
        pass_want = 1'b1;
        pass_cmd_d = pass_op(RF_PASS_SCALE, 4'd1, ADDR_X, '0, step[0] ? ADDR_Y2 : ADDR_Y1);
        pass_cmd_d.scalar = step[0] ? scalars.sigma_max : scalars.sigma_min;
      end
      ST_CLEAR: begin
        pass_want  = !step[0];
        pass_cmd_d = pass_op(RF_PASS_CLEAR, LOGN_W'(CFG.max_logn + 2), '0, '0, '0);
      end
      default: ;
    endcase
  end

  always_comb begin
    ntt_want  = 1'b0;
    ntt_cmd_d = '0;
    case (state)
      ST_LOAD: begin
        ntt_want = poly_armed && !poly_ntt_sent;
        ntt_cmd_d.op = RF_NTT_LOAD;
        ntt_cmd_d.logn = logn;
        ntt_cmd_d.a = RF_NADDR_W'(poly) * RF_NADDR_W'(n);
        ntt_cmd_d.signed_load = 1'b1;
      end
      ST_NTT: begin
        ntt_want  = !stop;
        ntt_cmd_d = ntt_step(step, logn, n);
      end
      ST_CLEAR: begin
        ntt_want = !step[1];
        ntt_cmd_d.op = RF_NTT_CLEAR;
        ntt_cmd_d.logn = LOGN_W'(CFG.max_logn);
      end
      default: ;
    endcase
  end

  assign pass_valid = pass_state == ISSUE_IDLE && pass_want;
  assign pass_cmd = pass_cmd_d;
  assign ntt_cmd_valid = ntt_state == ISSUE_IDLE && ntt_want;
  assign ntt_cmd = ntt_cmd_d;

  // a new polynomial starts once the previous one is fully in both memories
  assign poly_issue = state == ST_LOAD && !poly_armed && coef_index != COEF_IDX_W'(32'(n) << 2) &&
                      pass_state == ISSUE_IDLE && ntt_state == ISSUE_IDLE;
  assign poly_flow = poly_armed && poly_pass_sent && poly_ntt_sent;

  // sponge commands
  always_comb begin
    spg_cmd = '0;
    spg_cmd_valid = 1'b0;
    case (state)
      ST_LOAD: begin
        spg_cmd_valid = spg_step == 8'd0 || spg_step == 8'd2;
        spg_cmd.op = (spg_step == 8'd0) ? RF_SPG_INIT : RF_SPG_ABSORB;
        spg_cmd.count = (32'(n) << 3) + 32'd1;
      end
      ST_SAVE: begin
        spg_cmd_valid = spg_step == 8'd0;
        spg_cmd.op = RF_SPG_SAVE;
      end
      default: ;
    endcase
  end

  // region writes of prefix, leaf and public key rows
  logic [2:0] prefix_row;
  logic [PREFIX_ROWS*RF_ROW_W-1:0] prefix_image;
  logic [RF_ROW_W-1:0] pk_data;
  logic [$clog2(PK_COEFS+1)-1:0] pk_count;
  logic [AW-1:0] pk_index;
  logic pk_write;
  logic [AW-1:0] store_count;

  assign prefix_image = {
    {(PREFIX_ROWS * RF_ROW_W - RF_KECCAK_W - 8) {1'b0}}, spg_state_pos, spg_state
  };
  assign ntt_store_ready = state == ST_NTT && !pk_write;

  always_comb begin
    region_valid = 1'b0;
    region_req = '0;
    region_req.write = 1'b1;
    if (state == ST_PREFIX) begin
      region_valid = 1'b1;
      region_req.row = RF_RADDR_W'(rf_key_prefix_row(32'(logn))) + RF_RADDR_W'(prefix_row);
      region_req.wdata = prefix_image[RF_ROW_W*prefix_row+:RF_ROW_W];
    end else if (state == ST_LEAF_ROW) begin
      region_valid = 1'b1;
      region_req.row = RF_RADDR_W'((tree_entry + node.offset) >> 1);
      region_req.wdata = {leaf_pair, leaf_l10};
    end else if (pk_write) begin
      region_valid = 1'b1;
      region_req.row = RF_RADDR_W'(pk_row + pk_index);
      region_req.wdata = pk_data;
    end
  end

  // sequencer
  assign busy = state != ST_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      job_q <= '0;
      status <= RF_ST_OK;
      logn <= '0;
      n <= '0;
      half_n <= '0;
      stop <= 1'b0;
      key_bad <= 1'b0;
      read_error <= 1'b0;
      pass_state <= ISSUE_IDLE;
      ntt_state <= ISSUE_IDLE;
      step <= '0;
      cmd_sent <= 1'b0;
      logn_beat_sent <= 1'b0;
      image_done <= 1'b0;
      absorb_started <= 1'b0;
      spg_step <= '0;
      gear_full <= 1'b0;
      gear_data <= '0;
      gear_left <= '0;
      coef_index <= '0;
      poly <= '0;
      poly_armed <= 1'b0;
      poly_pass_sent <= 1'b0;
      poly_ntt_sent <= 1'b0;
      poly_fft_done <= 1'b0;
      poly_ntt_done <= 1'b0;
      poly_coefs <= '0;
      node <= '0;
      sp <= '0;
      leaf_index <= '0;
      leaf_wait <= 1'b0;
      leaf_g0 <= '0;
      leaf_pair <= '0;
      leaf_l10 <= '0;
      leaf_min <= '0;
      prefix_row <= '0;
      pk_data <= '0;
      pk_count <= '0;
      pk_index <= '0;
      pk_write <= 1'b0;
      store_count <= '0;
      spg_flush <= 1'b0;
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      spg_flush  <= 1'b0;
      done_valid <= 1'b0;
      if (job_abort && state != ST_IDLE) stop <= 1'b1;

      // pass and NTT handshakes
      if (pass_valid && pass_ready) pass_state <= ISSUE_WAIT;
      if (pass_state == ISSUE_WAIT && pass_done) pass_state <= ISSUE_DONE;
      if (ntt_cmd_valid && ntt_cmd_ready) ntt_state <= ISSUE_WAIT;
      if (ntt_state == ISSUE_WAIT && ntt_done_valid) ntt_state <= ISSUE_DONE;

      // region write of a full public key row
      if (pk_write) begin
        pk_write <= 1'b0;
        pk_index <= pk_index + 1'b1;
        pk_data  <= '0;
      end

      unique case (state)
        ST_IDLE: begin
          if (start) begin
            job_q <= job;
            logn <= job.logn;
            n <= AW'(1) << job.logn;
            half_n <= AW'(1) << (job.logn - 1'b1);
            status <= RF_ST_OK;
            stop <= 1'b0;
            key_bad <= 1'b0;
            read_error <= 1'b0;
            step <= '0;
            cmd_sent <= 1'b0;
            logn_beat_sent <= 1'b0;
            image_done <= 1'b0;
            absorb_started <= 1'b0;
            spg_step <= '0;
            gear_full <= 1'b0;
            coef_index <= '0;
            poly <= '0;
            poly_armed <= 1'b0;
            poly_coefs <= '0;
            sp <= '0;
            pk_index <= '0;
            pk_count <= '0;
            pk_data <= '0;
            store_count <= '0;
            state <= ST_LOAD;
          end
        end

        // image into the sponge, the work memory and the NTT partition
        ST_LOAD: begin
          if (dma_cmd_valid && dma_cmd_ready) cmd_sent <= 1'b1;
          if (spg_cmd_valid && spg_cmd_ready) spg_step <= spg_step + 1'b1;
          if (spg_step == 8'd1 && spg_cmd_done) spg_step <= 8'd2;
          if (spg_step == 8'd3) absorb_started <= 1'b1;
          if (spg_absorb_valid && spg_absorb_ready && !logn_beat_sent) logn_beat_sent <= 1'b1;
          if (spg_step == 8'd3 && spg_cmd_done) spg_step <= 8'd4;
          if (beat_take) begin
            gear_full <= 1'b1;
            gear_data <= dma_beat.data;
            gear_left <= $bits(gear_left)'(dma_beat.bytes >> 1);
            if (dma_beat.err) read_error <= 1'b1;
            if (dma_beat.last) image_done <= 1'b1;
          end
          if (pass_valid && pass_ready) poly_pass_sent <= 1'b1;
          if (ntt_cmd_valid && ntt_cmd_ready) poly_ntt_sent <= 1'b1;
          if (poly_issue) begin
            poly_armed <= 1'b1;
            poly_pass_sent <= 1'b0;
            poly_ntt_sent <= 1'b0;
            poly_fft_done <= 1'b0;
            poly_ntt_done <= 1'b0;
            poly_coefs <= '0;
          end
          if (coef_fire) begin
            gear_data <= gear_data >> RF_COEF_W;
            gear_left <= gear_left - 1'b1;
            if (gear_left == 1) gear_full <= 1'b0;
            coef_index <= coef_index + 1'b1;
            poly_coefs <= poly_coefs + 1'b1;
          end
          if (poly_armed && pass_state == ISSUE_DONE) begin
            pass_state <= ISSUE_IDLE;
            poly_fft_done <= 1'b1;
          end
          if (poly_armed && ntt_state == ISSUE_DONE) begin
            ntt_state <= ISSUE_IDLE;
            poly_ntt_done <= 1'b1;
          end
          if (poly_armed && poly_fft_done && poly_ntt_done) begin
            poly_armed <= 1'b0;
            poly <= poly + 1'b1;
          end
          if (load_done && spg_step == 8'd4) begin
            spg_step <= '0;
            state <= ST_SAVE;
          end
        end

        ST_SAVE: begin
          if (spg_cmd_valid && spg_cmd_ready) spg_step <= 8'd1;
          if (spg_state_valid) begin
            prefix_row <= '0;
            state <= ST_PREFIX;
          end
        end

        ST_PREFIX: begin
          prefix_row <= prefix_row + 1'b1;
          if (prefix_row == 3'(PREFIX_ROWS - 1)) begin
            step  <= '0;
            state <= (read_error || stop) ? ST_CLEAR : ST_BASIS;
          end
        end

        ST_BASIS: begin
          if (pass_state == ISSUE_DONE) begin
            pass_state <= ISSUE_IDLE;
            step <= step + 1'b1;
            if (step == BASIS_LAST) begin
              step <= '0;
              node.level <= logn - 1'b1;
              node.slot <= child_slot(logn - 1'b1, 1'b0, logn, half_n);
              node.offset <= half_n;
              stack[0].level <= logn - 1'b1;
              stack[0].slot <= child_slot(logn - 1'b1, 1'b1, logn, half_n);
              stack[0].offset <= half_n + (AW'(logn) << (logn - 4'd2));
              sp <= SP_W'(1);
              state <= (logn == 4'd2) ? ST_LEAF_LDL : ST_NODE;
            end
          end
          if (stop && pass_state == ISSUE_IDLE) begin
            step  <= '0;
            state <= ST_CLEAR;
          end
        end

        // inner node of level 2 or more
        ST_NODE: begin
          if (pass_state == ISSUE_DONE) begin
            pass_state <= ISSUE_IDLE;
            step <= step + 1'b1;
            if (step == 5'd3) begin
              step <= '0;
              stack[sp].level <= node.level - 1'b1;
              stack[sp].slot <= child_slot(node.level - 1'b1, 1'b1, logn, half_n);
              stack[sp].offset <= right_offset;
              sp <= sp + 1'b1;
              node.level <= node.level - 1'b1;
              node.slot <= child_slot(node.level - 1'b1, 1'b0, logn, half_n);
              node.offset <= left_offset;
              state <= (node.level == 4'd2) ? ST_LEAF_LDL : ST_NODE;
            end
          end
          if (stop && pass_state == ISSUE_IDLE) begin
            step  <= '0;
            state <= ST_CLEAR;
          end
        end

        // node of level 1, whose l10 and two leaves fill one region row
        ST_LEAF_LDL: begin
          if (pass_state == ISSUE_DONE) begin
            pass_state <= ISSUE_IDLE;
            leaf_index <= '0;
            state <= ST_LEAF_READ;
          end
          if (stop && pass_state == ISSUE_IDLE) begin
            step  <= '0;
            state <= ST_CLEAR;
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
          if (pass_state == ISSUE_DONE) begin
            pass_state <= ISSUE_IDLE;
            step <= '0;
            state <= ST_LEAF_SCALE;
          end
        end

        ST_LEAF_SCALE: begin
          if (pass_state == ISSUE_DONE) begin
            pass_state <= ISSUE_IDLE;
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
              default: begin
                if (!leaf_ok(
                        leaf_pair.re, leaf_min.re, leaf_rsp.re
                    ) || !leaf_ok(
                        leaf_pair.im, leaf_min.im, leaf_rsp.im
                    )) begin
                  key_bad <= 1'b1;
                end
                state <= ST_LEAF_ROW;
              end
            endcase
          end
        end

        ST_LEAF_ROW: state <= ST_POP;

        ST_POP: begin
          if (sp == '0) begin
            step  <= '0;
            state <= ST_NTT;
          end else begin
            sp <= sp - 1'b1;
            node <= stack[sp-1'b1];
            state <= (stack[sp-1'b1].level == 4'd1) ? ST_LEAF_LDL : ST_NODE;
          end
          if (stop) begin
            step  <= '0;
            state <= ST_CLEAR;
          end
        end

        // NTT checks, then NTT(h) into the public key rows
        ST_NTT: begin
          if (ntt_store_valid && ntt_store_ready) begin
            pk_data[RF_COEF_W*pk_count+:RF_COEF_W] <= ntt_store;
            store_count <= store_count + 1'b1;
            if (32'(pk_count) == PK_COEFS - 1 || store_count == n - 1'b1) begin
              pk_count <= '0;
              pk_write <= 1'b1;
            end else begin
              pk_count <= pk_count + 1'b1;
            end
          end
          if (ntt_state == ISSUE_DONE && !pk_write && (step != NTT_LAST || store_count == n)) begin
            ntt_state <= ISSUE_IDLE;
            step <= step + 1'b1;
            // both checks raise the flag on a bad key, for a nonzero point or a zero of NTT(f)
            if ((step == NTT_ZERO_STEP || step == NTT_INV_STEP) && ntt_done.flag) key_bad <= 1'b1;
            if (step == NTT_LAST || key_bad || stop ||
                ((step == NTT_ZERO_STEP || step == NTT_INV_STEP) && ntt_done.flag)) begin
              step  <= '0;
              state <= ST_CLEAR;
            end
          end
        end

        // clear the work memory and the NTT partition, drop the sponge state
        ST_CLEAR: begin
          if (pass_valid && pass_ready) step[0] <= 1'b1;
          if (ntt_cmd_valid && ntt_cmd_ready) step[1] <= 1'b1;
          if (step[1:0] == 2'b11 && pass_state == ISSUE_DONE && ntt_state == ISSUE_DONE) begin
            pass_state <= ISSUE_IDLE;
            ntt_state <= ISSUE_IDLE;
            spg_flush <= 1'b1;
            state <= ST_FINISH;
          end
        end

        default: begin
          done_valid <= 1'b1;
          done.restarts <= '0;
          if (read_error) done.status <= RF_ST_DMA_ERROR;
          else if (stop) done.status <= RF_ST_ABORTED;
          else if (key_bad) done.status <= RF_ST_INVALID;
          else done.status <= status;
          gear_data <= '0;
          leaf_g0 <= '0;
          leaf_pair <= '0;
          leaf_l10 <= '0;
          leaf_min <= '0;
          state <= ST_IDLE;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE);
  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_valid && !pass_ready |=> pass_valid && $stable(
      pass_cmd
  ));
  a_ntt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ntt_cmd_valid && !ntt_cmd_ready |=> ntt_cmd_valid && $stable(
      ntt_cmd
  ));
  a_stack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sp) <= STACK);
  a_leaf_region_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    region_valid |-> pass_state != ISSUE_WAIT || state == ST_NTT);
  a_coef_pair :
  assert property (@(posedge clk) disable iff (!rst_n) coef_fire |-> 32'(poly_coefs) < 32'(n));
`endif

endmodule
