// =============================================================================
// rp_csr.sv : registers, interrupts and parameter-set loading
// =============================================================================

module rp_csr #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type axil_req_t = rp_pkg::rp_axil_req_t,
    parameter type axil_rsp_t = rp_pkg::rp_axil_rsp_t,
    parameter int unsigned TBL_BUF_BEATS = 64
) (
    input  logic                                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  axil_req_t                             csr_req_i,
    output axil_rsp_t                             csr_rsp_o,
    output logic                                  irq_o,
    output rp_pkg::rp_ring_cfg_t                  ring_o,
    input  rp_pkg::rp_cmd_status_t                cmd_status_i,
    output rp_pkg::rp_set_info_t   [CFG.sets-1:0] set_info_o,
    input  logic                                  uop_valid_i,
    input  rp_pkg::rp_csr_uop_t                   uop_i,
    output logic                                  uop_ready_o,
    output rp_pkg::rp_done_t                      done_o,
    output rp_pkg::rp_err_t                       err_o,
    output rp_pkg::rp_mrd_req_t                   tbl_rd_req_o,
    input  rp_pkg::rp_mrd_rsp_t                   tbl_rd_rsp_i,
    output rp_pkg::rp_const_wr_t                  const_wr_o,
    output rp_pkg::rp_ecc_inject_t                ecc_inject_o,
    input  logic                                  ecc_inject_done_i,
    input  rp_pkg::rp_perf_t                      perf_i,
    output logic                   [        63:0] cycle_o,
    output rp_pkg::rp_link_cfg_t                  link_cfg_o,
    input  rp_pkg::rp_link_status_t               link_status_i,
    input  logic                   [        15:0] seq_next_i
);

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------

  logic        ecc_corr;
  logic        ecc_uncorr;
  logic        perf_clear;
  logic        counter_rd;
  logic [ 3:0] counter_sel;
  logic        counter_hi;
  logic [31:0] counter_data;

  rp_csr_regs #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .csr_req_i        (csr_req_i),
      .csr_rsp_o        (csr_rsp_o),
      .irq_o            (irq_o),
      .ring_o           (ring_o),
      .cmd_status_i     (cmd_status_i),
      .set_info_i       (set_info_o),
      .ecc_inject_o     (ecc_inject_o),
      .ecc_inject_done_i(ecc_inject_done_i),
      .ecc_corr_i       (ecc_corr),
      .ecc_uncorr_i     (ecc_uncorr),
      .perf_clear_o     (perf_clear),
      .counter_rd_o     (counter_rd),
      .counter_sel_o    (counter_sel),
      .counter_hi_o     (counter_hi),
      .counter_data_i   (counter_data),
      .link_cfg_o       (link_cfg_o),
      .link_status_i    (link_status_i),
      .seq_next_i       (seq_next_i)
  );

  // ---------------------------------------------------------------------------
  // Time and performance counters
  // ---------------------------------------------------------------------------

  rp_csr_perf u_perf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .perf_i      (perf_i),
      .clear_i     (perf_clear),
      .rd_i        (counter_rd),
      .rd_counter_i(counter_sel),
      .rd_hi_i     (counter_hi),
      .rd_data_o   (counter_data),
      .ecc_corr_o  (ecc_corr),
      .ecc_uncorr_o(ecc_uncorr),
      .cycle_o     (cycle_o)
  );

  // ---------------------------------------------------------------------------
  // Parameter-set loading
  // ---------------------------------------------------------------------------

  rp_csr_basis #(
      .CFG      (CFG),
      .BUF_BEATS(TBL_BUF_BEATS)
  ) u_basis (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .uop_valid_i (uop_valid_i),
      .uop_i       (uop_i),
      .uop_ready_o (uop_ready_o),
      .done_o      (done_o),
      .err_o       (err_o),
      .tbl_rd_req_o(tbl_rd_req_o),
      .tbl_rd_rsp_i(tbl_rd_rsp_i),
      .const_wr_o  (const_wr_o),
      .set_info_o  (set_info_o),
      .tile_i      (link_cfg_o.tile),
      .tiles_i     (link_cfg_o.tiles)
  );

endmodule
