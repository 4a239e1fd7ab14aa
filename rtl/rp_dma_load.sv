// =============================================================================
// rp_dma_load.sv : limb loads from memory into the scratchpad
// =============================================================================

module rp_dma_load
  import rp_pkg::*;
  import rp_dma_pkg::*;
#(
    parameter  rp_cfg_t     CFG     = RP_CFG_W64_FULL,
    parameter  int unsigned UOPS    = 16,
    parameter  int unsigned SLOTS   = DMA_SLOTS,
    localparam int unsigned BANK_AW = rp_bank_aw(CFG),
    localparam int unsigned BANKS   = CFG.banks
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            uop_valid_i,
    input  dma_limb_t                                       uop_i,
    input  logic      [     RP_CTX-1:0]                     abort_i,
    output logic                                            uop_ready_o,
    output logic                                            ar_valid_o,
    output logic      [    RP_ADDR_W-1:0]                   ar_addr_o,
    output logic      [              7:0]                   ar_len_o,
    input  logic                                            ar_ready_i,
    input  logic                                            r_valid_i,
    input  logic      [RP_AXI_DATA_W-1:0]                   r_data_i,
    input  logic                                            r_err_i,
    output logic                                            spad_valid_o,
    output logic      [     RP_CTX_W-1:0]                   spad_ctx_o,
    output logic      [      BANK_AW-1:0]                   spad_row_o,
    output logic      [        BANKS-1:0][RP_BANK_BITS-1:0] spad_wdata_o,
    input  logic                                            spad_gnt_i,
    output logic                                            cpl_valid_o,
    output logic                                            cpl_err_o,
    output logic                                            busy_o
);

  localparam int unsigned ROW_BEATS = dma_row_beats(CFG);
  localparam int unsigned CHUNK_ROWS = dma_chunk_rows(CFG);
  localparam int unsigned CROW_W = (CHUNK_ROWS > 1) ? $clog2(CHUNK_ROWS) : 1;
  localparam int unsigned LOG_CROWS = rp_clog2(CHUNK_ROWS);
  localparam int unsigned CHUNK_W = dma_chunk_w(CFG);
  localparam int unsigned LROW_W = dma_limb_row_w(CFG);
  localparam int unsigned UOP_W = $clog2(UOPS);
  localparam int unsigned LOG_BANKS = rp_log_banks(CFG);
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BUF_BEATS = SLOTS * DMA_CHUNK_BEATS;
  localparam int unsigned FREE_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned BEAT_W = SLOT_W + DMA_COL_W;
  localparam int unsigned FILL_W = BEAT_W + 1;
  localparam int unsigned PARTS = 2;
  localparam int unsigned PART_W = RP_AXI_DATA_W / PARTS;
  localparam int unsigned BUF_RAMS = DMA_CHUNK_BEATS * PARTS;

  typedef enum logic [1:0] {
    ISS_IDLE,
    ISS_CHUNK,
    ISS_CHECK,
    ISS_TAIL
  } iss_state_e;

  // ---------------------------------------------------------------------------
  // Micro-operation table
  // ---------------------------------------------------------------------------

  dma_limb_t               uop_q        [UOPS];
  logic      [CHUNK_W-1:0] issued_q     [UOPS];
  logic      [   UOPS-1:0] issued_all_q;
  logic      [   UOPS-1:0] err_q;
  logic      [   UOPS-1:0] kill_q;
  logic      [   UOPS-1:0] stop;
  logic      [    UOP_W:0] wr_ptr_q;
  logic      [    UOP_W:0] iss_ptr_q;
  logic      [    UOP_W:0] head_q;
  logic                    intake;

  assign uop_ready_o = ((wr_ptr_q - head_q) != (UOP_W + 1)'(UOPS));
  assign intake      = uop_valid_i && uop_ready_o;
  assign stop        = err_q | kill_q;

  always_ff @(posedge clk_i) begin
    if (intake) begin
      uop_q[wr_ptr_q[UOP_W-1:0]] <= uop_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  // Reads are cut at the 1 KiB boundaries of memory, so none crosses a page.
  // A limb image that starts off a boundary takes a short first read and a
  // short tail read, while its chunk slots stay aligned to the image. A read
  // claims the slot of the chunk whose first beat it carries, and the tail
  // claims none. When the next entry starts where the image ends, the tail
  // runs on to the next boundary and claims that entry's first slot, so a
  // polynomial costs one read more than its chunks, not one per limb.
  //
  // Buffer space is counted in beats, not slots. A chunk of an offset image
  // spans two reads, and a slot held from the first of them to the drain of
  // its last row would cost the reads up to a burst time of every round trip.
  // A stopped entry still takes its tail once it has a chunk in flight,
  // because the buffer fills chunk by chunk from one stream of beats.
  //
  // The slot table takes its entry numbers from slot_entry_q and slot_next_q,
  // copies of the issue pointer, to keep the table's write data off the
  // pointer's net, which also selects the entry that the address is read from.

  iss_state_e                 iss_state_q;
  logic       [RP_ADDR_W-1:0] iss_addr_q;
  logic       [  CHUNK_W-1:0] iss_chunk_q;
  logic       [  CHUNK_W-1:0] iss_last_q;
  logic       [DMA_COL_W-1:0] iss_tail_q;
  logic                       iss_join_q;
  logic                       iss_joined_q;
  logic       [   FREE_W-1:0] free_q;
  logic       [   SLOT_W-1:0] res_slot_q;
  logic       [    UOP_W-1:0] slot_uop_q   [SLOTS];
  logic       [    UOP_W-1:0] iss_uop;
  logic       [    UOP_W-1:0] res_uop;
  logic       [      UOP_W:0] next_ptr;
  logic                       iss_stop;
  logic                       tail_due;
  logic                       joins;
  logic       [          4:0] burst_beats;
  logic       [RP_ADDR_W-1:0] block_addr;
  logic                       ar_fire;
  logic                       chunk_fire;
  logic                       room;
  logic                       claim;
  logic                       uop_issued;
  (* keep *) logic [UOP_W-1:0] slot_entry_q;
  (* keep *) logic [UOP_W-1:0] slot_next_q;

  assign iss_uop = iss_ptr_q[UOP_W-1:0];
  assign next_ptr = iss_ptr_q + 1'b1;
  assign res_uop = (iss_state_q == ISS_TAIL) ? slot_next_q : slot_entry_q;

  // next boundary, and the image after this one when it starts at the tail's end
  assign block_addr = dma_addr_step(iss_addr_q, DMA_CHUNK_LOG_B) & ~RP_ADDR_W'(10'h3FF);
  assign joins      = (next_ptr != wr_ptr_q) && !stop[slot_next_q]
                    && (uop_q[slot_next_q].addr[RP_ADDR_W-1:6]
                        == {iss_addr_q[RP_ADDR_W-1:DMA_CHUNK_LOG_B], iss_tail_q});

  always_comb begin
    unique case (iss_state_q)
      ISS_TAIL: burst_beats = iss_join_q ? 5'(DMA_CHUNK_BEATS) : {1'b0, iss_tail_q};
      default:  burst_beats = 5'(DMA_CHUNK_BEATS) - {1'b0, iss_addr_q[9:6]};
    endcase
  end

  // a read error or an abort stops the walk at the next chunk boundary
  assign iss_stop = (iss_state_q == ISS_CHUNK) && stop[iss_uop];
  assign tail_due = (iss_tail_q != '0);
  assign room = (free_q >= FREE_W'(burst_beats));
  assign ar_valid_o   = ((iss_state_q == ISS_CHUNK) && !stop[iss_uop] && room)
                      || ((iss_state_q == ISS_TAIL) && room);
  assign ar_addr_o = iss_addr_q;
  assign ar_len_o = 8'(burst_beats - 1'b1);
  assign ar_fire = ar_valid_o && ar_ready_i;
  assign chunk_fire = ar_fire && (iss_state_q == ISS_CHUNK);
  assign claim = chunk_fire || (ar_fire && iss_join_q);
  assign uop_issued = (iss_stop && !((iss_chunk_q != '0) && tail_due))
                    || (chunk_fire && (iss_chunk_q == iss_last_q) && !tail_due)
                    || (ar_fire && (iss_state_q == ISS_TAIL));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_state_q  <= ISS_IDLE;
      iss_ptr_q    <= '0;
      iss_addr_q   <= '0;
      iss_chunk_q  <= '0;
      iss_last_q   <= '0;
      iss_tail_q   <= '0;
      iss_join_q   <= 1'b0;
      iss_joined_q <= 1'b0;
      res_slot_q   <= '0;
      slot_entry_q <= '0;
      slot_next_q  <= UOP_W'(1);
    end else begin
      if (claim) begin
        res_slot_q <= res_slot_q + 1'b1;
      end

      unique case (iss_state_q)
        ISS_IDLE: begin
          if (iss_ptr_q != wr_ptr_q) begin
            if (!iss_joined_q) begin
              iss_addr_q <= uop_q[iss_uop].addr;
            end
            iss_chunk_q  <= CHUNK_W'(iss_joined_q);
            iss_last_q   <= CHUNK_W'(dma_last_chunk(CFG, uop_q[iss_uop].log_n));
            iss_tail_q   <= uop_q[iss_uop].addr[9:6];
            iss_joined_q <= 1'b0;
            iss_state_q  <= ISS_CHUNK;
          end
        end
        ISS_CHUNK: begin
          if (iss_stop) begin
            iss_join_q  <= 1'b0;
            iss_state_q <= ISS_TAIL;
          end else if (chunk_fire) begin
            iss_chunk_q <= iss_chunk_q + 1'b1;
            iss_addr_q  <= block_addr;
            if (iss_chunk_q == iss_last_q) begin
              iss_state_q <= ISS_CHECK;
            end
          end
        end
        ISS_CHECK: begin
          iss_join_q  <= joins;
          iss_state_q <= ISS_TAIL;
        end
        ISS_TAIL: begin
          if (ar_fire && iss_join_q) begin
            iss_addr_q   <= block_addr;
            iss_joined_q <= 1'b1;
          end
        end
        default: begin
          iss_state_q <= ISS_IDLE;
        end
      endcase

      if (uop_issued) begin
        iss_ptr_q    <= iss_ptr_q + 1'b1;
        slot_entry_q <= slot_entry_q + 1'b1;
        slot_next_q  <= slot_next_q + 1'b1;
        iss_state_q  <= ISS_IDLE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (claim) begin
      slot_uop_q[res_slot_q] <= res_uop;
    end
    if (uop_issued) begin
      issued_q[iss_uop] <= iss_chunk_q + CHUNK_W'(chunk_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data into the buffer
  // ---------------------------------------------------------------------------

  logic [         BEAT_W-1:0]                    fill_beat_q;
  logic [         FILL_W-1:0]                    filled_q;
  logic [         SLOT_W-1:0]                    fill_slot;
  logic [      DMA_COL_W-1:0]                    fill_col;
  logic                                          row_filled;
  logic [       BUF_RAMS-1:0]                    buf_we;
  logic [       BUF_RAMS-1:0][       SLOT_W-1:0] buf_waddr;
  logic [       BUF_RAMS-1:0][       PART_W-1:0] buf_wdata;
  logic [       BUF_RAMS-1:0]                    buf_re;
  logic [       BUF_RAMS-1:0][       SLOT_W-1:0] buf_raddr;
  logic [DMA_CHUNK_BEATS-1:0][RP_AXI_DATA_W-1:0] buf_rdata;

  assign fill_slot  = fill_beat_q[BEAT_W-1:DMA_COL_W];
  assign fill_col   = fill_beat_q[DMA_COL_W-1:0];
  // a row can drain as soon as its last beat is in
  assign row_filled = r_valid_i && (32'(fill_col) % ROW_BEATS == ROW_BEATS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_beat_q <= '0;
    end else if (r_valid_i) begin
      fill_beat_q <= fill_beat_q + 1'b1;
    end
  end

  // The table entry of the slot being filled is looked up ahead of the slot's
  // first beat and kept in fill_uop_q, so that a read error marks its entry
  // without a slot lookup behind the data valid. Once the first rows of a
  // slot are out, the chunk a whole buffer later may claim it while the last
  // beats are still due, so a claim is taken over only before the first beat.
  logic [ UOP_W-1:0] fill_uop_q;
  logic [SLOT_W-1:0] next_slot;
  logic              slot_filled;

  assign next_slot   = fill_slot + 1'b1;
  assign slot_filled = r_valid_i && (fill_col == DMA_COL_W'(DMA_CHUNK_BEATS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_uop_q <= '0;
    end else if (slot_filled) begin
      fill_uop_q <= (claim && (res_slot_q == next_slot)) ? res_uop : slot_uop_q[next_slot];
    end else if (claim && (res_slot_q == fill_slot) && (fill_col == '0)) begin
      fill_uop_q <= res_uop;
    end
  end

  // Each beat column is split into RAM parts of PART_W bits. Every part keeps
  // its own turn flag and write slot, so no write net reaches more than the
  // macros of one part. The turn flags pass one column on with every beat.
  // Copies of equal value must not be merged by synthesis.
  (* keep *) logic [BUF_RAMS-1:0]             wr_turn_q;
  (* keep *) logic [BUF_RAMS-1:0][SLOT_W-1:0] wr_slot_q;

  for (genvar part = 0; part < BUF_RAMS; part++) begin : g_wr_part
    localparam int unsigned COLUMN = part / PARTS;
    localparam int unsigned PREV = (COLUMN + DMA_CHUNK_BEATS - 1) % DMA_CHUNK_BEATS * PARTS
                                 + part % PARTS;

    assign buf_we[part]    = r_valid_i && wr_turn_q[part];
    assign buf_waddr[part] = wr_slot_q[part];
    assign buf_wdata[part] = r_data_i[part%PARTS*PART_W+:PART_W];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_turn_q[part] <= (COLUMN == 0);
        wr_slot_q[part] <= '0;
      end else if (r_valid_i) begin
        wr_turn_q[part] <= wr_turn_q[PREV];
        if (wr_turn_q[part]) begin
          wr_slot_q[part] <= wr_slot_q[part] + 1'b1;
        end
      end
    end
  end

  rp_dma_rowbuf #(
      .SLOTS  (SLOTS),
      .COLUMNS(BUF_RAMS),
      .WIDTH  (PART_W)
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
  // Table flags
  // ---------------------------------------------------------------------------
  // An aborted entry reads no further chunks and writes no rows. A read error
  // that arrives after the abort is not reported, because the context has
  // already failed.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      err_q        <= '0;
      kill_q       <= '0;
      issued_all_q <= '0;
    end else begin
      for (int entry = 0; entry < UOPS; entry++) begin
        if (abort_i[uop_q[entry].ctx]) begin
          kill_q[entry] <= 1'b1;
        end
      end
      if (intake) begin
        wr_ptr_q                          <= wr_ptr_q + 1'b1;
        err_q[wr_ptr_q[UOP_W-1:0]]        <= 1'b0;
        kill_q[wr_ptr_q[UOP_W-1:0]]       <= 1'b0;
        issued_all_q[wr_ptr_q[UOP_W-1:0]] <= 1'b0;
      end
      if (r_valid_i && r_err_i && !kill_q[fill_uop_q]) begin
        err_q[fill_uop_q] <= 1'b1;
      end
      if (uop_issued) begin
        issued_all_q[iss_uop] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drain to the scratchpad
  // ---------------------------------------------------------------------------
  // S0 reads the beats of one row from the buffer, S1 holds them in the RAM
  // output, S2 holds the permuted row until the scratchpad grants it. RAM read
  // data lasts one cycle, so a row that waits in S1 is read again in every
  // cycle it waits, and its slot is freed only when the row moves on to S2.

  logic [    CROW_W-1:0]                   dr_crow_q;
  logic [   CHUNK_W-1:0]                   dr_chunk_q;
  logic [     UOP_W-1:0]                   head_uop;
  logic [  RP_CTX_W-1:0]                   head_ctx;
  logic [  RP_ROW_W-1:0]                   head_row;
  logic [RP_LOG_N_W-1:0]                   head_log_n;
  logic                                    head_valid;
  logic                                    head_drained;
  logic                                    take_row;
  logic                                    take_token;
  logic                                    row_last;
  logic                                    uop_last_row;
  logic                                    advance;
  logic [    LROW_W-1:0]                   limb_row;
  logic [RP_LOG_N_W-1:0]                   mask_shift;

  logic                                    s1_valid_q;
  logic                                    s1_write_q;
  logic                                    s1_last_q;
  logic                                    s1_err_q;
  logic                                    s1_take_q;
  logic [  RP_CTX_W-1:0]                   s1_ctx_q;
  logic [   BANK_AW-1:0]                   s1_row_q;
  logic [ LOG_BANKS-1:0]                   s1_mask_q;
  /* verilator lint_off UNUSEDSIGNAL */  // read only where a chunk holds several rows
  logic [    CROW_W-1:0]                   s1_crow_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                    s2_valid_q;
  logic                                    s2_write_q;
  logic                                    s2_last_q;
  logic                                    s2_err_q;
  logic [  RP_CTX_W-1:0]                   s2_ctx_q;
  logic [   BANK_AW-1:0]                   s2_row_q;
  logic [     BANKS-1:0][RP_BANK_BITS-1:0] s2_wdata_q;
  logic [     BANKS-1:0][RP_BANK_BITS-1:0] row_read;
  logic [     BANKS-1:0][RP_BANK_BITS-1:0] row_banks;

  assign head_uop = head_q[UOP_W-1:0];
  assign head_ctx = uop_q[head_uop].ctx;
  assign head_row = uop_q[head_uop].row;
  assign head_log_n = uop_q[head_uop].log_n;
  assign head_valid = (head_q != wr_ptr_q);
  assign head_drained = issued_all_q[head_uop] && (dr_chunk_q == issued_q[head_uop]);
  assign take_token = head_valid && head_drained;
  assign take_row = head_valid && !head_drained && (filled_q != '0);
  assign row_last = (32'(dr_crow_q) == CHUNK_ROWS - 1);
  assign uop_last_row = row_last && issued_all_q[head_uop]
                      && (dr_chunk_q + 1'b1 == issued_q[head_uop]);
  assign advance = !(s2_valid_q && s2_write_q) || spad_gnt_i;
  assign limb_row = LROW_W'({dr_chunk_q, dr_crow_q} >> (CROW_W - LOG_CROWS));
  assign mask_shift = dma_mask_shift(CFG, head_log_n);

  // Every RAM part keeps its own copies of the drain slot, of the slot held in
  // S1 and of the S2 stall, so the grant reaches each part through gates of
  // its own and no read net reaches more than the macros of one part. The
  // copies must not be merged by synthesis.
  for (genvar part = 0; part < BUF_RAMS; part++) begin : g_rd_slot
    localparam int unsigned ROW = part / PARTS / ROW_BEATS;

    (* keep *) logic [SLOT_W-1:0] rd_slot_q;
    (* keep *) logic [SLOT_W-1:0] s1_slot_q;
    (* keep *) logic              s1_hit_q;
    (* keep *) logic              s2_hold_q;
    logic                         part_advance;

    assign part_advance    = !s2_hold_q || spad_gnt_i;
    assign buf_re[part]    = part_advance ? (take_row && (32'(dr_crow_q) == ROW)) : s1_hit_q;
    assign buf_raddr[part] = part_advance ? rd_slot_q : s1_slot_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_slot_q <= '0;
        s1_slot_q <= '0;
        s1_hit_q  <= 1'b0;
        s2_hold_q <= 1'b0;
      end else if (part_advance) begin
        s1_slot_q <= rd_slot_q;
        s1_hit_q  <= take_row && !stop[head_uop] && (32'(dr_crow_q) == ROW);
        s2_hold_q <= s1_valid_q && s1_write_q;
        if (take_row && row_last) begin
          rd_slot_q <= rd_slot_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      dr_crow_q  <= '0;
      dr_chunk_q <= '0;
      s1_valid_q <= 1'b0;
      s1_write_q <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_err_q   <= 1'b0;
      s1_take_q  <= 1'b0;
      s1_ctx_q   <= '0;
      s1_row_q   <= '0;
      s1_mask_q  <= '0;
      s1_crow_q  <= '0;
      s2_valid_q <= 1'b0;
      s2_write_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_err_q   <= 1'b0;
      s2_ctx_q   <= '0;
      s2_row_q   <= '0;
    end else if (advance) begin
      s1_valid_q <= take_row || take_token;
      s1_write_q <= take_row && !stop[head_uop];
      s1_last_q  <= take_token || (take_row && uop_last_row);
      s1_err_q   <= err_q[head_uop];
      s1_take_q  <= take_row;
      s1_ctx_q   <= head_ctx;
      s1_row_q   <= BANK_AW'(head_row + RP_ROW_W'(limb_row));
      s1_mask_q  <= LOG_BANKS'(limb_row >> mask_shift);
      s1_crow_q  <= dr_crow_q;

      s2_valid_q <= s1_valid_q;
      s2_write_q <= s1_write_q;
      s2_last_q  <= s1_last_q;
      s2_err_q   <= s1_err_q;
      s2_ctx_q   <= s1_ctx_q;
      s2_row_q   <= s1_row_q;

      if (take_row) begin
        dr_crow_q <= row_last ? '0 : dr_crow_q + 1'b1;
        if (row_last) begin
          dr_chunk_q <= dr_chunk_q + 1'b1;
        end
      end
      if ((take_row && uop_last_row) || take_token) begin
        head_q     <= head_q + 1'b1;
        dr_chunk_q <= '0;
        dr_crow_q  <= '0;
      end
    end
  end

  if (CHUNK_ROWS == 1) begin : g_whole
    assign row_read = buf_rdata;
  end else begin : g_part
    assign row_read = buf_rdata[32'(s1_crow_q)*ROW_BEATS+:ROW_BEATS];
  end

  rp_dma_xor #(
      .WORDS(BANKS),
      .WIDTH(RP_BANK_BITS)
  ) u_xor (
      .data_i(row_read),
      .mask_i(s1_mask_q),
      .data_o(row_banks)
  );

  always_ff @(posedge clk_i) begin
    if (advance && s1_write_q) begin
      s2_wdata_q <= row_banks;
    end
  end

  assign spad_valid_o = s2_valid_q && s2_write_q;
  assign spad_ctx_o   = s2_ctx_q;
  assign spad_row_o   = s2_row_q;
  assign spad_wdata_o = s2_wdata_q;
  assign cpl_valid_o  = s2_valid_q && s2_last_q && (!s2_write_q || spad_gnt_i);
  assign cpl_err_o    = s2_err_q;

  // ---------------------------------------------------------------------------
  // Buffer accounting
  // ---------------------------------------------------------------------------
  // A read reserves its beats with its address, and a row gives its beats
  // back when it moves on to S2.

  logic row_released;
  logic row_drained;

  assign row_drained  = advance && take_row;
  assign row_released = advance && s1_take_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q   <= FREE_W'(BUF_BEATS);
      filled_q <= '0;
    end else begin
      if (ar_fire || row_released) begin
        free_q <= free_q - (ar_fire ? FREE_W'(burst_beats) : '0)
                         + (row_released ? FREE_W'(ROW_BEATS) : '0);
      end
      if (row_filled != row_drained) begin
        filled_q <= row_filled ? filled_q + 1'b1 : filled_q - 1'b1;
      end
    end
  end

  assign busy_o = head_valid || s1_valid_q || s2_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // the slot counters wrap on their own width
  if (SLOTS != (1 << SLOT_W)) begin : g_slots_power
    $error("load slots must be a power of two");
  end

  free_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(free_q) + 32'(filled_q) * ROW_BEATS <= BUF_BEATS);
  reserve_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> 32'(free_q) >= 32'(burst_beats));
  data_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> 32'(free_q) < BUF_BEATS);
  column_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_i |-> buf_waddr[32'(fill_col)*PARTS] == fill_slot);
  column_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_i |-> buf_we == (BUF_RAMS'((1 << PARTS) - 1) << (32'(fill_col) * PARTS)));
  // A slot can be claimed again once the rows of its first beats are out,
  // so its entry is checked on the first beat and the first row only.
  fill_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_i && (fill_col == '0) |-> fill_uop_q == slot_uop_q[fill_slot]);
  drain_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_row && (dr_crow_q == '0) |-> slot_uop_q[g_rd_slot[0].rd_slot_q] == head_uop);
  row_on_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_write_q |-> $past(
      buf_re != '0
  ) && ($past(
      buf_raddr[0]
  ) == g_rd_slot[0].s1_slot_q));
  read_slots_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_raddr == {BUF_RAMS{buf_raddr[0]}});
  stall_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    g_rd_slot[0].s2_hold_q == (s2_valid_q && s2_write_q));
  entry_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_entry_q == iss_uop);
  head_behind_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (iss_ptr_q - head_q) <= (wr_ptr_q - head_q));
  spad_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_valid_o && !spad_gnt_i |=> spad_valid_o && $stable(
      spad_row_o
  ) && $stable(
      spad_wdata_o
  ) && $stable(
      spad_ctx_o
  ));
  no_page_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> {1'b0, ar_addr_o[11:6]} + ar_len_o[6:0] < 7'(DMA_PAGE_BEATS));
  limb_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    intake |-> uop_i.log_n >= RP_LOG_N_W'(RP_LOG_N_MIN)
               && uop_i.log_n <= RP_LOG_N_W'(CFG.log_n_max));

  // chunks of 1 to 16 beats inside one 1 KiB block
  read_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> burst_beats != '0 && 32'(burst_beats) <= DMA_CHUNK_BEATS);
  read_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> 32'(ar_addr_o[9:6]) + 32'(burst_beats) <= DMA_CHUNK_BEATS);
  tail_from_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && (iss_state_q == ISS_TAIL) |-> ar_addr_o[9:0] == '0);
  // a joined entry starts at its second chunk
  logic [15:0] entry_last;

  assign entry_last = dma_last_chunk(CFG, uop_q[iss_uop].log_n);

  join_limb_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iss_joined_q && (iss_state_q == ISS_IDLE) && (iss_ptr_q != wr_ptr_q) |-> entry_last != '0);

  // The chunks of an entry add up to its beats, or to whole chunks when it
  // stops. A joined tail carries the first beats of the next entry.
  logic [31:0] own_beats_q;
  logic [31:0] own_part;
  logic [31:0] own_total;

  assign own_part  = ((iss_state_q == ISS_TAIL) && iss_join_q) ? 32'(iss_tail_q) : 32'(burst_beats);
  assign own_total = own_beats_q + (ar_fire ? own_part : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_beats_q <= '0;
    end else if (uop_issued) begin
      own_beats_q <= (ar_fire && iss_join_q) ? 32'(DMA_CHUNK_BEATS) - 32'(iss_tail_q) : '0;
    end else if (ar_fire) begin
      own_beats_q <= own_total;
    end
  end

  beats_add_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    uop_issued |-> own_total == (32'(iss_chunk_q) + 32'(chunk_fire)) * DMA_CHUNK_BEATS);
  whole_limb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    uop_issued && !stop[iss_uop]
        |-> own_total == (32'(iss_last_q) + 1) * DMA_CHUNK_BEATS);

  // Reads are cut at 1 KiB boundaries, so the page split must never act.
  logic                 split_due;
  /* verilator lint_off UNUSEDSIGNAL */  // only the split flag is checked
  logic [          4:0] split_first;
  logic [          4:0] split_second;
  logic [RP_ADDR_W-1:0] split_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  rp_dma_split u_split_check (
      .addr_i        (ar_addr_o),
      .beats_i       (burst_beats),
      .split_o       (split_due),
      .first_beats_o (split_first),
      .second_beats_o(split_second),
      .second_addr_o (split_addr)
  );

  no_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o |-> !split_due);
`endif

endmodule
