// =============================================================================
// rp_dma.sv : ct and key DMA ports with client routing
// =============================================================================

module rp_dma #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type axi_req_t = rp_pkg::rp_axi_req_t,
    parameter type axi_rsp_t = rp_pkg::rp_axi_rsp_t,
    parameter type spad_req_t = logic,
    parameter type spad_rsp_t = logic
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    output axi_req_t            ct_req_o,
    input  axi_rsp_t            ct_rsp_i,
    output axi_req_t            key_req_o,
    input  axi_rsp_t            key_rsp_i,
    input  logic                ct_uop_valid_i,
    input  rp_pkg::rp_dma_uop_t ct_uop_i,
    output logic                ct_uop_ready_o,
    output rp_pkg::rp_done_t    ct_done_o,
    output rp_pkg::rp_err_t     ct_err_o,
    input  logic                key_uop_valid_i,
    input  rp_pkg::rp_stream_uop_t key_uop_i,
    output logic                key_uop_ready_o,
    output rp_pkg::rp_done_t    key_done_o,
    output rp_pkg::rp_err_t     key_err_o,
    input  rp_pkg::rp_credit_t  credit_i,
    input  logic [rp_pkg::RP_CTX-1:0] abort_i,
    output spad_req_t           ct_spad_req_o,
    input  spad_rsp_t           ct_spad_rsp_i,
    output spad_req_t           key_spad_req_o,
    input  spad_rsp_t           key_spad_rsp_i,
    input  rp_pkg::rp_mrd_req_t desc_rd_req_i,
    output rp_pkg::rp_mrd_rsp_t desc_rd_rsp_o,
    input  rp_pkg::rp_mwr_req_t cpl_wr_req_i,
    output rp_pkg::rp_mwr_rsp_t cpl_wr_rsp_o,
    input  rp_pkg::rp_mrd_req_t tbl_rd_req_i,
    output rp_pkg::rp_mrd_rsp_t tbl_rd_rsp_o,
    input  rp_pkg::rp_mrd_req_t rec_rd_req_i,
    output rp_pkg::rp_mrd_rsp_t rec_rd_rsp_o,
    output logic                ct_busy_o,
    output logic                key_busy_o,
    output logic                idle_o
);

  // key port read reserves
  localparam int unsigned KEY_TABLE_READS       = 1;
  localparam int unsigned KEY_RECORD_READS      = 1;
  localparam int unsigned KEY_RECORD_BUSY_READS = 24;

  logic ct_idle;
  logic key_idle;

  /* verilator lint_off UNUSEDSIGNAL */
  // the ct port has no second read client
  rp_pkg::rp_mrd_rsp_t ct_reader_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // ct port: limbs, descriptors and completion records
  // ---------------------------------------------------------------------------

  rp_dma_port #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t),
      .CLIENT_ID (rp_dma_pkg::DMA_ID_CMD)
  ) u_ct (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .axi_req_o  (ct_req_o),
      .axi_rsp_i  (ct_rsp_i),
      .uop_valid_i(ct_uop_valid_i),
      .uop_i      (ct_uop_i),
      .uop_ready_o(ct_uop_ready_o),
      .done_o     (ct_done_o),
      .err_o      (ct_err_o),
      .spad_req_o (ct_spad_req_o),
      .spad_rsp_i (ct_spad_rsp_i),
      .abort_i    ('0),
      .rd_req_i   (desc_rd_req_i),
      .rd_rsp_o   (desc_rd_rsp_o),
      .wr_req_i   (cpl_wr_req_i),
      .wr_rsp_o   (cpl_wr_rsp_o),
      .reader_req_i('0),
      .reader_rsp_o(ct_reader_rsp),
      .busy_o     (ct_busy_o),
      .idle_o     (ct_idle)
  );

  // ---------------------------------------------------------------------------
  // key port: key streams, parameter-set tables and key records
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // the key port takes no client writes
  rp_pkg::rp_mwr_rsp_t key_wr_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [rp_pkg::RP_CTX-1:0] abort_q;
  logic [rp_pkg::RP_CTX-1:0] key_kill;
  logic                      load_valid;
  rp_pkg::rp_dma_uop_t       load;
  logic                      load_ready;
  rp_pkg::rp_err_t           key_port_err;
  logic                      stream_busy;
  logic                      key_port_busy;

  // the abort mask comes from the command unit and is registered once here
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= abort_i;
    end
  end

  rp_dma_stream #(
      .CFG(CFG)
  ) u_stream (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .uop_valid_i (key_uop_valid_i),
      .uop_i       (key_uop_i),
      .uop_ready_o (key_uop_ready_o),
      .credit_i    (credit_i),
      .abort_i     (abort_q),
      .load_valid_o(load_valid),
      .load_o      (load),
      .load_ready_i(load_ready),
      .err_i       (key_port_err),
      .err_o       (key_err_o),
      .kill_o      (key_kill),
      .busy_o      (stream_busy)
  );

  rp_dma_port #(
      .CFG                (CFG),
      .axi_req_t          (axi_req_t),
      .axi_rsp_t          (axi_rsp_t),
      .spad_req_t         (spad_req_t),
      .spad_rsp_t         (spad_rsp_t),
      .CLIENT_ID          (rp_dma_pkg::DMA_ID_TBL),
      .READER_ID          (rp_dma_pkg::DMA_ID_REC),
      .CLIENT_RESERVE     (KEY_TABLE_READS),
      .READER_RESERVE     (KEY_RECORD_READS),
      .READER_BUSY_RESERVE(KEY_RECORD_BUSY_READS)
  ) u_key (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .axi_req_o   (key_req_o),
      .axi_rsp_i   (key_rsp_i),
      .uop_valid_i (load_valid),
      .uop_i       (load),
      .uop_ready_o (load_ready),
      .done_o      (key_done_o),
      .err_o       (key_port_err),
      .spad_req_o  (key_spad_req_o),
      .spad_rsp_i  (key_spad_rsp_i),
      .abort_i     (key_kill),
      .rd_req_i    (tbl_rd_req_i),
      .rd_rsp_o    (tbl_rd_rsp_o),
      .wr_req_i    ('0),
      .wr_rsp_o    (key_wr_rsp),
      .reader_req_i(rec_rd_req_i),
      .reader_rsp_o(rec_rd_rsp_o),
      .busy_o      (key_port_busy),
      .idle_o      (key_idle)
  );

  assign key_busy_o = key_port_busy || stream_busy;

  assign idle_o = ct_idle && key_idle && !stream_busy;

endmodule
