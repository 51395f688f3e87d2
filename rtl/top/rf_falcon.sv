module rf_falcon #(
    parameter rf_pkg::rf_cfg_t CFG = rf_pkg::RF_CFG_DEFAULT,
    localparam int unsigned LITE_ADDR_W = rf_pkg::RF_LITE_ADDR_W,
    localparam int unsigned LITE_DATA_W = rf_pkg::RF_LITE_DATA_W,
    localparam int unsigned ID_W = rf_pkg::RF_AXI_ID_W,
    localparam int unsigned ADDR_W = rf_pkg::RF_AXI_ADDR_W,
    localparam int unsigned DATA_W = rf_pkg::RF_AXI_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input logic [LITE_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [LITE_DATA_W-1:0] s_axil_wdata,
    input logic [LITE_DATA_W/8-1:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [LITE_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [LITE_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,

    // AXI4 master
    output logic [ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [DATA_W-1:0] m_axi_wdata,
    output logic [DATA_W/8-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [ID_W-1:0] m_axi_rid,
    input logic [DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    // TRNG
    input logic trng_valid,
    output logic trng_ready,
    input logic [63:0] trng_data,

    output logic irq
);

  import rf_pkg::*;

  localparam int unsigned CONTEXTS = 3;
  localparam int unsigned REGIONS = rf_regions(CFG);
  localparam int unsigned REGION_W = $clog2(RF_REGION_LIMIT);
  localparam int unsigned RD = RF_DMA_RD_CLIENTS;
  localparam int unsigned WR = RF_DMA_WR_CLIENTS;
  localparam int unsigned P = CFG.fp_pipes;
  localparam int unsigned CONST_ADDR_W = RF_CONST_ADDR_W;
  localparam int unsigned SPG_F = 0;
  localparam int unsigned SPG_V = 1;
  localparam int unsigned SPG_SEED = 2;
  localparam int unsigned NTT_F = 0;
  localparam int unsigned NTT_V = 1;

  // reset
  logic rst_n_sync;
  logic core_s_axil_awready;
  logic core_s_axil_wready;
  logic core_s_axil_bvalid;
  logic core_s_axil_arready;
  logic core_s_axil_rvalid;
  logic core_irq;
  logic core_trng_ready;
  logic core_m_axi_awvalid;
  logic core_m_axi_wvalid;
  logic core_m_axi_bready;
  logic core_m_axi_arvalid;
  logic core_m_axi_rready;

  rf_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_sync)
  );

  // handshake outputs are held low during reset, also before the first clock edge
  // has cleared the registers behind them
  assign s_axil_awready = core_s_axil_awready && rst_n_sync;
  assign s_axil_wready = core_s_axil_wready && rst_n_sync;
  assign s_axil_bvalid = core_s_axil_bvalid && rst_n_sync;
  assign s_axil_arready = core_s_axil_arready && rst_n_sync;
  assign s_axil_rvalid = core_s_axil_rvalid && rst_n_sync;
  assign irq = core_irq && rst_n_sync;
  assign trng_ready = core_trng_ready && rst_n_sync;
  assign m_axi_awvalid = core_m_axi_awvalid && rst_n_sync;
  assign m_axi_wvalid = core_m_axi_wvalid && rst_n_sync;
  assign m_axi_bready = core_m_axi_bready && rst_n_sync;
  assign m_axi_arvalid = core_m_axi_arvalid && rst_n_sync;
  assign m_axi_rready = core_m_axi_rready && rst_n_sync;

  // host queues and sequencer
  logic [CONTEXTS-1:0] job_valid;
  logic [CONTEXTS-1:0] job_ready;
  rf_job_t job[CONTEXTS];
  logic abort_valid;
  logic [1:0] abort_queue;
  logic [5:0] abort_index;
  logic done_valid;
  logic done_ready;
  rf_job_done_t done;
  logic engine_idle;
  logic [CONTEXTS-1:0] ctx_busy;
  logic wipe_done;
  logic [15:0] restart_limit;
  logic [31:0] dma_timeout;
  /* verilator lint_off UNUSEDSIGNAL */
  // dispatch gating stays inside rf_hostq
  logic dispatch_enable;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] keygen_limit;
  logic prime_req_valid;
  rf_prime_req_t prime_req;
  rf_prime_t prime_data;
  logic sched_req_valid;
  rf_sched_req_t sched_req;
  rf_sched_t sched_data;
  rf_kg_scalars_t kg_scalars_f;
  rf_kg_cdt_t kg_cdt;

  // constant store
  logic const_wr_valid;
  logic const_wr_ready;
  logic [CONST_ADDR_W-1:0] const_wr_addr;
  logic [31:0] const_wr_data;
  logic const_wr_err;
  logic const_rd_valid;
  logic const_rd_ready;
  logic [CONST_ADDR_W-1:0] const_rd_addr;
  logic [31:0] const_rd_data;
  logic const_rd_err;
  logic const_set;
  logic const_valid;
  logic const_lock;
  logic wipe_regions;
  logic [P-1:0] fft_tw_req_valid;
  logic [P-1:0][10:0] fft_tw_index;
  rf_cplx_t [P-1:0] fft_tw_data;
  logic [1:0] ntt_tw_req_valid;
  logic [1:0] ntt_tw_inverse;
  logic [1:0][9:0] ntt_tw_index;
  logic [1:0][15:0] ntt_tw_data;
  logic [3:0] logn_f;
  logic [3:0] logn_v;
  rf_scalars_t scalars_f;
  rf_scalars_t scalars_v;
  rf_exp_coefs_t exp_coefs;
  rf_cdt_t cdt;

  // DMA clients
  logic [RD-1:0] rd_cmd_valid;
  logic [RD-1:0] rd_cmd_ready;
  rf_dma_cmd_t rd_cmd[RD];
  logic [RD-1:0] rd_beat_valid;
  logic [RD-1:0] rd_beat_ready;
  rf_dma_rbeat_t rd_beat[RD];
  logic [WR-1:0] wr_cmd_valid;
  logic [WR-1:0] wr_cmd_ready;
  rf_dma_cmd_t wr_cmd[WR];
  logic [WR-1:0] wr_beat_valid;
  logic [WR-1:0] wr_beat_ready;
  rf_dma_wbeat_t wr_beat[WR];
  logic [WR-1:0] wr_resp_valid;
  rf_dma_wresp_t wr_resp[WR];
  logic [RD-1:0] rd_addr_issued;
  logic [WR-1:0] wr_addr_issued;
  logic fault_due;
  logic fault_valid;
  rf_axi_ch_e fault_channel;
  logic [ADDR_W-1:0] fault_addr;
  logic [1:0] fault_client;
  logic fault;
  logic [RD-1:0] rd_cancel;
  logic [RD-1:0] rd_clear;
  logic [RD-1:0] rd_clean;
  logic [WR-1:0] wr_cancel;
  logic [RD-1:0] rd_idle;
  logic [WR-1:0] wr_idle;

  // sponges
  logic [RF_SPONGES-1:0] spg_flush;
  logic [RF_SPONGES-1:0] spg_cmd_valid;
  logic [RF_SPONGES-1:0] spg_cmd_ready;
  rf_spg_cmd_t [RF_SPONGES-1:0] spg_cmd;
  logic [RF_SPONGES-1:0] spg_cmd_done;
  logic [RF_SPONGES-1:0] spg_absorb_valid;
  logic [RF_SPONGES-1:0] spg_absorb_ready;
  rf_byte_beat_t [RF_SPONGES-1:0] spg_absorb;
  logic [RF_SPONGES-1:0] spg_out_valid;
  logic [RF_SPONGES-1:0] spg_out_ready;
  rf_byte_beat_t [RF_SPONGES-1:0] spg_out;
  logic [RF_SPONGES-1:0] spg_coef_valid;
  logic [RF_SPONGES-1:0] spg_coef_ready;
  logic [RF_SPONGES-1:0][15:0] spg_coef;
  logic tape_valid;
  logic tape_ready;
  rf_tape_rec_t tape;
  logic [RF_SPONGES-1:0] spg_state_valid;
  logic [RF_SPONGES-1:0][RF_KECCAK_W-1:0] spg_state_out;
  logic [RF_SPONGES-1:0][7:0] spg_state_pos;
  logic [RF_SPONGES-1:0][RF_KECCAK_W-1:0] spg_state_in;

  // NTT partitions
  logic [1:0] ntt_flush;
  logic [1:0] ntt_cmd_valid;
  logic [1:0] ntt_cmd_ready;
  rf_ntt_cmd_t [1:0] ntt_cmd;
  logic [1:0] ntt_done_valid;
  rf_ntt_done_t [1:0] ntt_done;
  logic [1:0] ntt_in_valid;
  logic [1:0] ntt_in_ready;
  logic [1:0][RF_COEF_W-1:0] ntt_in;
  logic [1:0] ntt_out_valid;
  logic [1:0] ntt_out_ready;
  logic [1:0][RF_COEF_W-1:0] ntt_out;

  // F context and key regions
  logic f_start;
  logic f_ready;
  rf_f_job_t f_job;
  logic f_busy;
  logic f_halted;
  logic f_done_valid;
  rf_f_done_t f_done;
  logic f_abort;
  logic f_wipe;
  rf_region_owner_e [REGIONS-1:0] region_owner;
  logic [REGIONS-1:0] region_wipe_start;
  /* verilator lint_off UNUSEDSIGNAL */
  // rf_seq tracks wipes through its owner table and the done pulses
  logic [REGIONS-1:0] region_wipe_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REGIONS-1:0] region_wipe_done;
  logic [REGIONS-1:0] region_max_key;
  logic [REGIONS-1:0] zeroize_hold;
  logic [REGION_W-1:0] f_region;
  logic region_valid;
  rf_region_req_t region_req;
  logic region_rsp_valid;
  rf_region_rsp_t region_rsp;

  rf_hostq #(
      .CFG(CFG)
  ) u_hostq (
      .clk(clk),
      .rst_n(rst_n_sync),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(core_s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(core_s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(core_s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(core_s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(core_s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .const_wr_valid(const_wr_valid),
      .const_wr_ready(const_wr_ready),
      .const_wr_addr(const_wr_addr),
      .const_wr_data(const_wr_data),
      .const_wr_err(const_wr_err),
      .const_rd_valid(const_rd_valid),
      .const_rd_ready(const_rd_ready),
      .const_rd_addr(const_rd_addr),
      .const_rd_data(const_rd_data),
      .const_rd_err(const_rd_err),
      .const_set(const_set),
      .const_valid(const_valid),
      .const_lock(const_lock),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job(job),
      .abort_valid(abort_valid),
      .abort_queue(abort_queue),
      .abort_index(abort_index),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done(done),
      .ctx_busy(ctx_busy),
      .engine_idle(engine_idle),
      .wipe_done(wipe_done),
      .region_max_key(region_max_key),
      .zeroize_hold(zeroize_hold),
      .restart_limit(restart_limit),
      .keygen_limit(keygen_limit),
      .dma_timeout(dma_timeout),
      .dispatch_enable(dispatch_enable),
      .fault(fault),
      .rd_cmd_valid(rd_cmd_valid[RF_DMA_HOST]),
      .rd_cmd_ready(rd_cmd_ready[RF_DMA_HOST]),
      .rd_cmd(rd_cmd[RF_DMA_HOST]),
      .rd_beat_valid(rd_beat_valid[RF_DMA_HOST]),
      .rd_beat_ready(rd_beat_ready[RF_DMA_HOST]),
      .rd_beat(rd_beat[RF_DMA_HOST]),
      .fetch_addr_issued(rd_addr_issued[RF_DMA_HOST]),
      .wr_cmd_valid(wr_cmd_valid[RF_DMA_HOST]),
      .wr_cmd_ready(wr_cmd_ready[RF_DMA_HOST]),
      .wr_cmd(wr_cmd[RF_DMA_HOST]),
      .wr_beat_valid(wr_beat_valid[RF_DMA_HOST]),
      .wr_beat_ready(wr_beat_ready[RF_DMA_HOST]),
      .wr_beat(wr_beat[RF_DMA_HOST]),
      .wr_resp_valid(wr_resp_valid[RF_DMA_HOST]),
      .wr_resp(wr_resp[RF_DMA_HOST]),
      .cpl_addr_issued(wr_addr_issued[RF_DMA_HOST]),
      .fault_valid(fault_valid),
      .fault_channel(fault_channel),
      .fault_addr(fault_addr),
      .fault_client(fault_client),
      .irq(core_irq)
  );

  rf_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n_sync),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job(job),
      .abort_valid(abort_valid),
      .abort_queue(abort_queue),
      .abort_index(abort_index),
      .fault(fault),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done(done),
      .wipe_done(wipe_done),
      .idle(engine_idle),
      .ctx_busy(ctx_busy),
      .wipe_regions(wipe_regions),
      .f_start(f_start),
      .f_ready(f_ready),
      .f_job(f_job),
      .f_busy(f_busy),
      .f_halted(f_halted),
      .f_done_valid(f_done_valid),
      .f_done(f_done),
      .f_abort(f_abort),
      .f_wipe(f_wipe),
      .region_owner(region_owner),
      .region_wipe_start(region_wipe_start),
      .region_wipe_done(region_wipe_done),
      .f_region(f_region),
      .region_max_key(region_max_key),
      .zeroize_hold(zeroize_hold),
      .logn_v(logn_v),
      .q_v(scalars_v.q),
      .hash_kq_v(scalars_v.hash_kq),
      .v_dma_cmd_valid(rd_cmd_valid[RF_DMA_V]),
      .v_dma_cmd_ready(rd_cmd_ready[RF_DMA_V]),
      .v_dma_cmd(rd_cmd[RF_DMA_V]),
      .v_dma_beat_valid(rd_beat_valid[RF_DMA_V]),
      .v_dma_beat_ready(rd_beat_ready[RF_DMA_V]),
      .v_dma_beat(rd_beat[RF_DMA_V]),
      .v_dma_cancel(rd_cancel[RF_DMA_V]),
      .v_dma_idle(rd_idle[RF_DMA_V]),
      .v_spg_flush(spg_flush[SPG_V]),
      .v_spg_cmd_valid(spg_cmd_valid[SPG_V]),
      .v_spg_cmd_ready(spg_cmd_ready[SPG_V]),
      .v_spg_cmd(spg_cmd[SPG_V]),
      .v_spg_cmd_done(spg_cmd_done[SPG_V]),
      .v_spg_absorb_valid(spg_absorb_valid[SPG_V]),
      .v_spg_absorb_ready(spg_absorb_ready[SPG_V]),
      .v_spg_absorb(spg_absorb[SPG_V]),
      .v_spg_coef_valid(spg_coef_valid[SPG_V]),
      .v_spg_coef_ready(spg_coef_ready[SPG_V]),
      .v_spg_coef(spg_coef[SPG_V]),
      .v_ntt_flush(ntt_flush[NTT_V]),
      .v_ntt_cmd_valid(ntt_cmd_valid[NTT_V]),
      .v_ntt_cmd_ready(ntt_cmd_ready[NTT_V]),
      .v_ntt_cmd(ntt_cmd[NTT_V]),
      .v_ntt_done_valid(ntt_done_valid[NTT_V]),
      .v_ntt_done(ntt_done[NTT_V]),
      .v_ntt_load_valid(ntt_in_valid[NTT_V]),
      .v_ntt_load_ready(ntt_in_ready[NTT_V]),
      .v_ntt_load(ntt_in[NTT_V])
  );

  rf_key_regions #(
      .CFG(CFG)
  ) u_regions (
      .clk(clk),
      .rst_n(rst_n_sync),
      .owner(region_owner),
      .wipe_start(region_wipe_start),
      .wipe_busy(region_wipe_busy),
      .wipe_done(region_wipe_done),
      .f_region(f_region),
      .f_req_valid(region_valid),
      .f_req(region_req),
      .f_rsp_valid(region_rsp_valid),
      .f_rsp(region_rsp)
  );

  rf_fctx #(
      .CFG(CFG)
  ) u_fctx (
      .clk(clk),
      .rst_n(rst_n_sync),
      .job_valid(f_start),
      .job_ready(f_ready),
      .job(f_job),
      .busy(f_busy),
      .halted(f_halted),
      .job_abort(f_abort),
      .done_valid(f_done_valid),
      .done(f_done),
      .restart_limit(restart_limit),
      .keygen_limit(keygen_limit),
      .fault(fault),
      .wipe_request(f_wipe),
      .const_logn(logn_f),
      .scalars(scalars_f),
      .exp_coefs(exp_coefs),
      .cdt(cdt),
      .tw_req_valid(fft_tw_req_valid),
      .tw_index(fft_tw_index),
      .tw_data(fft_tw_data),
      .kg_scalars(kg_scalars_f),
      .kg_cdt(kg_cdt),
      .prime_req_valid(prime_req_valid),
      .prime_req(prime_req),
      .prime_data(prime_data),
      .sched_req_valid(sched_req_valid),
      .sched_req(sched_req),
      .sched_data(sched_data),
      .trng_valid(trng_valid),
      .trng_ready(core_trng_ready),
      .trng_data(trng_data),
      .fault_due(fault_due),
      .rd_cmd_valid(rd_cmd_valid[RF_DMA_F]),
      .rd_cmd_ready(rd_cmd_ready[RF_DMA_F]),
      .rd_cmd(rd_cmd[RF_DMA_F]),
      .rd_beat_valid(rd_beat_valid[RF_DMA_F]),
      .rd_beat_ready(rd_beat_ready[RF_DMA_F]),
      .rd_beat(rd_beat[RF_DMA_F]),
      .wr_cmd_valid(wr_cmd_valid[RF_DMA_F]),
      .wr_cmd_ready(wr_cmd_ready[RF_DMA_F]),
      .wr_cmd(wr_cmd[RF_DMA_F]),
      .wr_beat_valid(wr_beat_valid[RF_DMA_F]),
      .wr_beat_ready(wr_beat_ready[RF_DMA_F]),
      .wr_beat(wr_beat[RF_DMA_F]),
      .wr_resp_valid(wr_resp_valid[RF_DMA_F]),
      .wr_resp(wr_resp[RF_DMA_F]),
      .rd_cancel(rd_cancel[RF_DMA_F]),
      .rd_clean(rd_clean[RF_DMA_F]),
      .wr_cancel(wr_cancel[RF_DMA_F]),
      .rd_idle(rd_idle[RF_DMA_F]),
      .wr_idle(wr_idle[RF_DMA_F]),
      .t_flush(spg_flush[SPG_F]),
      .t_cmd_valid(spg_cmd_valid[SPG_F]),
      .t_cmd_ready(spg_cmd_ready[SPG_F]),
      .t_cmd(spg_cmd[SPG_F]),
      .t_cmd_done(spg_cmd_done[SPG_F]),
      .t_absorb_valid(spg_absorb_valid[SPG_F]),
      .t_absorb_ready(spg_absorb_ready[SPG_F]),
      .t_absorb(spg_absorb[SPG_F]),
      .t_coef_valid(spg_coef_valid[SPG_F]),
      .t_coef_ready(spg_coef_ready[SPG_F]),
      .t_coef(spg_coef[SPG_F]),
      .tape_valid(tape_valid),
      .tape_ready(tape_ready),
      .tape(tape),
      .t_out_valid(spg_out_valid[SPG_F]),
      .t_out_ready(spg_out_ready[SPG_F]),
      .t_out(spg_out[SPG_F]),
      .s_flush(spg_flush[SPG_SEED]),
      .s_cmd_valid(spg_cmd_valid[SPG_SEED]),
      .s_cmd_ready(spg_cmd_ready[SPG_SEED]),
      .s_cmd(spg_cmd[SPG_SEED]),
      .s_cmd_done(spg_cmd_done[SPG_SEED]),
      .s_absorb_valid(spg_absorb_valid[SPG_SEED]),
      .s_absorb_ready(spg_absorb_ready[SPG_SEED]),
      .s_absorb(spg_absorb[SPG_SEED]),
      .s_out_valid(spg_out_valid[SPG_SEED]),
      .s_out_ready(spg_out_ready[SPG_SEED]),
      .s_out(spg_out[SPG_SEED]),
      .s_state_valid(spg_state_valid[SPG_SEED]),
      .s_state_out(spg_state_out[SPG_SEED]),
      .s_state_pos(spg_state_pos[SPG_SEED]),
      .s_state_in(spg_state_in[SPG_SEED]),
      .ntt_flush(ntt_flush[NTT_F]),
      .ntt_cmd_valid(ntt_cmd_valid[NTT_F]),
      .ntt_cmd_ready(ntt_cmd_ready[NTT_F]),
      .ntt_cmd(ntt_cmd[NTT_F]),
      .ntt_done_valid(ntt_done_valid[NTT_F]),
      .ntt_done(ntt_done[NTT_F]),
      .ntt_load_valid(ntt_in_valid[NTT_F]),
      .ntt_load_ready(ntt_in_ready[NTT_F]),
      .ntt_load(ntt_in[NTT_F]),
      .ntt_store_valid(ntt_out_valid[NTT_F]),
      .ntt_store_ready(ntt_out_ready[NTT_F]),
      .ntt_store(ntt_out[NTT_F]),
      .region_valid(region_valid),
      .region_req(region_req),
      .region_rsp_valid(region_rsp_valid),
      .region_rsp(region_rsp)
  );

  // sponge ports that no flow uses: the byte squeeze of sponge 1, the
  // coefficient squeeze of sponge 2 and the saved states of sponges 0 and 1
  assign spg_out_ready[SPG_V] = 1'b1;
  assign spg_coef_ready[SPG_SEED] = 1'b1;
  assign spg_state_in[SPG_F] = '0;
  assign spg_state_in[SPG_V] = '0;

  // the V job loads its operands and never stores
  assign ntt_out_ready[NTT_V] = 1'b1;

  // the descriptor fetch is cancelled by a bus fault, so its read buffer drops what it holds.
  // The completion writer is never cancelled, because rf_dma drops its bursts after a fault.
  assign rd_cancel[RF_DMA_HOST] = fault;
  assign wr_cancel[RF_DMA_HOST] = 1'b0;

  // the F read buffer is cleared while context F has no flow running, which
  // covers its wipe and the time it holds the datapath at zero
  assign rd_clear[RF_DMA_HOST] = 1'b0;
  assign rd_clear[RF_DMA_F] = rd_cancel[RF_DMA_F];
  assign rd_clear[RF_DMA_V] = 1'b0;

  rf_keccak #(
      .CFG(CFG)
  ) u_keccak (
      .clk(clk),
      .rst_n(rst_n_sync),
      .flush(spg_flush),
      .cmd_valid(spg_cmd_valid),
      .cmd_ready(spg_cmd_ready),
      .cmd(spg_cmd),
      .cmd_done(spg_cmd_done),
      .absorb_valid(spg_absorb_valid),
      .absorb_ready(spg_absorb_ready),
      .absorb(spg_absorb),
      .out_valid(spg_out_valid),
      .out_ready(spg_out_ready),
      .out(spg_out),
      .coef_valid(spg_coef_valid),
      .coef_ready(spg_coef_ready),
      .coef(spg_coef),
      .tape_valid(tape_valid),
      .tape_ready(tape_ready),
      .tape(tape),
      .state_out_valid(spg_state_valid),
      .state_out(spg_state_out),
      .state_pos(spg_state_pos),
      .state_in(spg_state_in)
  );

  rf_ntt #(
      .CFG(CFG)
  ) u_ntt (
      .clk(clk),
      .rst_n(rst_n_sync),
      .flush(ntt_flush),
      .cmd_valid(ntt_cmd_valid),
      .cmd_ready(ntt_cmd_ready),
      .cmd(ntt_cmd),
      .done_valid(ntt_done_valid),
      .done(ntt_done),
      .coef_in_valid(ntt_in_valid),
      .coef_in_ready(ntt_in_ready),
      .coef_in(ntt_in),
      .coef_out_valid(ntt_out_valid),
      .coef_out_ready(ntt_out_ready),
      .coef_out(ntt_out),
      .scalars({scalars_v, scalars_f}),
      .tw_req_valid(ntt_tw_req_valid),
      .tw_inverse(ntt_tw_inverse),
      .tw_index(ntt_tw_index),
      .tw_data(ntt_tw_data)
  );

  rf_const #(
      .CFG(CFG)
  ) u_const (
      .clk(clk),
      .rst_n(rst_n_sync),
      .lock(const_lock),
      .wr_valid(const_wr_valid),
      .wr_ready(const_wr_ready),
      .wr_addr(const_wr_addr),
      .wr_data(const_wr_data),
      .wr_err(const_wr_err),
      .rd_valid(const_rd_valid),
      .rd_ready(const_rd_ready),
      .rd_addr(const_rd_addr),
      .rd_data(const_rd_data),
      .rd_err(const_rd_err),
      .set_valid(const_set),
      .const_valid(const_valid),
      .wipe_regions(wipe_regions),
      .tw_req_valid(fft_tw_req_valid),
      .tw_index(fft_tw_index),
      .tw_data(fft_tw_data),
      .ntt_tw_req_valid(ntt_tw_req_valid),
      .ntt_tw_inverse(ntt_tw_inverse),
      .ntt_tw_index(ntt_tw_index),
      .ntt_tw_data(ntt_tw_data),
      .logn_f(logn_f),
      .logn_v(logn_v),
      .scalars_f(scalars_f),
      .scalars_v(scalars_v),
      .exp_coefs(exp_coefs),
      .cdt(cdt),
      .prime_req_valid(prime_req_valid),
      .prime_req(prime_req),
      .prime_data(prime_data),
      .sched_req_valid(sched_req_valid),
      .sched_req(sched_req),
      .sched_data(sched_data),
      .kg_scalars_f(kg_scalars_f),
      .kg_cdt(kg_cdt)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // the lock bits of the master are constant zero and not part of the port list
  logic dma_awlock;
  logic dma_arlock;
  /* verilator lint_on UNUSEDSIGNAL */

  rf_dma #(
      .CFG(CFG)
  ) u_dma (
      .clk(clk),
      .rst_n(rst_n_sync),
      .timeout(dma_timeout),
      .rd_cmd_valid(rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd(rd_cmd),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat_ready(rd_beat_ready),
      .rd_beat(rd_beat),
      .wr_cmd_valid(wr_cmd_valid),
      .wr_cmd_ready(wr_cmd_ready),
      .wr_cmd(wr_cmd),
      .wr_beat_valid(wr_beat_valid),
      .wr_beat_ready(wr_beat_ready),
      .wr_beat(wr_beat),
      .wr_resp_valid(wr_resp_valid),
      .wr_resp(wr_resp),
      .rd_cancel(rd_cancel),
      .rd_clear(rd_clear),
      .rd_clean(rd_clean),
      .wr_cancel(wr_cancel),
      .rd_idle(rd_idle),
      .wr_idle(wr_idle),
      .rd_addr_issued(rd_addr_issued),
      .wr_addr_issued(wr_addr_issued),
      .fault_due(fault_due),
      .fault_valid(fault_valid),
      .fault_channel(fault_channel),
      .fault_addr(fault_addr),
      .fault_client(fault_client),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(dma_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(core_m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(core_m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(core_m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(dma_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(core_m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(core_m_axi_rready)
  );

`ifndef SYNTHESIS
  a_cfg_legal :
  assert property (@(posedge clk) rf_cfg_legal(CFG));
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n_sync |-> !(m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || trng_ready));

  // after a bus fault IDLE rises a fixed time after the record, set by the fault wipe of context F
  localparam int unsigned FAULT_IDLE_DELAY = rf_max_n(CFG) + 20;
  logic [$clog2(FAULT_IDLE_DELAY+1)-1:0] fault_age;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) fault_age <= '0;
    else if (fault && 32'(fault_age) < FAULT_IDLE_DELAY) fault_age <= fault_age + 1'b1;
  end

  a_fault_idle_time :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    fault |-> engine_idle == (32'(fault_age) == FAULT_IDLE_DELAY));
`endif

endmodule
