// =============================================================================
// tb_csr.sv : rp_csr testbench wrapper with flattened ports
// =============================================================================

module tb_csr #(
    parameter int unsigned CFG_SEL       = 0,
    parameter int unsigned TBL_BUF_BEATS = 64
) (
    input  logic       clk,
    input  logic       rst_n,
    output logic [1:0] cfg_sel,

    // AXI4-Lite
    input  logic [11:0] csr_awaddr,
    input  logic [ 2:0] csr_awprot,
    input  logic        csr_awvalid,
    output logic        csr_awready,
    input  logic [31:0] csr_wdata,
    input  logic [ 3:0] csr_wstrb,
    input  logic        csr_wvalid,
    output logic        csr_wready,
    output logic [ 1:0] csr_bresp,
    output logic        csr_bvalid,
    input  logic        csr_bready,
    input  logic [11:0] csr_araddr,
    input  logic [ 2:0] csr_arprot,
    input  logic        csr_arvalid,
    output logic        csr_arready,
    output logic [31:0] csr_rdata,
    output logic [ 1:0] csr_rresp,
    output logic        csr_rvalid,
    input  logic        csr_rready,
    output logic        irq,

    // ring configuration
    output logic        ring_enable,
    output logic        ring_halt,
    output logic        ring_resume,
    output logic [63:0] ring_cmd_base,
    output logic [ 4:0] ring_cmd_log_size,
    output logic [31:0] ring_cmd_prod,
    output logic [63:0] ring_cpl_base,

    // command status
    input logic [31:0] st_retired,
    input logic        st_retire_pulse,
    input logic        st_retire_error,
    input logic        st_fetch_error,
    input logic [31:0] st_fetch_err_index,
    input logic        st_idle,
    input logic        st_drained,
    input logic [rp_pkg::RP_CTX_COUNT_W-1:0] st_in_flight,

    // parameter sets, 143 bits each: valid, log_n, q_count, p_count, a_count, t, then the seven
    // partition fields of 7 bits
    output logic [8*143-1:0] set_info_flat,

    // basis micro-operation
    input  logic        uop_valid,
    input  logic [rp_pkg::RP_CTX_W-1:0] uop_ctx,
    input  logic        uop_skip,
    input  logic [ 2:0] uop_set,
    input  logic [63:0] uop_addr,
    input  logic [ 1:0] uop_op,
    input  logic [12:0] uop_words,
    input  logic [ 6:0] uop_size,
    input  logic [ 6:0] uop_targets,
    input  logic        uop_slot,
    output logic        uop_ready,
    output logic        done_valid,
    output logic [rp_pkg::RP_CTX_W-1:0] done_ctx,
    output logic        err_valid,
    output logic [rp_pkg::RP_CTX_W-1:0] err_ctx,
    output logic [ 2:0] err_code,

    // table read channel
    output logic         tbl_req_valid,
    output logic [ 63:0] tbl_req_addr,
    output logic [  4:0] tbl_req_beats,
    output logic         tbl_req_data_ready,
    input  logic         tbl_rsp_ready,
    input  logic         tbl_rsp_data_valid,
    input  logic [511:0] tbl_rsp_data,
    input  logic         tbl_rsp_last,
    input  logic         tbl_rsp_err,

    // constant broadcast
    output logic        cw_valid,
    output logic [ 2:0] cw_set,
    output logic [12:0] cw_index,
    output logic        cw_conv_valid,
    output logic [rp_pkg::RP_CTX_W-1:0] cw_ctx,
    output logic        cw_slot,
    output logic [63:0] cw_data,

    // ECC injection and events
    output logic        inj_arm_single,
    output logic        inj_arm_double,
    output logic [ 7:0] inj_bank,
    input  logic        inj_done,
    input  logic        perf_lane_busy,
    input  logic        perf_lane_bfly,
    input  logic        perf_ntt_busy,
    input  logic        perf_ew_busy,
    input  logic        perf_dma_ct_busy,
    input  logic        perf_dma_key_busy,
    input  logic        perf_bconv_busy,
    input  logic        perf_auto_busy,
    input  logic        perf_prng_busy,
    input  logic        perf_link_busy,
    input  logic        perf_ecc_corr,
    input  logic        perf_ecc_uncorr,
    output logic [63:0] cycle,

    // tile link
    output logic [ 5:0] link_tile,
    output logic [ 6:0] link_tiles,
    output logic        link_enable,
    output logic [15:0] link_seq_base,
    output logic        link_halt_at_en,
    output logic [31:0] link_halt_at,
    input  logic        link_up,
    input  logic        link_down,
    input  logic        link_protocol,
    input  logic        link_busy,
    input  logic [15:0] seq_next
);

  import rp_pkg::*;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  localparam rp_cfg_t CFG = (CFG_SEL == 1) ? RP_CFG_W32_FULL
                          : (CFG_SEL == 2) ? RP_CFG_W64_LAYOUT
                          : (CFG_SEL == 3) ? RP_CFG_W32_LAYOUT
                          : RP_CFG_W64_FULL;

  assign cfg_sel = 2'(CFG_SEL);

  // ---------------------------------------------------------------------------
  // Port mapping
  // ---------------------------------------------------------------------------

  rp_axil_req_t                  csr_req;
  rp_axil_rsp_t                  csr_rsp;
  rp_ring_cfg_t                  ring;
  rp_cmd_status_t                cmd_status;
  rp_set_info_t   [CFG.sets-1:0] set_info;
  rp_csr_uop_t                   uop;
  rp_done_t                      done;
  rp_err_t                       err;
  rp_mrd_req_t                   tbl_req;
  rp_mrd_rsp_t                   tbl_rsp;
  rp_const_wr_t                  const_wr;
  rp_ecc_inject_t                inject;
  rp_perf_t                      perf;
  rp_link_cfg_t                  link_cfg;
  rp_link_status_t               link_status;

  localparam int unsigned SET_INFO_BITS = $bits(rp_set_info_t);

  if (SET_INFO_BITS != 143) begin : g_set_info_width
    $error("tb_csr: set_info_flat expects 143 bits per set");
  end

  always_comb begin
    csr_req          = '0;
    csr_req.aw_addr  = csr_awaddr;
    csr_req.aw_prot  = csr_awprot;
    csr_req.aw_valid = csr_awvalid;
    csr_req.w_data   = csr_wdata;
    csr_req.w_strb   = csr_wstrb;
    csr_req.w_valid  = csr_wvalid;
    csr_req.b_ready  = csr_bready;
    csr_req.ar_addr  = csr_araddr;
    csr_req.ar_prot  = csr_arprot;
    csr_req.ar_valid = csr_arvalid;
    csr_req.r_ready  = csr_rready;
  end

  assign csr_awready       = csr_rsp.aw_ready;
  assign csr_wready        = csr_rsp.w_ready;
  assign csr_bresp         = csr_rsp.b_resp;
  assign csr_bvalid        = csr_rsp.b_valid;
  assign csr_arready       = csr_rsp.ar_ready;
  assign csr_rdata         = csr_rsp.r_data;
  assign csr_rresp         = csr_rsp.r_resp;
  assign csr_rvalid        = csr_rsp.r_valid;

  assign ring_enable       = ring.enable;
  assign ring_halt         = ring.halt;
  assign ring_resume       = ring.resume;
  assign ring_cmd_base     = ring.cmd_base;
  assign ring_cmd_log_size = ring.cmd_log_size;
  assign ring_cmd_prod     = ring.cmd_prod;
  assign ring_cpl_base     = ring.cpl_base;

  always_comb begin
    cmd_status                 = '0;
    cmd_status.retired         = st_retired;
    cmd_status.retire_pulse    = st_retire_pulse;
    cmd_status.retire_error    = st_retire_error;
    cmd_status.fetch_error     = st_fetch_error;
    cmd_status.fetch_err_index = st_fetch_err_index;
    cmd_status.idle            = st_idle;
    cmd_status.drained         = st_drained;
    cmd_status.in_flight       = st_in_flight;
  end

  always_comb begin
    set_info_flat = '0;
    for (int set = 0; set < CFG.sets; set++) begin
      set_info_flat[set*SET_INFO_BITS+:SET_INFO_BITS] = set_info[set];
    end
  end

  always_comb begin
    uop               = '0;
    uop.hdr.ctx       = uop_ctx;
    uop.hdr.skip      = uop_skip;
    uop.hdr.wait_unit = UNIT_NONE;
    uop.set           = uop_set;
    uop.addr          = uop_addr;
    uop.op            = rp_csr_op_e'(uop_op);
    uop.words         = uop_words;
    uop.size          = uop_size;
    uop.targets       = uop_targets;
    uop.slot          = uop_slot;
  end

  assign done_valid         = done.valid;
  assign done_ctx           = done.ctx;
  assign err_valid          = err.valid;
  assign err_ctx            = err.ctx;
  assign err_code           = err.code;

  assign tbl_req_valid      = tbl_req.valid;
  assign tbl_req_addr       = tbl_req.addr;
  assign tbl_req_beats      = tbl_req.beats;
  assign tbl_req_data_ready = tbl_req.data_ready;

  always_comb begin
    tbl_rsp            = '0;
    tbl_rsp.ready      = tbl_rsp_ready;
    tbl_rsp.data_valid = tbl_rsp_data_valid;
    tbl_rsp.data       = tbl_rsp_data;
    tbl_rsp.last       = tbl_rsp_last;
    tbl_rsp.err        = tbl_rsp_err;
  end

  assign cw_valid       = const_wr.valid;
  assign cw_set         = const_wr.set;
  assign cw_index       = const_wr.index;
  assign cw_data        = const_wr.data;
  assign cw_conv_valid  = const_wr.conv_valid;
  assign cw_ctx         = const_wr.ctx;
  assign cw_slot        = const_wr.slot;

  assign inj_arm_single = inject.arm_single;
  assign inj_arm_double = inject.arm_double;
  assign inj_bank       = inject.bank;

  always_comb begin
    perf              = '0;
    perf.lane_busy    = perf_lane_busy;
    perf.lane_bfly    = perf_lane_bfly;
    perf.ntt_busy     = perf_ntt_busy;
    perf.ew_busy      = perf_ew_busy;
    perf.dma_ct_busy  = perf_dma_ct_busy;
    perf.dma_key_busy = perf_dma_key_busy;
    perf.bconv_busy   = perf_bconv_busy;
    perf.auto_busy    = perf_auto_busy;
    perf.prng_busy    = perf_prng_busy;
    perf.link_busy    = perf_link_busy;
    perf.ecc_corr     = perf_ecc_corr;
    perf.ecc_uncorr   = perf_ecc_uncorr;
  end

  assign link_tile       = link_cfg.tile;
  assign link_tiles      = link_cfg.tiles;
  assign link_enable     = link_cfg.enable;
  assign link_seq_base   = link_cfg.seq_base;
  assign link_halt_at_en = link_cfg.halt_at_en;
  assign link_halt_at    = link_cfg.halt_at;

  always_comb begin
    link_status          = '0;
    link_status.up       = link_up;
    link_status.down     = link_down;
    link_status.protocol = link_protocol;
    link_status.busy     = link_busy;
  end

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------

  rp_csr #(
      .CFG          (CFG),
      .TBL_BUF_BEATS(TBL_BUF_BEATS)
  ) u_csr (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .csr_req_i        (csr_req),
      .csr_rsp_o        (csr_rsp),
      .irq_o            (irq),
      .ring_o           (ring),
      .cmd_status_i     (cmd_status),
      .set_info_o       (set_info),
      .uop_valid_i      (uop_valid),
      .uop_i            (uop),
      .uop_ready_o      (uop_ready),
      .done_o           (done),
      .err_o            (err),
      .tbl_rd_req_o     (tbl_req),
      .tbl_rd_rsp_i     (tbl_rsp),
      .const_wr_o       (const_wr),
      .ecc_inject_o     (inject),
      .ecc_inject_done_i(inj_done),
      .perf_i           (perf),
      .cycle_o          (cycle),
      .link_cfg_o       (link_cfg),
      .link_status_i    (link_status),
      .seq_next_i       (seq_next)
  );

endmodule
