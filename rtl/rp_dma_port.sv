// =============================================================================
// rp_dma_port.sv : one AXI4 manager with row and client traffic
// =============================================================================

// FIFO status outputs that nothing here needs are left open
/* verilator lint_off PINCONNECTEMPTY */

module rp_dma_port
  import rp_pkg::*;
  import rp_dma_pkg::*;
#(
    parameter rp_cfg_t                       CFG                 = RP_CFG_W64_FULL,
    parameter type                           axi_req_t           = rp_axi_req_t,
    parameter type                           axi_rsp_t           = rp_axi_rsp_t,
    parameter type                           spad_req_t          = logic,
    parameter type                           spad_rsp_t          = logic,
    parameter logic        [RP_AXI_ID_W-1:0] CLIENT_ID           = DMA_ID_CMD,
    parameter logic        [RP_AXI_ID_W-1:0] READER_ID           = DMA_ID_REC,
    parameter int unsigned                   UOPS                = 16,
    parameter int unsigned                   LOAD_SLOTS          = DMA_SLOTS,
    parameter bit                            STORES              = 1'b1,
    parameter int unsigned                   READS               = RP_AXI_OUTSTAND,
    parameter int unsigned                   LOAD_RESERVE        = 0,
    parameter int unsigned                   CLIENT_RESERVE      = 0,
    parameter int unsigned                   READER_RESERVE      = 0,
    parameter int unsigned                   READER_BUSY_RESERVE = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output axi_req_t    axi_req_o,
    input  axi_rsp_t    axi_rsp_i,
    input  logic        uop_valid_i,
    input  rp_dma_uop_t uop_i,
    output logic        uop_ready_o,
    output rp_done_t    done_o,
    output rp_err_t     err_o,
    output spad_req_t   spad_req_o,
    // read data carries its own tags, so the returned context is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  spad_rsp_t   spad_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [RP_CTX-1:0] abort_i,
    input  rp_mrd_req_t rd_req_i,
    output rp_mrd_rsp_t rd_rsp_o,
    input  rp_mwr_req_t wr_req_i,
    output rp_mwr_rsp_t wr_rsp_o,
    input  rp_mrd_req_t reader_req_i,
    output rp_mrd_rsp_t reader_rsp_o,
    output logic        busy_o,
    output logic        idle_o
);

  localparam int unsigned BANK_AW = rp_bank_aw(CFG);
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned PEND_W = $clog2(UOPS + 1);

  typedef struct packed {
    dma_kind_e           kind;
    logic [RP_CTX_W-1:0] ctx;
  } order_t;

  // ---------------------------------------------------------------------------
  // Bus inputs
  // ---------------------------------------------------------------------------
  // R and B are registered on entry and always accepted: every read has its
  // buffer space and every write its response slot before it is issued.

  logic                     ready_q;
  logic                     r_valid_q;
  logic [  RP_AXI_ID_W-1:0] r_id_q;
  logic                     r_err_q;
  logic                     r_last_q;
  logic [RP_AXI_DATA_W-1:0] r_data_q;
  logic                     b_valid_q;
  logic [  RP_AXI_ID_W-1:0] b_id_q;
  logic                     b_err_q;
  logic                     r_row;
  logic                     r_client;
  logic                     r_reader;
  logic                     b_row;
  logic                     b_client;
  logic                     r_take;
  logic                     b_take;

  assign r_take = axi_rsp_i.r_valid && ready_q;
  assign b_take = axi_rsp_i.b_valid && ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_err_q   <= 1'b0;
      r_last_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_err_q   <= 1'b0;
    end else begin
      ready_q   <= 1'b1;
      r_valid_q <= r_take;
      b_valid_q <= b_take;
      if (r_take) begin
        r_id_q   <= axi_rsp_i.r.id;
        r_err_q  <= axi_rsp_i.r.resp[1];
        r_last_q <= axi_rsp_i.r.last;
      end
      if (b_take) begin
        b_id_q  <= axi_rsp_i.b.id;
        b_err_q <= axi_rsp_i.b.resp[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      r_data_q <= axi_rsp_i.r.data;
    end
  end

  assign r_row    = r_valid_q && (r_id_q == DMA_ID_ROW);
  assign r_client = r_valid_q && (r_id_q == CLIENT_ID);
  assign r_reader = r_valid_q && (r_id_q == READER_ID);
  assign b_row    = b_valid_q && (b_id_q == DMA_ID_ROW);
  assign b_client = b_valid_q && (b_id_q == CLIENT_ID);

  // ---------------------------------------------------------------------------
  // Micro-operation intake and in-order retirement
  // ---------------------------------------------------------------------------
  // Done events leave in the order the micro-operations came in, loads,
  // stores and skipped ones alike, so an event count per context always
  // covers a prefix of what was issued. An error goes out the cycle before
  // its done.

  dma_limb_t                 limb;
  dma_kind_e                 kind;
  logic                      accept;
  logic                      order_ready;
  logic                      order_valid;
  order_t                    order_in;
  order_t                    order;
  logic                      retire;
  logic         [PEND_W-1:0] ld_pend_q;
  logic         [PEND_W-1:0] st_pend_q;
  logic                      ld_ready;
  logic                      st_ready;
  logic                      ld_cpl_valid;
  logic                      ld_cpl_room;
  logic                      ld_cpl_err;
  logic                      ld_done_valid;
  logic                      ld_done_err;
  logic                      st_cpl_valid;
  logic                      st_cpl_room;
  rp_err_code_e              st_cpl_code;
  logic                      st_done_valid;
  rp_err_code_e              st_done_code;
  logic                      head_ready;
  rp_err_code_e              head_code;
  logic                      err_sent_q;
  rp_done_t                  done_q;
  rp_err_t                   err_q;

  assign limb.ctx   = uop_i.hdr.ctx;
  assign limb.addr  = uop_i.addr;
  assign limb.row   = uop_i.row;
  assign limb.log_n = uop_i.log_n;
  assign kind       = uop_i.hdr.skip ? KIND_SKIP : uop_i.write ? KIND_STORE : KIND_LOAD;

  always_comb begin
    uop_ready_o = 1'b0;
    if (order_ready) begin
      unique case (kind)
        KIND_LOAD:  uop_ready_o = ld_ready && (32'(ld_pend_q) < UOPS);
        KIND_STORE: uop_ready_o = st_ready && (32'(st_pend_q) < UOPS);
        default:    uop_ready_o = 1'b1;
      endcase
    end
  end

  assign accept        = uop_valid_i && uop_ready_o;
  assign order_in.kind = kind;
  assign order_in.ctx  = uop_i.hdr.ctx;

  rp_fifo #(
      .DEPTH (2 * UOPS),
      .data_t(order_t)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (accept),
      .in_ready_o (order_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(retire),
      .out_data_o (order),
      .count_o    ()
  );

  rp_fifo #(
      .DEPTH (UOPS),
      .data_t(logic)
  ) u_ld_cpl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ld_cpl_valid),
      .in_ready_o (ld_cpl_room),
      .in_data_i  (ld_cpl_err),
      .out_valid_o(ld_done_valid),
      .out_ready_i(retire && (order.kind == KIND_LOAD)),
      .out_data_o (ld_done_err),
      .count_o    ()
  );

  rp_fifo #(
      .DEPTH (UOPS),
      .data_t(rp_err_code_e)
  ) u_st_cpl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (st_cpl_valid),
      .in_ready_o (st_cpl_room),
      .in_data_i  (st_cpl_code),
      .out_valid_o(st_done_valid),
      .out_ready_i(retire && (order.kind == KIND_STORE)),
      .out_data_o (st_done_code),
      .count_o    ()
  );

  always_comb begin
    unique case (order.kind)
      KIND_LOAD: begin
        head_ready = ld_done_valid;
        head_code  = ld_done_err ? ERR_MEM : ERR_NONE;
      end
      KIND_STORE: begin
        head_ready = st_done_valid;
        head_code  = st_done_code;
      end
      default: begin
        head_ready = 1'b1;
        head_code  = ERR_NONE;
      end
    endcase
  end

  assign retire = order_valid && head_ready && ((head_code == ERR_NONE) || err_sent_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_pend_q  <= '0;
      st_pend_q  <= '0;
      err_sent_q <= 1'b0;
      done_q     <= '0;
      err_q      <= '0;
    end else begin
      if ((accept && kind == KIND_LOAD) != (retire && order.kind == KIND_LOAD)) begin
        ld_pend_q <= (accept && kind == KIND_LOAD) ? ld_pend_q + 1'b1 : ld_pend_q - 1'b1;
      end
      if ((accept && kind == KIND_STORE) != (retire && order.kind == KIND_STORE)) begin
        st_pend_q <= (accept && kind == KIND_STORE) ? st_pend_q + 1'b1 : st_pend_q - 1'b1;
      end
      done_q.valid <= retire;
      done_q.ctx   <= order.ctx;
      err_q.valid  <= 1'b0;
      err_q.ctx    <= order.ctx;
      err_q.code   <= head_code;
      if (order_valid && head_ready && (head_code != ERR_NONE) && !err_sent_q) begin
        err_q.valid <= 1'b1;
        err_sent_q  <= 1'b1;
      end
      if (retire) begin
        err_sent_q <= 1'b0;
      end
    end
  end

  assign done_o = done_q;
  assign err_o  = err_q;

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------

  logic                                       ld_ar_valid;
  logic [    RP_ADDR_W-1:0]                   ld_ar_addr;
  logic [              7:0]                   ld_ar_len;
  logic                                       ld_ar_ready;
  logic                                       ld_spad_valid;
  logic [     RP_CTX_W-1:0]                   ld_spad_ctx;
  logic [      BANK_AW-1:0]                   ld_spad_row;
  logic [        BANKS-1:0][RP_BANK_BITS-1:0] ld_spad_wdata;
  logic                                       ld_spad_gnt;
  logic                                       ld_busy;

  logic                                       st_spad_valid;
  logic [     RP_CTX_W-1:0]                   st_spad_ctx;
  logic [      BANK_AW-1:0]                   st_spad_row;
  logic                                       st_aw_valid;
  logic [    RP_ADDR_W-1:0]                   st_aw_addr;
  logic [              7:0]                   st_aw_len;
  logic                                       st_w_valid;
  logic [RP_AXI_DATA_W-1:0]                   st_w_data;
  logic [RP_AXI_STRB_W-1:0]                   st_w_strb;
  logic                                       st_w_last;
  logic                                       st_busy;

  // store grants, left open on a port without stores
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       st_spad_gnt;
  logic                                       st_aw_ready;
  logic                                       st_w_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                       cl_ar_valid;
  logic [    RP_ADDR_W-1:0]                   cl_ar_addr;
  logic [              7:0]                   cl_ar_len;
  logic                                       cl_ar_ready;
  logic                                       cl_aw_valid;
  logic [    RP_ADDR_W-1:0]                   cl_aw_addr;
  logic                                       cl_aw_ready;
  logic                                       cl_w_valid;
  logic [RP_AXI_DATA_W-1:0]                   cl_w_data;
  logic [RP_AXI_STRB_W-1:0]                   cl_w_strb;
  logic                                       cl_w_ready;
  logic                                       cl_busy;

  logic                                       rd_ar_valid;
  logic [    RP_ADDR_W-1:0]                   rd_ar_addr;
  logic [              7:0]                   rd_ar_len;
  logic                                       rd_ar_ready;
  logic                                       rd_busy;

  rp_dma_load #(
      .CFG  (CFG),
      .UOPS (UOPS),
      .SLOTS(LOAD_SLOTS)
  ) u_load (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .uop_valid_i (accept && (kind == KIND_LOAD)),
      .uop_i       (limb),
      .abort_i     (abort_i),
      .uop_ready_o (ld_ready),
      .ar_valid_o  (ld_ar_valid),
      .ar_addr_o   (ld_ar_addr),
      .ar_len_o    (ld_ar_len),
      .ar_ready_i  (ld_ar_ready),
      .r_valid_i   (r_row),
      .r_data_i    (r_data_q),
      .r_err_i     (r_err_q),
      .spad_valid_o(ld_spad_valid),
      .spad_ctx_o  (ld_spad_ctx),
      .spad_row_o  (ld_spad_row),
      .spad_wdata_o(ld_spad_wdata),
      .spad_gnt_i  (ld_spad_gnt),
      .cpl_valid_o (ld_cpl_valid),
      .cpl_err_o   (ld_cpl_err),
      .busy_o      (ld_busy)
  );

  if (STORES) begin : g_store
    rp_dma_store #(
        .CFG (CFG),
        .UOPS(UOPS)
    ) u_store (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .uop_valid_i  (accept && (kind == KIND_STORE)),
        .uop_i        (limb),
        .uop_ready_o  (st_ready),
        .spad_valid_o (st_spad_valid),
        .spad_ctx_o   (st_spad_ctx),
        .spad_row_o   (st_spad_row),
        .spad_gnt_i   (st_spad_gnt),
        .spad_rvalid_i(spad_rsp_i.rvalid),
        .spad_rdata_i (spad_rsp_i.rdata),
        .spad_err_i   (spad_rsp_i.err_double),
        .aw_valid_o   (st_aw_valid),
        .aw_addr_o    (st_aw_addr),
        .aw_len_o     (st_aw_len),
        .aw_ready_i   (st_aw_ready),
        .w_valid_o    (st_w_valid),
        .w_data_o     (st_w_data),
        .w_strb_o     (st_w_strb),
        .w_last_o     (st_w_last),
        .w_ready_i    (st_w_ready),
        .b_valid_i    (b_row),
        .b_err_i      (b_err_q),
        .cpl_valid_o  (st_cpl_valid),
        .cpl_code_o   (st_cpl_code),
        .busy_o       (st_busy)
    );
  end else begin : g_no_store
    assign st_ready      = 1'b0;
    assign st_spad_valid = 1'b0;
    assign st_spad_ctx   = '0;
    assign st_spad_row   = '0;
    assign st_aw_valid   = 1'b0;
    assign st_aw_addr    = '0;
    assign st_aw_len     = '0;
    assign st_w_valid    = 1'b0;
    assign st_w_data     = '0;
    assign st_w_strb     = '0;
    assign st_w_last     = 1'b0;
    assign st_cpl_valid  = 1'b0;
    assign st_cpl_code   = ERR_NONE;
    assign st_busy       = 1'b0;
  end

  rp_dma_client u_client (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_req_i  (rd_req_i),
      .rd_rsp_o  (rd_rsp_o),
      .wr_req_i  (wr_req_i),
      .wr_rsp_o  (wr_rsp_o),
      .ar_valid_o(cl_ar_valid),
      .ar_addr_o (cl_ar_addr),
      .ar_len_o  (cl_ar_len),
      .ar_ready_i(cl_ar_ready),
      .r_valid_i (r_client),
      .r_data_i  (r_data_q),
      .r_err_i   (r_err_q),
      .r_last_i  (r_last_q),
      .aw_valid_o(cl_aw_valid),
      .aw_addr_o (cl_aw_addr),
      .aw_ready_i(cl_aw_ready),
      .w_valid_o (cl_w_valid),
      .w_data_o  (cl_w_data),
      .w_strb_o  (cl_w_strb),
      .w_ready_i (cl_w_ready),
      .b_valid_i (b_client),
      .b_err_i   (b_err_q),
      .busy_o    (cl_busy)
  );

  // second read client on its own ID; its write side is left unused
  rp_dma_client u_reader (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_req_i  (reader_req_i),
      .rd_rsp_o  (reader_rsp_o),
      .wr_req_i  ('0),
      .wr_rsp_o  (),
      .ar_valid_o(rd_ar_valid),
      .ar_addr_o (rd_ar_addr),
      .ar_len_o  (rd_ar_len),
      .ar_ready_i(rd_ar_ready),
      .r_valid_i (r_reader),
      .r_data_i  (r_data_q),
      .r_err_i   (r_err_q),
      .r_last_i  (r_last_q),
      .aw_valid_o(),
      .aw_addr_o (),
      .aw_ready_i(1'b0),
      .w_valid_o (),
      .w_data_o  (),
      .w_strb_o  (),
      .w_ready_i (1'b0),
      .b_valid_i (1'b0),
      .b_err_i   (1'b0),
      .busy_o    (rd_busy)
  );

  // ---------------------------------------------------------------------------
  // Scratchpad requests
  // ---------------------------------------------------------------------------
  // The presented requester keeps the port until it is granted, then the
  // other one gets the next turn.

  logic spad_store_q;
  logic spad_store;

  assign spad_store  = spad_store_q ? (st_spad_valid || !ld_spad_valid) : !ld_spad_valid;
  assign ld_spad_gnt = spad_rsp_i.gnt && !spad_store;
  assign st_spad_gnt = spad_rsp_i.gnt && spad_store;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spad_store_q <= 1'b0;
    end else if (spad_req_o.valid) begin
      spad_store_q <= spad_rsp_i.gnt ? !spad_store : spad_store;
    end
  end

  always_comb begin
    spad_req_o.valid = ld_spad_valid || st_spad_valid;
    spad_req_o.write = !spad_store;
    spad_req_o.ctx   = spad_store ? st_spad_ctx : ld_spad_ctx;
    for (int bank = 0; bank < BANKS; bank++) begin
      spad_req_o.addr[bank]  = spad_store ? st_spad_row : ld_spad_row;
      spad_req_o.wdata[bank] = spad_store ? '0 : ld_spad_wdata[bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Read addresses
  // ---------------------------------------------------------------------------

  logic                                        ar_valid;
  rp_axi_ax_t                                  ar;
  logic       [DMA_SOURCES-1:0]                ar_want;
  logic       [DMA_SOURCES-1:0][RP_ADDR_W-1:0] ar_addr;
  logic       [DMA_SOURCES-1:0][          7:0] ar_len;
  logic       [DMA_SOURCES-1:0]                ar_grant;
  logic       [  DMA_OUT_W-1:0]                ar_count;

  assign ar_want[DMA_SRC_LOAD]   = ld_ar_valid;
  assign ar_addr[DMA_SRC_LOAD]   = ld_ar_addr;
  assign ar_len[DMA_SRC_LOAD]    = ld_ar_len;
  assign ar_want[DMA_SRC_CLIENT] = cl_ar_valid;
  assign ar_addr[DMA_SRC_CLIENT] = cl_ar_addr;
  assign ar_len[DMA_SRC_CLIENT]  = cl_ar_len;
  assign ar_want[DMA_SRC_READER] = rd_ar_valid;
  assign ar_addr[DMA_SRC_READER] = rd_ar_addr;
  assign ar_len[DMA_SRC_READER]  = rd_ar_len;
  assign ld_ar_ready             = ar_grant[DMA_SRC_LOAD];
  assign cl_ar_ready             = ar_grant[DMA_SRC_CLIENT];
  assign rd_ar_ready             = ar_grant[DMA_SRC_READER];

  rp_dma_read_issue #(
      .CLIENT_ID          (CLIENT_ID),
      .READER_ID          (READER_ID),
      .READS              (READS),
      .LOAD_RESERVE       (LOAD_RESERVE),
      .CLIENT_RESERVE     (CLIENT_RESERVE),
      .READER_RESERVE     (READER_RESERVE),
      .READER_BUSY_RESERVE(READER_BUSY_RESERVE)
  ) u_read_issue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (ar_want),
      .addr_i    (ar_addr),
      .len_i     (ar_len),
      .ready_o   (ar_grant),
      .ar_valid_o(ar_valid),
      .ar_o      (ar),
      .ar_ready_i(axi_rsp_i.ar_ready),
      .r_done_i  (r_take && axi_rsp_i.r.last),
      .r_id_i    (axi_rsp_i.r.id),
      .count_o   (ar_count)
  );

  // ---------------------------------------------------------------------------
  // Write addresses and data
  // ---------------------------------------------------------------------------

  logic       aw_valid;
  rp_axi_ax_t aw;
  logic       w_valid;
  rp_axi_w_t  w;
  logic       write_idle;

  rp_dma_write_issue #(
      .CLIENT_ID(CLIENT_ID)
  ) u_write_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .st_aw_valid_i(st_aw_valid),
      .st_aw_addr_i (st_aw_addr),
      .st_aw_len_i  (st_aw_len),
      .st_aw_ready_o(st_aw_ready),
      .st_w_valid_i (st_w_valid),
      .st_w_data_i  (st_w_data),
      .st_w_strb_i  (st_w_strb),
      .st_w_last_i  (st_w_last),
      .st_w_ready_o (st_w_ready),
      .cl_aw_valid_i(cl_aw_valid),
      .cl_aw_addr_i (cl_aw_addr),
      .cl_aw_ready_o(cl_aw_ready),
      .cl_w_valid_i (cl_w_valid),
      .cl_w_data_i  (cl_w_data),
      .cl_w_strb_i  (cl_w_strb),
      .cl_w_ready_o (cl_w_ready),
      .aw_valid_o   (aw_valid),
      .aw_o         (aw),
      .aw_ready_i   (axi_rsp_i.aw_ready),
      .w_valid_o    (w_valid),
      .w_o          (w),
      .w_ready_i    (axi_rsp_i.w_ready),
      .b_take_i     (b_take),
      .idle_o       (write_idle)
  );

  // ---------------------------------------------------------------------------
  // Bus outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = ready_q;
    axi_req_o.aw       = aw;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w        = w;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = ready_q;
  end

  assign idle_o = !order_valid && !ld_busy && !st_busy && !cl_busy && !rd_busy
               && (ar_count == '0) && write_idle && !r_valid_q && !b_valid_q;
  assign busy_o = !idle_o;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [7:0] uops_open_q;

  // micro-operations accepted and not yet done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uops_open_q <= '0;
    end else begin
      uops_open_q <= uops_open_q + 8'(accept) - 8'(done_o.valid);
    end
  end

  stores_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    uop_valid_i |-> STORES || (kind != KIND_STORE));
  r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_take |-> (ar_count != '0) ##1 (r_row || r_client || r_reader));
  b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_take |=> (b_row || b_client));
  ld_cpl_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ld_cpl_valid |-> ld_cpl_room && ld_pend_q != '0);
  st_cpl_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    st_cpl_valid |-> st_cpl_room && st_pend_q != '0);
  one_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o.valid |-> uops_open_q != '0);
  spad_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_req_o.valid && !spad_rsp_i.gnt |=> spad_req_o.valid && $stable(
      spad_req_o.write
  ) && $stable(
      spad_req_o.addr
  ));
  err_before_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_o.valid |=> done_o.valid && done_o.ctx == $past(
      err_o.ctx
  ));
`endif

endmodule
