// =============================================================================
// rp_top.sv : Redpoll-FHE engine top level
// =============================================================================

`include "rp_typedef.svh"

module rp_top
  import rp_pkg::*;
#(
  parameter rp_cfg_t CFG        = RP_CFG_W64_FULL,
  parameter type     axi_req_t  = rp_axi_req_t,
  parameter type     axi_rsp_t  = rp_axi_rsp_t,
  parameter type     axil_req_t  = rp_axil_req_t,
  parameter type     axil_rsp_t  = rp_axil_rsp_t,
  parameter type     link_flit_t = rp_link_flit_t
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  axil_req_t  csr_req_i,
  output axil_rsp_t  csr_rsp_o,
  output axi_req_t   ct_req_o,
  input  axi_rsp_t   ct_rsp_i,
  output axi_req_t   key_req_o,
  input  axi_rsp_t   key_rsp_i,
  output logic       irq_o,
  input  link_flit_t link_rx_i,
  output logic       link_rx_credit_o,
  output link_flit_t link_tx_o,
  input  logic       link_tx_credit_i
);

  `RP_SPAD_TYPEDEFS(CFG)
  `RP_LANE_TYPEDEFS(CFG)

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------

  rp_ring_cfg_t                ring_cfg;
  rp_cmd_status_t              cmd_status;
  rp_set_info_t [CFG.sets-1:0] set_info;
  logic [63:0]                 cycle;
  rp_const_wr_t                const_wr;
  rp_ecc_inject_t              ecc_inject;
  logic                        ecc_inject_done;
  logic                        ecc_corr;
  logic                        ecc_uncorr;
  rp_perf_t                    perf;

  rp_mrd_req_t                 desc_rd_req;
  rp_mrd_rsp_t                 desc_rd_rsp;
  rp_mwr_req_t                 cpl_wr_req;
  rp_mwr_rsp_t                 cpl_wr_rsp;
  rp_mrd_req_t                 tbl_rd_req;
  rp_mrd_rsp_t                 tbl_rd_rsp;

  logic                        ct_uop_valid;
  rp_dma_uop_t                 ct_uop;
  logic                        ct_uop_ready;
  logic                        key_uop_valid;
  rp_stream_uop_t              key_uop;
  logic                        key_uop_ready;
  logic                        prng_uop_valid;
  rp_stream_uop_t              prng_uop;
  logic                        prng_uop_ready;
  logic                        auto_uop_valid;
  rp_auto_uop_t                auto_uop;
  logic                        auto_uop_ready;
  rp_mrd_req_t                 rec_rd_req;
  rp_mrd_rsp_t                 rec_rd_rsp;
  logic         [RP_CTX-1:0]   ctx_abort;
  rp_credit_t                  credit;
  logic                        lane_uop_valid;
  rp_lane_uop_t                lane_uop;
  logic                        lane_uop_ready;
  logic                        walk_uop_valid;
  rp_lane_uop_t                walk_uop;
  logic                        walk_uop_ready;
  logic                        csr_uop_valid;
  rp_csr_uop_t                 csr_uop;
  logic                        csr_uop_ready;
  logic                        bconv_uop_valid;
  rp_bconv_uop_t               bconv_uop;
  logic                        bconv_uop_ready;

  logic                        ntt_uop_valid;
  rp_lane_uop_t                ntt_uop;
  logic                        ntt_uop_ready;
  logic                        ew_uop_valid;
  rp_lane_uop_t                ew_uop;
  logic                        ew_uop_ready;
  logic                        ntt_busy;
  logic                        ntt_bfly;
  logic                        ew_busy;
  rp_done_t                    ntt_done;
  rp_done_t                    ew_done;
  rp_err_t                     ntt_err;
  rp_err_t                     ew_err;

  rp_done_t [RP_UNITS-1:0]     unit_done;
  rp_err_t  [RP_UNITS-1:0]     unit_err;

  lane_req_t                   ntt_lane_req;
  lane_req_t                   ew_lane_req;
  lane_req_t                   lane_req;
  lane_rsp_t                   lane_rsp;

  spad_req_t [RP_SPAD_PORTS-1:0] spad_req;
  spad_rsp_t [RP_SPAD_PORTS-1:0] spad_rsp;

  logic                        lookup_valid;
  logic [RP_SET_W-1:0]         lookup_set;
  logic [RP_TBL_IDX_W-1:0]     lookup_index;
  logic [63:0]                 lookup_data;

  logic                                pass_valid;
  rp_bconv_pkg::rp_bconv_pass_t        pass;
  logic                                pass_ready;
  rp_bconv_pkg::rp_bconv_const_req_t   src_const_req;
  rp_bconv_pkg::rp_bconv_src_const_t   src_const;
  rp_bconv_pkg::rp_bconv_const_req_t   dst_const_req;
  rp_bconv_pkg::rp_bconv_dst_const_t   dst_const;
  rp_bconv_pkg::rp_bconv_const_req_t   mac_const_req;
  logic [63:0]                         mac_const;
  rp_done_t                            bconv_done;
  rp_err_t                             bconv_err;
  logic                                bconv_busy;
  logic                                prng_busy;

  logic                        dma_ct_busy;
  logic                        dma_key_busy;
  logic                        dma_idle;

  logic                        auto_busy;

  rp_link_cfg_t                link_cfg;
  rp_link_status_t             link_status;
  logic [RP_PSEQ_W-1:0]        seq_next;
  rp_link_open_t               link_open;
  logic                        link_open_ready;
  logic                        link_uop_valid;
  rp_link_uop_t                link_uop;
  logic                        link_uop_ready;
  logic                        link_busy;

  // ---------------------------------------------------------------------------
  // Registers and parameter sets
  // ---------------------------------------------------------------------------

  rp_csr #(
    .CFG       (CFG),
    .axil_req_t(axil_req_t),
    .axil_rsp_t(axil_rsp_t)
  ) u_csr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .csr_req_i        (csr_req_i),
    .csr_rsp_o        (csr_rsp_o),
    .irq_o            (irq_o),
    .ring_o           (ring_cfg),
    .cmd_status_i     (cmd_status),
    .set_info_o       (set_info),
    .uop_valid_i      (csr_uop_valid),
    .uop_i            (csr_uop),
    .uop_ready_o      (csr_uop_ready),
    .done_o           (unit_done[UNIT_CSR]),
    .err_o            (unit_err[UNIT_CSR]),
    .tbl_rd_req_o     (tbl_rd_req),
    .tbl_rd_rsp_i     (tbl_rd_rsp),
    .const_wr_o       (const_wr),
    .ecc_inject_o     (ecc_inject),
    .ecc_inject_done_i(ecc_inject_done),
    .perf_i           (perf),
    .cycle_o          (cycle),
    .link_cfg_o       (link_cfg),
    .link_status_i    (link_status),
    .seq_next_i       (seq_next)
  );

  // ---------------------------------------------------------------------------
  // Command unit
  // ---------------------------------------------------------------------------

  rp_cmd #(
    .CFG(CFG)
  ) u_cmd (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ring_i          (ring_cfg),
    .status_o        (cmd_status),
    .set_info_i      (set_info),
    .cycle_i         (cycle),
    .desc_rd_req_o   (desc_rd_req),
    .desc_rd_rsp_i   (desc_rd_rsp),
    .cpl_wr_req_o    (cpl_wr_req),
    .cpl_wr_rsp_i    (cpl_wr_rsp),
    .ct_uop_valid_o  (ct_uop_valid),
    .ct_uop_o        (ct_uop),
    .ct_uop_ready_i  (ct_uop_ready),
    .key_uop_valid_o (key_uop_valid),
    .key_uop_o       (key_uop),
    .key_uop_ready_i (key_uop_ready),
    .prng_uop_valid_o(prng_uop_valid),
    .prng_uop_o      (prng_uop),
    .prng_uop_ready_i(prng_uop_ready),
    .auto_uop_valid_o(auto_uop_valid),
    .auto_uop_o      (auto_uop),
    .auto_uop_ready_i(auto_uop_ready),
    .rec_rd_req_o    (rec_rd_req),
    .rec_rd_rsp_i    (rec_rd_rsp),
    .ctx_abort_o     (ctx_abort),
    .lane_uop_valid_o(lane_uop_valid),
    .lane_uop_o      (lane_uop),
    .lane_uop_ready_i(lane_uop_ready),
    .walk_uop_valid_o(walk_uop_valid),
    .walk_uop_o      (walk_uop),
    .walk_uop_ready_i(walk_uop_ready),
    .csr_uop_valid_o (csr_uop_valid),
    .csr_uop_o       (csr_uop),
    .csr_uop_ready_i (csr_uop_ready),
    .bconv_uop_valid_o(bconv_uop_valid),
    .bconv_uop_o     (bconv_uop),
    .bconv_uop_ready_i(bconv_uop_ready),
    .done_i          (unit_done),
    .err_i           (unit_err),
    .dma_idle_i      (dma_idle),
    .link_cfg_i      (link_cfg),
    .seq_next_o      (seq_next),
    .link_open_o     (link_open),
    .link_open_ready_i(link_open_ready),
    .link_uop_valid_o(link_uop_valid),
    .link_uop_o      (link_uop),
    .link_uop_ready_i(link_uop_ready)
  );

  // no unit behind the wait of a micro-operation without a wait
  assign unit_done[UNIT_NONE]  = '0;
  assign unit_err[UNIT_NONE]   = '0;

  // ---------------------------------------------------------------------------
  // DMA
  // ---------------------------------------------------------------------------

  rp_dma #(
    .CFG       (CFG),
    .axi_req_t (axi_req_t),
    .axi_rsp_t (axi_rsp_t),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t)
  ) u_dma (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ct_req_o       (ct_req_o),
    .ct_rsp_i       (ct_rsp_i),
    .key_req_o      (key_req_o),
    .key_rsp_i      (key_rsp_i),
    .ct_uop_valid_i (ct_uop_valid),
    .ct_uop_i       (ct_uop),
    .ct_uop_ready_o (ct_uop_ready),
    .ct_done_o      (unit_done[UNIT_DMA_CT]),
    .ct_err_o       (unit_err[UNIT_DMA_CT]),
    .key_uop_valid_i(key_uop_valid),
    .key_uop_i      (key_uop),
    .key_uop_ready_o(key_uop_ready),
    .key_done_o     (unit_done[UNIT_DMA_KEY]),
    .key_err_o      (unit_err[UNIT_DMA_KEY]),
    .credit_i       (credit),
    .abort_i        (ctx_abort),
    .ct_spad_req_o  (spad_req[SPAD_DMA_CT]),
    .ct_spad_rsp_i  (spad_rsp[SPAD_DMA_CT]),
    .key_spad_req_o (spad_req[SPAD_DMA_KEY]),
    .key_spad_rsp_i (spad_rsp[SPAD_DMA_KEY]),
    .desc_rd_req_i  (desc_rd_req),
    .desc_rd_rsp_o  (desc_rd_rsp),
    .cpl_wr_req_i   (cpl_wr_req),
    .cpl_wr_rsp_o   (cpl_wr_rsp),
    .tbl_rd_req_i   (tbl_rd_req),
    .tbl_rd_rsp_o   (tbl_rd_rsp),
    .rec_rd_req_i   (rec_rd_req),
    .rec_rd_rsp_o   (rec_rd_rsp),
    .ct_busy_o      (dma_ct_busy),
    .key_busy_o     (dma_key_busy),
    .idle_o         (dma_idle)
  );

  // ---------------------------------------------------------------------------
  // Scratchpad
  // ---------------------------------------------------------------------------

  rp_spad #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t)
  ) u_spad (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (spad_req),
    .rsp_o        (spad_rsp),
    .inject_i     (ecc_inject),
    .inject_done_o(ecc_inject_done),
    .ecc_corr_o   (ecc_corr),
    .ecc_uncorr_o (ecc_uncorr)
  );

  // ---------------------------------------------------------------------------
  // Lane queue, transforms, element-wise sequencer and lanes
  // ---------------------------------------------------------------------------

  rp_lane_ctrl #(
    .CFG       (CFG),
    .lane_req_t(lane_req_t)
  ) u_lane_ctrl (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .uop_valid_i    (lane_uop_valid),
    .uop_i          (lane_uop),
    .uop_ready_o    (lane_uop_ready),
    .walk_uop_valid_i(walk_uop_valid),
    .walk_uop_i      (walk_uop),
    .walk_uop_ready_o(walk_uop_ready),
    .ntt_uop_valid_o(ntt_uop_valid),
    .ntt_uop_o      (ntt_uop),
    .ntt_uop_ready_i(ntt_uop_ready),
    .ntt_busy_i     (ntt_busy),
    .ew_uop_valid_o (ew_uop_valid),
    .ew_uop_o       (ew_uop),
    .ew_uop_ready_i (ew_uop_ready),
    .ew_busy_i      (ew_busy),
    .ntt_lane_req_i (ntt_lane_req),
    .ew_lane_req_i  (ew_lane_req),
    .lane_req_o     (lane_req),
    .lookup_valid_o (lookup_valid),
    .lookup_set_o   (lookup_set),
    .lookup_index_o (lookup_index),
    .lookup_data_i  (lookup_data),
    .ntt_done_i     (ntt_done),
    .ew_done_i      (ew_done),
    .done_o         (unit_done[UNIT_LANE]),
    .ntt_err_i      (ntt_err),
    .ew_err_i       (ew_err),
    .err_o          (unit_err[UNIT_LANE])
  );

  rp_ntt #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t),
    .lane_req_t(lane_req_t),
    .lane_rsp_t(lane_rsp_t)
  ) u_ntt (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .const_wr_i (const_wr),
    .uop_valid_i(ntt_uop_valid),
    .uop_i      (ntt_uop),
    .uop_ready_o(ntt_uop_ready),
    .done_o     (ntt_done),
    .err_o      (ntt_err),
    .spad_req_o (spad_req[SPAD_NTT]),
    .spad_rsp_i (spad_rsp[SPAD_NTT]),
    .lane_req_o (ntt_lane_req),
    .lane_rsp_i (lane_rsp),
    .busy_o     (ntt_busy),
    .bfly_o     (ntt_bfly)
  );

  rp_ew #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t),
    .lane_req_t(lane_req_t),
    .lane_rsp_t(lane_rsp_t)
  ) u_ew (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .uop_valid_i(ew_uop_valid),
    .uop_i      (ew_uop),
    .uop_ready_o(ew_uop_ready),
    .done_o     (ew_done),
    .err_o      (ew_err),
    .spad_req_o (spad_req[SPAD_EW]),
    .spad_rsp_i (spad_rsp[SPAD_EW]),
    .lane_req_o (ew_lane_req),
    .lane_rsp_i (lane_rsp),
    .busy_o     (ew_busy)
  );

  rp_lane #(
    .CFG       (CFG),
    .lane_req_t(lane_req_t),
    .lane_rsp_t(lane_rsp_t)
  ) u_lane (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .const_wr_i(const_wr),
    .req_i     (lane_req),
    .rsp_o     (lane_rsp)
  );

  // ---------------------------------------------------------------------------
  // Basis conversion
  // ---------------------------------------------------------------------------

  rp_scale #(
    .CFG(CFG)
  ) u_scale (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .const_wr_i     (const_wr),
    .uop_valid_i    (bconv_uop_valid),
    .uop_i          (bconv_uop),
    .uop_ready_o    (bconv_uop_ready),
    .done_o         (unit_done[UNIT_BCONV]),
    .err_o          (unit_err[UNIT_BCONV]),
    .credit_o       (credit),
    .pass_valid_o   (pass_valid),
    .pass_o         (pass),
    .pass_ready_i   (pass_ready),
    .src_const_req_i(src_const_req),
    .src_const_o    (src_const),
    .dst_const_req_i(dst_const_req),
    .dst_const_o    (dst_const),
    .mac_const_req_i(mac_const_req),
    .mac_const_o    (mac_const),
    .bconv_done_i   (bconv_done),
    .bconv_err_i    (bconv_err),
    .lookup_valid_i (lookup_valid),
    .lookup_set_i   (lookup_set),
    .lookup_index_i (lookup_index),
    .lookup_data_o  (lookup_data)
  );

  rp_bconv #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t)
  ) u_bconv (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pass_valid_i   (pass_valid),
    .pass_i         (pass),
    .pass_ready_o   (pass_ready),
    .src_const_req_o(src_const_req),
    .src_const_i    (src_const),
    .dst_const_req_o(dst_const_req),
    .dst_const_i    (dst_const),
    .mac_const_req_o(mac_const_req),
    .mac_const_i    (mac_const),
    .spad_req_o     (spad_req[SPAD_BCONV]),
    .spad_rsp_i     (spad_rsp[SPAD_BCONV]),
    .done_o         (bconv_done),
    .err_o          (bconv_err),
    .busy_o         (bconv_busy)
  );

  // ---------------------------------------------------------------------------
  // Automorphism
  // ---------------------------------------------------------------------------

  rp_auto #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t)
  ) u_auto (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .uop_valid_i(auto_uop_valid),
    .uop_i      (auto_uop),
    .uop_ready_o(auto_uop_ready),
    .done_o     (unit_done[UNIT_AUTO]),
    .err_o      (unit_err[UNIT_AUTO]),
    .spad_req_o (spad_req[SPAD_AUTO]),
    .spad_rsp_i (spad_rsp[SPAD_AUTO]),
    .busy_o     (auto_busy)
  );

  // ---------------------------------------------------------------------------
  // Key generator
  // ---------------------------------------------------------------------------

  rp_prng #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t)
  ) u_prng (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .const_wr_i (const_wr),
    .uop_valid_i(prng_uop_valid),
    .uop_i      (prng_uop),
    .uop_ready_o(prng_uop_ready),
    .credit_i   (credit),
    .abort_i    (ctx_abort),
    .done_o     (unit_done[UNIT_PRNG]),
    .err_o      (unit_err[UNIT_PRNG]),
    .spad_req_o (spad_req[SPAD_PRNG]),
    .spad_rsp_i (spad_rsp[SPAD_PRNG]),
    .busy_o     (prng_busy)
  );

  // ---------------------------------------------------------------------------
  // Tile link
  // ---------------------------------------------------------------------------

  rp_link #(
    .CFG        (CFG),
    .link_flit_t(link_flit_t),
    .spad_req_t (spad_req_t),
    .spad_rsp_t (spad_rsp_t)
  ) u_link (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cfg_i       (link_cfg),
    .status_o    (link_status),
    .rx_i        (link_rx_i),
    .rx_credit_o (link_rx_credit_o),
    .tx_o        (link_tx_o),
    .tx_credit_i (link_tx_credit_i),
    .open_i      (link_open),
    .open_ready_o(link_open_ready),
    .abort_i     (ctx_abort),
    .uop_valid_i (link_uop_valid),
    .uop_i       (link_uop),
    .uop_ready_o (link_uop_ready),
    .tx_done_o   (unit_done[UNIT_LINK_TX]),
    .tx_err_o    (unit_err[UNIT_LINK_TX]),
    .rx_done_o   (unit_done[UNIT_LINK_RX]),
    .rx_err_o    (unit_err[UNIT_LINK_RX]),
    .spad_req_o  (spad_req[SPAD_LINK]),
    .spad_rsp_i  (spad_rsp[SPAD_LINK]),
    .busy_o      (link_busy)
  );

  // ---------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------

  always_comb begin
    perf              = '0;
    perf.lane_busy    = lane_req.valid;
    perf.lane_bfly    = ntt_bfly;
    perf.ntt_busy     = ntt_busy;
    perf.ew_busy      = ew_busy;
    perf.dma_ct_busy  = dma_ct_busy;
    perf.dma_key_busy = dma_key_busy;
    perf.bconv_busy   = bconv_busy;
    perf.prng_busy    = prng_busy;
    perf.auto_busy    = auto_busy;
    perf.link_busy    = link_busy;
    perf.ecc_corr     = ecc_corr;
    perf.ecc_uncorr   = ecc_uncorr;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  lane_clients_exclusive : assert property (
    @(posedge clk_i) disable iff (!rst_ni) !(ntt_lane_req.valid && ew_lane_req.valid)
  );
  for (genvar unit = 0; unit < RP_UNITS; unit++) begin : g_unit_check
    done_known : assert property (
      @(posedge clk_i) disable iff (!rst_ni) !$isunknown(unit_done[unit].valid)
    );
    err_known : assert property (
      @(posedge clk_i) disable iff (!rst_ni) !$isunknown(unit_err[unit].valid)
    );
  end
`endif

endmodule
