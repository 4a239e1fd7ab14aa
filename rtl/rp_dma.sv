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
      .CLIENT_ID (rp_dma_pkg::DMA_ID_CMD),
      .LOAD_SLOTS(rp_dma_pkg::DMA_LOAD_SLOTS)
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
      .STORES             (1'b0),
      .LOAD_SLOTS         (rp_dma_pkg::DMA_LOAD_SLOTS),
      .READS              (rp_dma_pkg::DMA_KEY_READS),
      .CLIENT_RESERVE     (rp_dma_pkg::DMA_KEY_TABLE_READS),
      .READER_RESERVE     (rp_dma_pkg::DMA_KEY_RECORD_READS),
      .READER_BUSY_RESERVE(rp_dma_pkg::DMA_KEY_RECORD_BUSY_READS)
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

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned COUNT_W = 12;

  logic [COUNT_W-1:0] ct_uops_q;
  logic [COUNT_W-1:0] key_loads_q;
  logic [COUNT_W-1:0] desc_beats_q;
  logic [COUNT_W-1:0] tbl_beats_q;
  logic [COUNT_W-1:0] rec_beats_q;
  logic [COUNT_W-1:0] cpl_writes_q;
  logic               ct_take;
  logic               load_take;
  logic               desc_take;
  logic               tbl_take;
  logic               rec_take;
  logic               cpl_take;

  assign ct_take   = ct_uop_valid_i && ct_uop_ready_o;
  assign load_take = load_valid && load_ready;
  assign desc_take = desc_rd_req_i.valid && desc_rd_rsp_o.ready;
  assign tbl_take  = tbl_rd_req_i.valid && tbl_rd_rsp_o.ready;
  assign rec_take  = rec_rd_req_i.valid && rec_rd_rsp_o.ready;
  assign cpl_take  = cpl_wr_req_i.valid && cpl_wr_rsp_o.ready;

  // requests in flight per port and per client
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ct_uops_q    <= '0;
      key_loads_q  <= '0;
      desc_beats_q <= '0;
      tbl_beats_q  <= '0;
      rec_beats_q  <= '0;
      cpl_writes_q <= '0;
    end else begin
      ct_uops_q    <= ct_uops_q + COUNT_W'(ct_take) - COUNT_W'(ct_done_o.valid);
      key_loads_q  <= key_loads_q + COUNT_W'(load_take) - COUNT_W'(key_done_o.valid);
      desc_beats_q <= desc_beats_q + (desc_take ? COUNT_W'(desc_rd_req_i.beats) : '0)
                    - COUNT_W'(desc_rd_rsp_o.data_valid);
      tbl_beats_q  <= tbl_beats_q + (tbl_take ? COUNT_W'(tbl_rd_req_i.beats) : '0)
                    - COUNT_W'(tbl_rd_rsp_o.data_valid);
      rec_beats_q  <= rec_beats_q + (rec_take ? COUNT_W'(rec_rd_req_i.beats) : '0)
                    - COUNT_W'(rec_rd_rsp_o.data_valid);
      cpl_writes_q <= cpl_writes_q + COUNT_W'(cpl_take) - COUNT_W'(cpl_wr_rsp_o.done);
    end
  end

  // port routing
  ct_done_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ct_done_o.valid |-> ct_uops_q != '0);
  key_done_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_done_o.valid |-> key_loads_q != '0);
  ct_rows_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ct_req_o.ar_valid && ct_req_o.ar.id == rp_dma_pkg::DMA_ID_ROW)
        || (ct_req_o.aw_valid && ct_req_o.aw.id == rp_dma_pkg::DMA_ID_ROW) |-> ct_uops_q != '0);
  key_rows_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_req_o.ar_valid && key_req_o.ar.id == rp_dma_pkg::DMA_ID_ROW |-> key_loads_q != '0);
  ct_ids :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ct_req_o.ar_valid |-> ct_req_o.ar.id inside {rp_dma_pkg::DMA_ID_ROW, rp_dma_pkg::DMA_ID_CMD});
  key_ids :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_req_o.ar_valid |-> key_req_o.ar.id inside {rp_dma_pkg::DMA_ID_ROW, rp_dma_pkg::DMA_ID_TBL,
                                                   rp_dma_pkg::DMA_ID_REC});
  key_reads_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !key_req_o.aw_valid && !key_req_o.w_valid);

  // client responses
  desc_data_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_rd_rsp_o.data_valid |-> desc_beats_q != '0);
  tbl_data_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_rd_rsp_o.data_valid |-> tbl_beats_q != '0);
  rec_data_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_rd_rsp_o.data_valid |-> rec_beats_q != '0);
  cpl_done_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_wr_rsp_o.done |-> cpl_writes_q != '0);
`endif

endmodule
