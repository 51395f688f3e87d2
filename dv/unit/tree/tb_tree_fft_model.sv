module tb_tree_fft_model #(
  parameter int unsigned WORK_ENTRIES = 4096,
  parameter int unsigned REGION_ROWS = 4096
) (
  input  logic clk,
  input  logic rst_n,
  input  logic flush,
  input  logic cmd_valid,
  output logic cmd_ready,
  input  rf_pkg::rf_pass_cmd_t cmd,
  output logic done_valid,
  output rf_pkg::rf_pass_done_t done,
  input  logic leaf_mem_valid,
  output logic leaf_mem_ready,
  input  rf_pkg::rf_leaf_mem_req_t leaf_mem_req,
  output logic leaf_mem_rsp_valid,
  output rf_pkg::rf_cplx_t leaf_mem_rsp
);

  import rf_pkg::*;
  import tb_tree_fp::*;

  rf_cplx_t work[WORK_ENTRIES];
  logic [255:0] region[REGION_ROWS];
  rf_cplx_t gm[1024];

  // passes run one after the other, up to two more wait behind the running one
  localparam int unsigned QUEUE = 3;

  int unsigned now;
  rf_pass_cmd_t queue[$];
  int unsigned finish_at;
  rf_cplx_t read_queue[$];
  int unsigned read_due[$];
  int unsigned passes;

  assign cmd_ready = queue.size() < QUEUE && !flush;

  function automatic rf_cplx_t fetch(rf_src_e src, logic [RF_WADDR_W-1:0] addr);
    logic [255:0] row;
    if (src == RF_SRC_WORK) return work[addr];
    if (src == RF_SRC_REGION) begin
      row = region[addr >> 1];
      return addr[0] ? row[255:128] : row[127:0];
    end
    $fatal(1, "fft model: operand source %0d not modelled", src);
    return '0;
  endfunction

  // passes of the walker, computed at once at the end of their latency
  task automatic execute(rf_pass_cmd_t c);
    int unsigned hn;
    int unsigned qn;
    rf_cplx_t x;
    rf_cplx_t y;
    rf_cplx_t p;
    rf_cplx_t out0[512];
    rf_cplx_t out1[512];
    hn = 1 << (c.logn - 1);
    qn = hn / 2;
    case (c.op)
      RF_PASS_SPLIT: begin
        for (int u = 0; u < qn; u++) begin
          x = work[c.a + 2 * u];
          y = work[c.a + 2 * u + 1];
          out0[u] = chalf(cadd(x, y));
          out1[u] = chalf(cmul(csub(x, y), conj(gm[u+hn])));
        end
        for (int u = 0; u < qn; u++) begin
          work[c.y0+u] = out0[u];
          work[c.y1+u] = out1[u];
        end
      end
      RF_PASS_MERGE: begin
        for (int u = 0; u < qn; u++) begin
          p = cmul(work[c.b+u], gm[u+hn]);
          out0[2*u] = cadd(work[c.a+u], p);
          out0[2*u+1] = csub(work[c.a+u], p);
        end
        for (int k = 0; k < hn; k++) work[c.y0+k] = out0[k];
      end
      RF_PASS_TB0: begin
        for (int k = 0; k < hn; k++) begin
          out0[k] = cadd(cmul(csub(fetch(c.src_a, c.a + k), fetch(c.src_b, c.b + k)),
                              fetch(c.src_c, c.c + k)), work[c.d+k]);
        end
        for (int k = 0; k < hn; k++) work[c.y0+k] = out0[k];
      end
      default: $fatal(1, "fft model: pass %0d not modelled", c.op);
    endcase
  endtask

  always @(posedge clk) begin
    now <= now + 1;
    done_valid <= 1'b0;
    leaf_mem_rsp_valid <= 1'b0;
    if (!rst_n || flush) begin
      queue.delete();
      read_queue.delete();
      read_due.delete();
    end else begin
      if (queue.size() != 0 && now >= finish_at) begin
        execute(queue[0]);
        done_valid <= 1'b1;
        done <= '{tag: queue[0].tag, flag: 1'b0};
        void'(queue.pop_front());
        if (queue.size() != 0) finish_at <= now + 20 + (1 << (queue[0].logn - 1));
      end
      if (cmd_valid && cmd_ready) begin
        if (queue.size() == 0) finish_at <= now + 20 + (1 << (cmd.logn - 1));
        queue.push_back(cmd);
        passes <= passes + 1;
      end
      // the leaf port sees the work memory once every accepted pass has run
      if (leaf_mem_valid && leaf_mem_ready && queue.size() != 0 && !leaf_mem_req.write &&
          leaf_mem_req.src == RF_SRC_WORK) begin
        $fatal(1, "fft model: leaf read while a pass is pending");
      end
      if (leaf_mem_valid && leaf_mem_ready) begin
        if (leaf_mem_req.write) begin
          if (leaf_mem_req.src != RF_SRC_WORK) $fatal(1, "fft model: leaf write outside work memory");
          work[leaf_mem_req.addr] = leaf_mem_req.data;
        end else begin
          read_queue.push_back(fetch(leaf_mem_req.src, leaf_mem_req.addr));
          read_due.push_back(now + 2 + $urandom_range(0, 2));
        end
      end
      if (read_due.size() != 0 && read_due[0] <= now) begin
        void'(read_due.pop_front());
        leaf_mem_rsp_valid <= 1'b1;
        leaf_mem_rsp <= read_queue.pop_front();
      end
    end
  end

  always @(negedge clk) begin
    leaf_mem_ready = ($urandom_range(99) < 75) &&
                     (queue.size() == 0 || leaf_mem_req.src != RF_SRC_WORK);
  end

endmodule
