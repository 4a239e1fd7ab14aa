// =============================================================================
// rp_dma_store.sv : limb stores from the scratchpad into memory
// =============================================================================

// FIFO status outputs that nothing here needs are left open
/* verilator lint_off PINCONNECTEMPTY */

module rp_dma_store
  import rp_pkg::*;
  import rp_dma_pkg::*;
#(
    parameter  rp_cfg_t     CFG     = RP_CFG_W64_FULL,
    parameter  int unsigned UOPS    = 16,
    localparam int unsigned BANK_AW = rp_bank_aw(CFG),
    localparam int unsigned BANKS   = CFG.banks
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               uop_valid_i,
    input  dma_limb_t                                          uop_i,
    output logic                                               uop_ready_o,
    output logic                                               spad_valid_o,
    output logic         [     RP_CTX_W-1:0]                   spad_ctx_o,
    output logic         [      BANK_AW-1:0]                   spad_row_o,
    input  logic                                               spad_gnt_i,
    input  logic                                               spad_rvalid_i,
    input  logic         [        BANKS-1:0][RP_BANK_BITS-1:0] spad_rdata_i,
    input  logic                                               spad_err_i,
    output logic                                               aw_valid_o,
    output logic         [    RP_ADDR_W-1:0]                   aw_addr_o,
    output logic         [              7:0]                   aw_len_o,
    input  logic                                               aw_ready_i,
    output logic                                               w_valid_o,
    output logic         [RP_AXI_DATA_W-1:0]                   w_data_o,
    output logic         [RP_AXI_STRB_W-1:0]                   w_strb_o,
    output logic                                               w_last_o,
    input  logic                                               w_ready_i,
    input  logic                                               b_valid_i,
    input  logic                                               b_err_i,
    output logic                                               cpl_valid_o,
    output rp_err_code_e                                       cpl_code_o,
    output logic                                               busy_o
);

  localparam int unsigned ROW_BEATS = dma_row_beats(CFG);
  localparam int unsigned CHUNK_ROWS = dma_chunk_rows(CFG);
  localparam int unsigned CROW_W = (CHUNK_ROWS > 1) ? $clog2(CHUNK_ROWS) : 1;
  localparam int unsigned LOG_CROWS = rp_clog2(CHUNK_ROWS);
  localparam int unsigned CHUNK_W = dma_chunk_w(CFG);
  localparam int unsigned LROW_W = dma_limb_row_w(CFG);
  localparam int unsigned UOP_W = $clog2(UOPS);
  localparam int unsigned LOG_BANKS = rp_log_banks(CFG);
  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned TAG_DEPTH = 8;
  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned RESP_DEPTH = DMA_WRITES + 2;

  typedef enum logic [1:0] {
    AW_IDLE,
    AW_CHUNK,
    AW_TAIL
  } aw_state_e;

  // scratchpad read in flight
  typedef struct packed {
    logic [DMA_SLOT_W-1:0] slot;
    logic [CROW_W-1:0]     crow;
    logic [LOG_BANKS-1:0]  mask;
    logic [UOP_W-1:0]      uop;
    logic                  chunk_end;
  } read_tag_t;

  // burst waiting for its write data
  typedef struct packed {
    logic [DMA_COL_W-1:0] start;
    logic [4:0]           beats;
    logic [UOP_W-1:0]     uop;
  } burst_t;

  // burst waiting for its response
  typedef struct packed {
    logic [UOP_W-1:0] uop;
    logic             uop_end;
  } resp_t;

  // planned burst waiting for its write address
  typedef struct packed {
    logic [RP_ADDR_W-1:0] addr;
    logic [7:0]           len;
    resp_t                resp;
  } addr_t;

  typedef struct packed {
    logic [RP_AXI_DATA_W-1:0] data;
    logic [RP_AXI_STRB_W-1:0] strb;
    logic                     last;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Micro-operation table
  // ---------------------------------------------------------------------------

  dma_limb_t               uop_q    [UOPS];
  rp_err_code_e            code_q   [UOPS];
  logic         [UOPS-1:0] ecc_q;
  logic         [ UOP_W:0] wr_ptr_q;
  logic         [ UOP_W:0] rd_ptr_q;
  logic         [ UOP_W:0] aw_ptr_q;
  logic         [ UOP_W:0] head_q;
  logic                    intake;

  assign uop_ready_o = ((wr_ptr_q - head_q) != (UOP_W + 1)'(UOPS));
  assign intake      = uop_valid_i && uop_ready_o;

  always_ff @(posedge clk_i) begin
    if (intake) begin
      uop_q[wr_ptr_q[UOP_W-1:0]] <= uop_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Scratchpad reads
  // ---------------------------------------------------------------------------
  // A chunk reserves its buffer slot with the read of its first row.

  logic      [     UOP_W-1:0] rd_uop;
  logic      [  RP_CTX_W-1:0] rd_ctx;
  logic      [  RP_ROW_W-1:0] rd_row;
  logic      [RP_LOG_N_W-1:0] rd_log_n;
  logic      [   CHUNK_W-1:0] sr_chunk_q;
  logic      [    CROW_W-1:0] sr_crow_q;
  logic      [DMA_SLOT_W-1:0] sr_slot_q;
  logic      [ DMA_OUT_W-1:0] free_q;
  logic                       sr_row_last;
  logic                       sr_uop_last;
  logic                       sr_next;
  logic                       sr_load;
  logic                       reserve;
  logic      [    LROW_W-1:0] sr_limb_row;
  logic                       sreq_valid_q;
  logic      [   BANK_AW-1:0] sreq_row_q;
  logic      [  RP_CTX_W-1:0] sreq_ctx_q;
  read_tag_t                  sreq_tag_q;
  read_tag_t                  rtag;
  logic                       rtag_valid;
  logic                       rtag_ready;
  logic                       slot_freed;

  assign rd_uop      = rd_ptr_q[UOP_W-1:0];
  assign rd_ctx      = uop_q[rd_uop].ctx;
  assign rd_row      = uop_q[rd_uop].row;
  assign rd_log_n    = uop_q[rd_uop].log_n;
  assign sr_row_last = (32'(sr_crow_q) == CHUNK_ROWS - 1);
  assign sr_uop_last = sr_row_last && (sr_chunk_q == CHUNK_W'(dma_last_chunk(CFG, rd_log_n)));
  assign sr_next     = (rd_ptr_q != wr_ptr_q) && ((sr_crow_q != '0) || (free_q != '0));
  assign sr_load     = !sreq_valid_q || spad_gnt_i;
  assign reserve     = sr_load && sr_next && (sr_crow_q == '0);
  assign sr_limb_row = LROW_W'({sr_chunk_q, sr_crow_q} >> (CROW_W - LOG_CROWS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q     <= '0;
      sr_chunk_q   <= '0;
      sr_crow_q    <= '0;
      sr_slot_q    <= '0;
      sreq_valid_q <= 1'b0;
      sreq_row_q   <= '0;
      sreq_ctx_q   <= '0;
      sreq_tag_q   <= '0;
    end else if (sr_load) begin
      sreq_valid_q <= sr_next;
      if (sr_next) begin
        sreq_row_q           <= BANK_AW'(rd_row + RP_ROW_W'(sr_limb_row));
        sreq_ctx_q           <= rd_ctx;
        sreq_tag_q.slot      <= sr_slot_q;
        sreq_tag_q.crow      <= sr_crow_q;
        sreq_tag_q.mask      <= LOG_BANKS'(sr_limb_row >> dma_mask_shift(CFG, rd_log_n));
        sreq_tag_q.uop       <= rd_uop;
        sreq_tag_q.chunk_end <= sr_row_last;
        sr_crow_q            <= sr_row_last ? '0 : sr_crow_q + 1'b1;
        if (sr_row_last) begin
          sr_slot_q  <= sr_slot_q + 1'b1;
          sr_chunk_q <= sr_chunk_q + 1'b1;
        end
        if (sr_uop_last) begin
          rd_ptr_q   <= rd_ptr_q + 1'b1;
          sr_chunk_q <= '0;
        end
      end
    end
  end

  assign spad_valid_o = sreq_valid_q;
  assign spad_ctx_o   = sreq_ctx_q;
  assign spad_row_o   = sreq_row_q;

  // tags of the reads in flight, RP_SPAD_LAT deep at most
  rp_fifo #(
      .DEPTH (TAG_DEPTH),
      .data_t(read_tag_t)
  ) u_read_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sreq_valid_q && spad_gnt_i),
      .in_ready_o (rtag_ready),
      .in_data_i  (sreq_tag_q),
      .out_valid_o(rtag_valid),
      .out_ready_i(spad_rvalid_i),
      .out_data_o (rtag),
      .count_o    ()
  );

  // ---------------------------------------------------------------------------
  // Read data into the buffer
  // ---------------------------------------------------------------------------

  logic                                          p_valid_q;
  logic                                          p_err_q;
  logic [         CROW_W-1:0]                    p_crow_q;
  logic [          UOP_W-1:0]                    p_uop_q;
  logic                                          p_chunk_end_q;
  logic [          BANKS-1:0][ RP_BANK_BITS-1:0] p_words_q;
  logic [          BANKS-1:0][ RP_BANK_BITS-1:0] mem_words;
  logic [      DMA_OUT_W-1:0]                    ready_q;
  logic                                          chunk_ready;
  logic                                          chunk_sent;
  logic [DMA_CHUNK_BEATS-1:0]                    buf_we;
  logic [DMA_CHUNK_BEATS-1:0][RP_AXI_DATA_W-1:0] buf_wdata;
  logic [DMA_CHUNK_BEATS-1:0]                    buf_re;
  logic [DMA_CHUNK_BEATS-1:0][     DMA_SLOT_W-1:0] buf_waddr;
  logic [DMA_CHUNK_BEATS-1:0][     DMA_SLOT_W-1:0] buf_raddr;
  logic [DMA_CHUNK_BEATS-1:0][RP_AXI_DATA_W-1:0] buf_rdata;

  rp_dma_xor #(
      .WORDS(BANKS),
      .WIDTH(RP_BANK_BITS)
  ) u_xor (
      .data_i(spad_rdata_i),
      .mask_i(rtag.mask),
      .data_o(mem_words)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q     <= 1'b0;
      p_err_q       <= 1'b0;
      p_crow_q      <= '0;
      p_uop_q       <= '0;
      p_chunk_end_q <= 1'b0;
    end else begin
      p_valid_q <= spad_rvalid_i;
      if (spad_rvalid_i) begin
        p_err_q       <= spad_err_i;
        p_crow_q      <= rtag.crow;
        p_uop_q       <= rtag.uop;
        p_chunk_end_q <= rtag.chunk_end;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (spad_rvalid_i) begin
      p_words_q <= mem_words;
    end
  end

  // Each column keeps its own copies of the write and read slots, so that no
  // net drives the address pins of more than one column of buffer macros.
  // Beats leave the buffer in the order they were written, and a burst may
  // end one chunk and start the next, so every column counts its own reads.
  // The copies must not be merged by synthesis.
  for (genvar column = 0; column < DMA_CHUNK_BEATS; column++) begin : g_slot
    (* keep *) logic [DMA_SLOT_W-1:0] write_slot_q;
    (* keep *) logic [DMA_SLOT_W-1:0] read_slot_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_slot_q <= '0;
        read_slot_q  <= '0;
      end else begin
        if (spad_rvalid_i) begin
          write_slot_q <= rtag.slot;
        end
        if (buf_re[column]) begin
          read_slot_q <= read_slot_q + 1'b1;
        end
      end
    end

    assign buf_waddr[column] = write_slot_q;
    assign buf_raddr[column] = read_slot_q;
  end

  for (genvar column = 0; column < DMA_CHUNK_BEATS; column++) begin : g_write
    assign buf_we[column] = p_valid_q && (32'(p_crow_q) == column / ROW_BEATS);
  end
  assign buf_wdata   = {CHUNK_ROWS{p_words_q}};
  assign chunk_ready = p_valid_q && p_chunk_end_q;

  rp_dma_rowbuf #(
      .SLOTS  (DMA_SLOTS),
      .COLUMNS(DMA_CHUNK_BEATS),
      .WIDTH  (RP_AXI_DATA_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (buf_we),
      .waddr_i(buf_waddr),
      .wdata_i(buf_wdata),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata)
  );

  // ---------------------------------------------------------------------------
  // Burst planning
  // ---------------------------------------------------------------------------
  // Bursts are cut at the 1 KiB boundaries of memory, so none crosses a page.
  // A limb image that starts off a boundary takes a short first burst and a
  // short tail, and every burst in between ends one chunk and starts the
  // next. A burst waits for the chunk that holds its last beat, and the tail
  // needs none of its own.
  //
  // A burst is planned before its write address may go out, so the first
  // beats of a burst already wait in the beat FIFO when the port returns a
  // write credit. W would otherwise trail its AW by two cycles and lengthen
  // every credit loop.

  aw_state_e                 aw_state_q;
  logic      [    UOP_W-1:0] aw_uop;
  logic      [RP_ADDR_W-1:0] aw_addr_q;
  logic      [  CHUNK_W-1:0] aw_chunk_q;
  logic      [  CHUNK_W-1:0] aw_last_q;
  logic      [DMA_COL_W-1:0] aw_tail_q;
  logic      [          4:0] aw_beats;
  logic      [DMA_COL_W-1:0] aw_start;
  logic      [RP_ADDR_W-1:0] block_addr;
  logic                      aw_uop_end;
  logic                      plan;
  logic                      plan_chunk;
  logic                      plan_uop_end;
  logic                      burst_ready;
  logic                      addr_ready;
  burst_t                    burst_in;
  addr_t                     addr_in;

  assign aw_uop     = aw_ptr_q[UOP_W-1:0];
  assign block_addr = dma_addr_step(aw_addr_q, DMA_CHUNK_LOG_B) & ~RP_ADDR_W'(10'h3FF);
  assign aw_uop_end = (aw_state_q == AW_TAIL) || ((aw_chunk_q == aw_last_q) && (aw_tail_q == '0));

  always_comb begin
    unique case (aw_state_q)
      AW_TAIL: aw_beats = {1'b0, aw_tail_q};
      default: aw_beats = 5'(DMA_CHUNK_BEATS) - {1'b0, aw_addr_q[9:6]};
    endcase
  end

  // every burst after the first starts where the image crosses a boundary
  assign aw_start = ((aw_state_q == AW_CHUNK) && (aw_chunk_q == '0)) ? '0 : -aw_tail_q;

  assign plan         = burst_ready && addr_ready
                      && (((aw_state_q == AW_CHUNK) && (ready_q != '0))
                          || (aw_state_q == AW_TAIL));
  assign plan_chunk = plan && (aw_state_q == AW_CHUNK);
  assign plan_uop_end = plan && aw_uop_end;
  assign chunk_sent = plan_chunk;

  always_comb begin
    burst_in             = '0;
    burst_in.start       = aw_start;
    burst_in.beats       = aw_beats;
    burst_in.uop         = aw_uop;
    addr_in              = '0;
    addr_in.addr         = aw_addr_q;
    addr_in.len          = 8'(aw_beats - 1'b1);
    addr_in.resp.uop     = aw_uop;
    addr_in.resp.uop_end = aw_uop_end;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_state_q <= AW_IDLE;
      aw_ptr_q   <= '0;
      aw_addr_q  <= '0;
      aw_chunk_q <= '0;
      aw_last_q  <= '0;
      aw_tail_q  <= '0;
    end else begin
      unique case (aw_state_q)
        AW_IDLE: begin
          if (aw_ptr_q != wr_ptr_q) begin
            aw_addr_q  <= uop_q[aw_uop].addr;
            aw_chunk_q <= '0;
            aw_last_q  <= CHUNK_W'(dma_last_chunk(CFG, uop_q[aw_uop].log_n));
            aw_tail_q  <= uop_q[aw_uop].addr[9:6];
            aw_state_q <= AW_CHUNK;
          end
        end
        AW_CHUNK: begin
          if (plan_chunk) begin
            aw_chunk_q <= aw_chunk_q + 1'b1;
            aw_addr_q  <= block_addr;
            if (aw_chunk_q == aw_last_q) begin
              aw_state_q <= AW_TAIL;
            end
          end
        end
        AW_TAIL: begin
        end
        default: begin
          aw_state_q <= AW_IDLE;
        end
      endcase

      if (plan_uop_end) begin
        aw_ptr_q   <= aw_ptr_q + 1'b1;
        aw_state_q <= AW_IDLE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write addresses
  // ---------------------------------------------------------------------------

  addr_t aw_head;
  logic  aw_head_valid;
  logic  aw_fire;
  logic  resp_ready;

  rp_fifo #(
      .DEPTH (AW_DEPTH),
      .data_t(addr_t)
  ) u_addrs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (plan),
      .in_ready_o (addr_ready),
      .in_data_i  (addr_in),
      .out_valid_o(aw_head_valid),
      .out_ready_i(aw_fire),
      .out_data_o (aw_head),
      .count_o    ()
  );

  assign aw_valid_o = aw_head_valid && resp_ready;
  assign aw_addr_o  = aw_head.addr;
  assign aw_len_o   = aw_head.len;
  assign aw_fire    = aw_valid_o && aw_ready_i;

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------

  burst_t                           burst;
  logic                             burst_valid;
  logic                             burst_done;
  logic   [                    4:0] ws_beat_q;
  logic                             ws_room;
  logic                             ws_read;
  logic                             ws_read_q;
  logic   [          DMA_COL_W-1:0] ws_col;
  logic   [          DMA_COL_W-1:0] ws_col_q;
  logic                             ws_zero_q;
  logic                             ws_last_q;
  logic   [$clog2(W_DEPTH + 1)-1:0] w_count;
  beat_t                            beat_in;
  beat_t                            beat_out;

  rp_fifo #(
      .DEPTH (DMA_SLOTS),
      .data_t(burst_t)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (plan),
      .in_ready_o (burst_ready),
      .in_data_i  (burst_in),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_done),
      .out_data_o (burst),
      .count_o    ()
  );

  // reads run ahead of W only as far as the beat FIFO has room for their data
  assign ws_room    = (32'(w_count) + 32'(ws_read_q)) < W_DEPTH;
  assign ws_read    = burst_valid && ws_room;
  assign ws_col     = burst.start + DMA_COL_W'(ws_beat_q);
  assign burst_done = ws_read && (ws_beat_q == burst.beats - 1'b1);
  assign slot_freed = ws_read && (ws_col == DMA_COL_W'(DMA_CHUNK_BEATS - 1));
  assign buf_re     = ws_read ? (DMA_CHUNK_BEATS'(1) << ws_col) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ws_beat_q <= '0;
      ws_read_q <= 1'b0;
      ws_col_q  <= '0;
      ws_zero_q <= 1'b0;
      ws_last_q <= 1'b0;
    end else begin
      ws_read_q <= ws_read;
      if (ws_read) begin
        ws_beat_q <= burst_done ? '0 : ws_beat_q + 1'b1;
        ws_col_q  <= ws_col;
        ws_zero_q <= ecc_q[burst.uop];
        ws_last_q <= burst_done;
      end
    end
  end

  assign beat_in.data = buf_rdata[ws_col_q];
  assign beat_in.strb = ws_zero_q ? '0 : '1;
  assign beat_in.last = ws_last_q;

  rp_fifo #(
      .DEPTH (W_DEPTH),
      .data_t(beat_t)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ws_read_q),
      .in_ready_o (),
      .in_data_i  (beat_in),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o (beat_out),
      .count_o    (w_count)
  );

  assign w_data_o = beat_out.data;
  assign w_strb_o = beat_out.strb;
  assign w_last_o = beat_out.last;

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  resp_t resp;
  logic  resp_valid;

  // The port reuses a write credit in the cycle its response is on the bus,
  // and b_valid_i pops the entry a cycle later, so the FIFO holds two more
  // entries than there are credits.
  rp_fifo #(
      .DEPTH (RESP_DEPTH),
      .data_t(resp_t)
  ) u_resps (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_fire),
      .in_ready_o (resp_ready),
      .in_data_i  (aw_head.resp),
      .out_valid_o(resp_valid),
      .out_ready_i(b_valid_i),
      .out_data_o (resp),
      .count_o    ()
  );

  assign cpl_valid_o = b_valid_i && resp.uop_end;
  assign cpl_code_o  = (code_q[resp.uop] != ERR_NONE) ? code_q[resp.uop]
                     : b_err_i ? ERR_MEM : ERR_NONE;

  // ---------------------------------------------------------------------------
  // Table flags and slot accounting
  // ---------------------------------------------------------------------------
  // code_q keeps the first error of a store; a double-bit error also zeroes
  // the strobes of every beat not yet read out of the buffer.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      head_q   <= '0;
      ecc_q    <= '0;
      free_q   <= DMA_OUT_W'(DMA_SLOTS);
      ready_q  <= '0;
      for (int entry = 0; entry < UOPS; entry++) begin
        code_q[entry] <= ERR_NONE;
      end
    end else begin
      if (intake) begin
        wr_ptr_q                    <= wr_ptr_q + 1'b1;
        ecc_q[wr_ptr_q[UOP_W-1:0]]  <= 1'b0;
        code_q[wr_ptr_q[UOP_W-1:0]] <= ERR_NONE;
      end
      if (p_valid_q && p_err_q) begin
        ecc_q[p_uop_q] <= 1'b1;
        if (code_q[p_uop_q] == ERR_NONE) begin
          code_q[p_uop_q] <= ERR_ECC;
        end
      end
      if (b_valid_i && b_err_i && (code_q[resp.uop] == ERR_NONE)
          && !(p_valid_q && p_err_q && (p_uop_q == resp.uop))) begin
        code_q[resp.uop] <= ERR_MEM;
      end
      if (cpl_valid_o) begin
        head_q <= head_q + 1'b1;
      end
      if (reserve != slot_freed) begin
        free_q <= reserve ? free_q - 1'b1 : free_q + 1'b1;
      end
      if (chunk_ready != chunk_sent) begin
        ready_q <= chunk_ready ? ready_q + 1'b1 : ready_q - 1'b1;
      end
    end
  end

  assign busy_o = (head_q != wr_ptr_q);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  free_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_q) + 32'(ready_q) <= DMA_SLOTS);
  // the columns before the one read are one chunk ahead of the last column
  read_slot_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ws_read |-> buf_raddr[ws_col] == buf_raddr[DMA_CHUNK_BEATS-1]);
  write_slots_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_waddr == {DMA_CHUNK_BEATS{buf_waddr[0]}});
  reserve_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve |-> free_q != '0);
  plan_has_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plan_chunk |-> ready_q != '0);
  credit_binds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_ready_i |-> resp_ready);
  tags_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sreq_valid_q && spad_gnt_i |-> rtag_ready);
  read_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_rvalid_i |-> rtag_valid);
  beats_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ws_read_q |-> 32'(w_count) < W_DEPTH);
  resp_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> resp_valid);

  // entries of the read tags and of the responses
  localparam int unsigned TAGS_W = $clog2(TAG_DEPTH + 1);
  localparam int unsigned RESPS_W = $clog2(RESP_DEPTH + 1);

  logic [ TAGS_W-1:0] tags_held_q;
  logic [RESPS_W-1:0] resps_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tags_held_q  <= '0;
      resps_held_q <= '0;
    end else begin
      tags_held_q  <= tags_held_q + TAGS_W'(sreq_valid_q && spad_gnt_i) - TAGS_W'(spad_rvalid_i);
      resps_held_q <= resps_held_q + RESPS_W'(aw_fire) - RESPS_W'(b_valid_i);
    end
  end

  // The scratchpad returns a granted read exactly RP_SPAD_LAT cycles later.
  tags_within_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(tags_held_q) <= RP_SPAD_LAT);
  // A burst holds a write credit of the port from its AW to its response, and its entry here
  // leaves one cycle after the response.
  resps_within_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(resps_held_q) <= DMA_WRITES + 1);
  spad_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_valid_o && !spad_gnt_i |=> spad_valid_o && $stable(
      spad_row_o
  ) && $stable(
      spad_ctx_o
  ));
  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_addr_o
  ) && $stable(
      aw_len_o
  ));
  no_page_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o |-> {1'b0, aw_addr_o[11:6]} + aw_len_o[6:0] < 7'(DMA_PAGE_BEATS));
  limb_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    intake |-> uop_i.log_n >= RP_LOG_N_W'(RP_LOG_N_MIN)
               && uop_i.log_n <= RP_LOG_N_W'(CFG.log_n_max));

  // bursts of 1 to 16 beats inside one 1 KiB block
  burst_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    plan |-> aw_beats != '0 && 32'(aw_beats) <= DMA_CHUNK_BEATS);
  burst_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    plan |-> 32'(aw_addr_q[9:6]) + 32'(aw_beats) <= DMA_CHUNK_BEATS);
  tail_from_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    plan && (aw_state_q == AW_TAIL) |-> aw_addr_q[9:0] == '0);
  aw_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o |-> {1'b0, aw_addr_o[9:6]} + {1'b0, aw_len_o[3:0]} < 5'(DMA_CHUNK_BEATS)
                   && aw_len_o[7:4] == '0);

  // the bursts of a limb add up to its beats
  logic [31:0] own_beats_q;
  logic [31:0] own_total;

  assign own_total = own_beats_q + (plan ? 32'(aw_beats) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_beats_q <= '0;
    end else if (plan_uop_end) begin
      own_beats_q <= '0;
    end else if (plan) begin
      own_beats_q <= own_total;
    end
  end

  beats_add_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    plan_uop_end |-> own_total == (32'(aw_last_q) + 1) * DMA_CHUNK_BEATS);
  start_on_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    plan |-> aw_start == DMA_COL_W'(own_beats_q));

  // Bursts are cut at 1 KiB boundaries, so the page split must never act.
  logic                 split_due;
  /* verilator lint_off UNUSEDSIGNAL */  // only the split flag is checked
  logic [          4:0] split_first;
  logic [          4:0] split_second;
  logic [RP_ADDR_W-1:0] split_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  rp_dma_split u_split_check (
      .addr_i        (aw_addr_q),
      .beats_i       (aw_beats),
      .split_o       (split_due),
      .first_beats_o (split_first),
      .second_beats_o(split_second),
      .second_addr_o (split_addr)
  );

  no_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plan |-> !split_due);
`endif

endmodule
