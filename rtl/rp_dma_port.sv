// =============================================================================
// rp_dma_port.sv : one AXI4 manager with row and client traffic
// =============================================================================

// FIFO status outputs that nothing here needs are left open
/* verilator lint_off PINCONNECTEMPTY */

module rp_dma_port
  import rp_pkg::*;
  import rp_dma_pkg::*;
#(
    parameter rp_cfg_t                       CFG        = RP_CFG_W64_FULL,
    parameter type                           axi_req_t  = rp_axi_req_t,
    parameter type                           axi_rsp_t  = rp_axi_rsp_t,
    parameter type                           spad_req_t = logic,
    parameter type                           spad_rsp_t = logic,
    parameter logic        [RP_AXI_ID_W-1:0] CLIENT_ID  = DMA_ID_CMD,
    parameter logic        [RP_AXI_ID_W-1:0] READER_ID  = DMA_ID_REC,
    parameter int unsigned                   UOPS       = 16,
    parameter int unsigned                   RESERVE    = 0   // reads kept for the two clients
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
  logic                                       st_spad_gnt;
  logic                                       st_aw_valid;
  logic [    RP_ADDR_W-1:0]                   st_aw_addr;
  logic [              7:0]                   st_aw_len;
  logic                                       st_aw_ready;
  logic                                       st_w_valid;
  logic [RP_AXI_DATA_W-1:0]                   st_w_data;
  logic [RP_AXI_STRB_W-1:0]                   st_w_strb;
  logic                                       st_w_last;
  logic                                       st_w_ready;
  logic                                       st_busy;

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
      .CFG (CFG),
      .UOPS(UOPS)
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
  // A credit comes back with the last beat or the response on the bus, not
  // with its registered copy, because at 500 cycles of latency 32 bursts
  // cover the loop with only a few cycles to spare. The load engine and the
  // two clients take turns, starting after the last one served.

  typedef enum logic [1:0] {
    AR_LOAD   = 2'd0,
    AR_CLIENT = 2'd1,
    AR_READER = 2'd2
  } ar_source_e;

  localparam int unsigned AR_SOURCES = 3;

  logic                         ar_valid_q;
  rp_axi_ax_t                   ar_q;
  logic       [  DMA_OUT_W-1:0] ar_count_q;
  logic                         ar_open;
  logic       [AR_SOURCES-1:0]  ar_want;
  logic       [AR_SOURCES-1:0]  ar_grant;
  ar_source_e                   ar_last_q;
  logic                         ar_load;
  logic                         r_done;

  assign ar_open = (!ar_valid_q || axi_rsp_i.ar_ready) && (32'(ar_count_q) < RP_AXI_OUTSTAND);

  // The load engine leaves RESERVE reads to the clients, so a key record or
  // table read does not wait a memory latency behind a key stream.
  assign ar_want = {rd_ar_valid, cl_ar_valid,
                    ld_ar_valid && (32'(ar_count_q) < RP_AXI_OUTSTAND - RESERVE)};

  // first wanted source in turn after ar_last_q
  always_comb begin
    ar_source_e turn_order[AR_SOURCES];
    unique case (ar_last_q)
      AR_CLIENT: turn_order = '{AR_READER, AR_LOAD, AR_CLIENT};
      AR_READER: turn_order = '{AR_LOAD, AR_CLIENT, AR_READER};
      default:   turn_order = '{AR_CLIENT, AR_READER, AR_LOAD};
    endcase
    ar_grant = '0;
    for (int turn = AR_SOURCES - 1; turn >= 0; turn--) begin
      if (ar_want[turn_order[turn]]) begin
        ar_grant = AR_SOURCES'(ar_open) << turn_order[turn];
      end
    end
  end

  assign ld_ar_ready = ar_grant[AR_LOAD];
  assign cl_ar_ready = ar_grant[AR_CLIENT];
  assign rd_ar_ready = ar_grant[AR_READER];
  assign ar_load = ar_grant != '0;
  assign r_done = r_take && axi_rsp_i.r.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
      ar_count_q <= '0;
      ar_last_q  <= AR_LOAD;
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_q.size  <= AXI_SIZE_BEAT;
        ar_q.burst <= AXI_BURST_INCR;
        ar_q.cache <= AXI_CACHE_DATA;
        ar_q.prot  <= AXI_PROT_DATA;
        if (ar_grant[AR_CLIENT]) begin
          ar_q.id   <= CLIENT_ID;
          ar_q.addr <= cl_ar_addr;
          ar_q.len  <= cl_ar_len;
          ar_last_q <= AR_CLIENT;
        end else if (ar_grant[AR_READER]) begin
          ar_q.id   <= READER_ID;
          ar_q.addr <= rd_ar_addr;
          ar_q.len  <= rd_ar_len;
          ar_last_q <= AR_READER;
        end else begin
          ar_q.id   <= DMA_ID_ROW;
          ar_q.addr <= ld_ar_addr;
          ar_q.len  <= ld_ar_len;
          ar_last_q <= AR_LOAD;
        end
      end else if (axi_rsp_i.ar_ready) begin
        ar_valid_q <= 1'b0;
      end
      if (ar_load != r_done) begin
        ar_count_q <= ar_load ? ar_count_q + 1'b1 : ar_count_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write addresses and data
  // ---------------------------------------------------------------------------
  // W follows the order in which bursts entered the AW register.

  typedef struct packed {
    logic       client;
    logic [7:0] len;
  } wburst_t;

  logic                       aw_valid_q;
  rp_axi_ax_t                 aw_q;
  logic       [DMA_OUT_W-1:0] aw_count_q;
  logic                       aw_open;
  logic                       aw_pick_client;
  logic                       aw_rr_q;
  logic                       aw_load;
  logic                       wq_ready;
  logic                       wq_valid;
  wburst_t                    wq_in;
  wburst_t                    wq;
  logic                       w_valid;
  logic                       w_fire;
  logic                       w_last;

  // A response on the bus frees its credit for a burst loaded in the same cycle.
  assign aw_open        = (!aw_valid_q || axi_rsp_i.aw_ready) && wq_ready
                        && ((32'(aw_count_q) < DMA_WRITES) || b_take);
  assign aw_pick_client = cl_aw_valid && (!st_aw_valid || aw_rr_q);
  assign st_aw_ready = aw_open && !aw_pick_client;
  assign cl_aw_ready = aw_open && aw_pick_client;
  assign aw_load = aw_open && (st_aw_valid || cl_aw_valid);
  assign wq_in.client = aw_pick_client;
  assign wq_in.len = aw_pick_client ? 8'd0 : st_aw_len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
      aw_count_q <= '0;
      aw_rr_q    <= 1'b0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        aw_q.id    <= aw_pick_client ? CLIENT_ID : DMA_ID_ROW;
        aw_q.addr  <= aw_pick_client ? cl_aw_addr : st_aw_addr;
        aw_q.len   <= wq_in.len;
        aw_q.size  <= AXI_SIZE_BEAT;
        aw_q.burst <= AXI_BURST_INCR;
        aw_q.cache <= AXI_CACHE_DATA;
        aw_q.prot  <= AXI_PROT_DATA;
        aw_rr_q    <= !aw_pick_client;
      end else if (axi_rsp_i.aw_ready) begin
        aw_valid_q <= 1'b0;
      end
      if (aw_load != b_take) begin
        aw_count_q <= aw_load ? aw_count_q + 1'b1 : aw_count_q - 1'b1;
      end
    end
  end

  rp_fifo #(
      .DEPTH (DMA_WRITES),
      .data_t(wburst_t)
  ) u_wq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_load),
      .in_ready_o (wq_ready),
      .in_data_i  (wq_in),
      .out_valid_o(wq_valid),
      .out_ready_i(w_fire && w_last),
      .out_data_o (wq),
      .count_o    ()
  );

  assign w_valid    = wq_valid && (wq.client ? cl_w_valid : st_w_valid);
  assign w_last     = wq.client || st_w_last;
  assign w_fire     = w_valid && axi_rsp_i.w_ready;
  assign st_w_ready = wq_valid && !wq.client && axi_rsp_i.w_ready;
  assign cl_w_ready = wq_valid && wq.client && axi_rsp_i.w_ready;

  // ---------------------------------------------------------------------------
  // Bus outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar_q;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.r_ready  = ready_q;
    axi_req_o.aw       = aw_q;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w.data   = wq.client ? cl_w_data : st_w_data;
    axi_req_o.w.strb   = wq.client ? cl_w_strb : st_w_strb;
    axi_req_o.w.last   = w_last;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = ready_q;
  end

  assign idle_o = !order_valid && !ld_busy && !st_busy && !cl_busy && !rd_busy
               && (ar_count_q == '0) && (aw_count_q == '0)
               && !r_valid_q && !b_valid_q && !wq_valid;
  assign busy_o = !idle_o;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [7:0] w_beat_q;
  logic [7:0] uops_open_q;

  // micro-operations accepted and not yet done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uops_open_q <= '0;
    end else begin
      uops_open_q <= uops_open_q + 8'(accept) - 8'(done_o.valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
    end
  end

  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));
  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));
  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));
  w_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid |-> axi_req_o.w.last == (w_beat_q == wq.len));
  ar_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid |-> 32'(axi_req_o.ar.addr[11:0]) + (32'(axi_req_o.ar.len) + 1) * 64 <= 4096);
  aw_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> 32'(axi_req_o.aw.addr[11:0]) + (32'(axi_req_o.aw.len) + 1) * 64 <= 4096);
  ar_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ar_count_q) <= RP_AXI_OUTSTAND);
  aw_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(aw_count_q) <= DMA_WRITES);
  r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_take |-> (ar_count_q != '0) ##1 (r_row || r_client || r_reader));
  b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_take |-> (aw_count_q != '0) ##1 (b_row || b_client));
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
  ar_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ar_grant));
  ar_grant_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ar_grant & ~ar_want) == '0);
  err_before_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_o.valid |=> done_o.valid && done_o.ctx == $past(
      err_o.ctx
  ));
`endif

endmodule
