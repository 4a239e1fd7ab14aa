// =============================================================================
// rp_csr_basis.sv : parameter-set table load and constant broadcast
// =============================================================================

module rp_csr_basis #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter int unsigned BUF_BEATS = 64
) (
    input  logic                                clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                uop_valid_i,
    input  rp_pkg::rp_csr_uop_t                 uop_i,
    output logic                                uop_ready_o,
    output rp_pkg::rp_done_t                    done_o,
    output rp_pkg::rp_err_t                     err_o,
    output rp_pkg::rp_mrd_req_t                 tbl_rd_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // beats are counted, so last is not needed
    input  rp_pkg::rp_mrd_rsp_t                 tbl_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rp_pkg::rp_const_wr_t                const_wr_o,
    output rp_pkg::rp_set_info_t [CFG.sets-1:0] set_info_o,
    input  logic [rp_pkg::RP_TILE_W-1:0]        tile_i,
    input  logic [rp_pkg::RP_TILES_W-1:0]       tiles_i
);

  import rp_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned BEAT_WORDS = RP_AXI_DATA_W / WORD_BITS;
  localparam int unsigned WORD_SEL_W = rp_clog2(BEAT_WORDS);
  localparam int unsigned TBL_BEATS = RP_TBL_WORDS / BEAT_WORDS;
  localparam int unsigned BEAT_IDX_W = rp_clog2(TBL_BEATS);
  localparam int unsigned BEAT_CNT_W = BEAT_IDX_W + 1;
  localparam int unsigned BUF_IDX_W = rp_clog2(BUF_BEATS);
  localparam int unsigned BUF_CNT_W = BUF_IDX_W + 1;
  localparam int unsigned BEAT_BYTES_W = rp_clog2(RP_AXI_DATA_W / 8);
  localparam int unsigned PAGE_BEATS = 4096 / (RP_AXI_DATA_W / 8);
  localparam int unsigned PAGE_IDX_W = rp_clog2(PAGE_BEATS);
  localparam int unsigned PAGE_BYTES_W = 12;
  localparam int unsigned REQ_BEATS_W = 5;

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    BASIS_IDLE,
    BASIS_RUN,
    BASIS_LAST,
    BASIS_FLUSH
  } basis_state_e;

  basis_state_e                            state_q;
  logic         [            RP_CTX_W-1:0] ctx_q;
  logic         [            RP_SET_W-1:0] set_q;
  logic                                    conv_q;
  logic                                    digit_q;
  logic                                    slot_q;
  logic         [        RP_TBL_IDX_W-1:0] digit_size_q;
  logic         [        RP_TBL_IDX_W-1:0] digit_mac_q;
  logic         [          BEAT_CNT_W-1:0] job_beats_q;
  logic         [          BEAT_IDX_W-1:0] last_beat_q;
  logic         [RP_ADDR_W-1:PAGE_BYTES_W] next_page;
  logic         [          PAGE_IDX_W-1:0] next_beat_q;
  logic                                    page_step_q;
  logic         [          BEAT_CNT_W-1:0] issued_q;
  logic         [          BEAT_CNT_W-1:0] received_q;
  logic         [          BEAT_CNT_W-1:0] read_q;
  logic         [           BUF_CNT_W-1:0] reserved_q;
  logic         [           BUF_CNT_W-1:0] pending_q;
  logic         [           BUF_CNT_W-1:0] buffered_q;
  logic                                    req_valid_q;
  logic         [RP_ADDR_W-1:BEAT_BYTES_W] req_addr_q;
  logic         [         REQ_BEATS_W-1:0] req_beats_q;
  logic                                    fetch_q;
  logic         [          BEAT_IDX_W-1:0] fetch_beat_q;
  logic                                    hold_valid_q;
  logic         [          BEAT_IDX_W-1:0] hold_beat_q;
  logic         [       RP_AXI_DATA_W-1:0] hold_q;
  logic         [          WORD_SEL_W-1:0] word_q;
  logic         [          RP_LOG_N_W-1:0] log_n_q;
  logic         [                     7:0] q_count_q;
  logic         [                     7:0] p_count_q;
  logic         [                     7:0] a_count_q;
  logic         [                    63:0] t_q;
  logic                                    data_ready_q;
  rp_done_t                                done_q;
  rp_err_t                                 err_q;
  rp_const_wr_t                            const_wr_q;
  rp_set_info_t [            CFG.sets-1:0] set_info_q;

  logic                                    uop_take;
  logic                                    uop_start;
  logic                                    uop_conv;
  logic                                    no_read;
  logic                                    running;
  logic         [          BEAT_CNT_W-1:0] uop_beats;

  // A conversion or digit table is read in whole beats, from its word count
  // rounded up.
  assign uop_conv    = (uop_i.op inside {CSR_CONV, CSR_DIGIT});
  assign uop_beats   = uop_conv ? BEAT_CNT_W'((RP_TBL_IDX_W + 1)'(uop_i.words) + (RP_TBL_IDX_W + 1)'(BEAT_WORDS - 1)
                                              >> WORD_SEL_W)
                                : BEAT_CNT_W'(TBL_BEATS);
  assign no_read     = uop_i.hdr.skip || (uop_conv && (uop_i.words == '0));
  assign uop_ready_o = (state_q == BASIS_IDLE);
  assign uop_take    = uop_valid_i && uop_ready_o;
  assign uop_start   = uop_take && !no_read;
  assign running     = (state_q == BASIS_RUN);

  always_ff @(posedge clk_i) begin
    if (uop_start) begin
      job_beats_q  <= uop_beats;
      last_beat_q  <= BEAT_IDX_W'(uop_beats - BEAT_CNT_W'(1));
      digit_size_q <= RP_TBL_IDX_W'(uop_i.size);
      digit_mac_q  <= RP_TBL_IDX_W'(uop_i.size) + RP_TBL_IDX_W'(uop_i.targets);
    end
  end

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------

  // Requests stay inside one 4 KiB page and reserve their buffer space
  // when raised, so every returned beat has a slot.
  logic [ BEAT_CNT_W-1:0] beats_left;
  logic [   PAGE_IDX_W:0] page_left;
  logic [   PAGE_IDX_W:0] beat_sum;
  logic [REQ_BEATS_W-1:0] beats_next;
  logic [REQ_BEATS_W-1:0] plan_beats_q;
  logic                   plan_valid_q;
  logic [    BUF_CNT_W:0] reserve_sum;
  logic                   req_raise;
  logic                   req_take;

  assign beats_left = job_beats_q - issued_q;
  assign page_left  = (PAGE_IDX_W + 1)'(PAGE_BEATS) - {1'b0, next_beat_q};
  assign beat_sum   = {1'b0, next_beat_q} + (PAGE_IDX_W + 1)'(plan_beats_q);

  always_comb begin
    beats_next = REQ_BEATS_W'(RP_AXI_BURST);
    if (page_left < (PAGE_IDX_W + 1)'(RP_AXI_BURST)) begin
      beats_next = REQ_BEATS_W'(page_left);
    end
    if (beats_left < BEAT_CNT_W'(beats_next)) begin
      beats_next = REQ_BEATS_W'(beats_left);
    end
  end

  assign reserve_sum = (BUF_CNT_W + 1)'(reserved_q) + (BUF_CNT_W + 1)'(plan_beats_q);
  assign req_raise   = running && plan_valid_q && !req_valid_q && (plan_beats_q != '0)
                    && (reserve_sum <= (BUF_CNT_W + 1)'(BUF_BEATS));
  assign req_take = req_valid_q && tbl_rd_rsp_i.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_addr_q   <= '0;
      req_beats_q  <= '0;
      next_beat_q  <= '0;
      page_step_q  <= 1'b0;
      plan_beats_q <= '0;
      plan_valid_q <= 1'b0;
    end else begin
      // The size of the next request is planned a cycle ahead from settled
      // state. A raise changes that state, so the plan is redone before the
      // next raise, which req_valid_q delays by at least two cycles anyway.
      plan_beats_q <= beats_next;
      plan_valid_q <= !uop_start && !req_raise;

      // A request ends at or before the end of its page, so the page number
      // only ever steps by one. The step is applied a cycle late to keep the
      // request sizing and the page increment in separate cycles, which is
      // safe because req_valid_q blocks a raise in the cycle after one.
      page_step_q  <= req_raise && beat_sum[PAGE_IDX_W];
      if (uop_start) begin
        next_beat_q <= uop_i.addr[BEAT_BYTES_W+:PAGE_IDX_W];
      end else if (req_raise) begin
        next_beat_q <= beat_sum[PAGE_IDX_W-1:0];
      end

      if (req_raise) begin
        req_valid_q <= 1'b1;
        req_addr_q  <= {next_page, next_beat_q};
        req_beats_q <= plan_beats_q;
      end else if (req_take) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  rp_csr_count #(
      .WIDTH(RP_ADDR_W - PAGE_BYTES_W)
  ) u_page (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .load_i      (uop_start),
      .load_value_i(uop_i.addr[RP_ADDR_W-1:PAGE_BYTES_W]),
      .inc_i       (page_step_q),
      .value_o     (next_page)
  );

  // data_ready rises with the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_ready_q <= 1'b0;
    end else begin
      data_ready_q <= 1'b1;
    end
  end

  always_comb begin
    tbl_rd_req_o            = '0;
    tbl_rd_req_o.valid      = req_valid_q;
    tbl_rd_req_o.addr       = {req_addr_q, BEAT_BYTES_W'(0)};
    tbl_rd_req_o.beats      = req_beats_q;
    tbl_rd_req_o.data_ready = data_ready_q;
  end

  // ---------------------------------------------------------------------------
  // Returned beats and header check
  // ---------------------------------------------------------------------------

  logic                  beat_in;
  logic                  beat_store;
  logic                  header_beat;
  logic [RP_LOG_N_W-1:0] header_log_n;
  logic [           7:0] header_q_count;
  logic [           7:0] header_p_count;
  logic [           7:0] header_a_count;
  logic [           9:0] header_limbs;
  logic                  header_ok;
  logic                  header_fault;
  logic                  header_bad_q;
  logic                  last_word;
  logic                  fail_mem;
  logic                  fail_header;
  logic                  part_decided;
  logic                  part_bad;

  assign beat_in = tbl_rd_rsp_i.data_valid;
  assign header_beat = running && !conv_q && beat_in && (received_q == '0);
  assign header_log_n = tbl_rd_rsp_i.data[TBL_HEADER*WORD_BITS+:RP_LOG_N_W];
  assign header_q_count = tbl_rd_rsp_i.data[TBL_HEADER*WORD_BITS+8+:8];
  assign header_p_count = tbl_rd_rsp_i.data[TBL_HEADER*WORD_BITS+16+:8];
  assign header_a_count = tbl_rd_rsp_i.data[TBL_HEADER*WORD_BITS+24+:8];
  assign header_limbs = 10'(header_q_count) + 10'(header_p_count) + 10'(header_a_count);
  assign header_ok      = (header_log_n >= RP_LOG_N_W'(RP_LOG_N_MIN))
                       && (header_log_n <= RP_LOG_N_W'(CFG.log_n_max))
                       && (header_q_count != '0)
                       && (header_a_count != 8'd1)
                       && (header_limbs <= 10'(CFG.limbs_max));

  // A bad header is held until the last word, because a read error in any
  // later beat of the table still has to win with ERR_MEM.
  assign header_fault = header_beat && !tbl_rd_rsp_i.err && !header_ok;
  assign fail_mem = running && beat_in && tbl_rd_rsp_i.err;
  assign fail_header = last_word && (header_bad_q || part_bad);
  assign beat_store = running && beat_in && !tbl_rd_rsp_i.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_bad_q <= 1'b0;
    end else if (uop_start) begin
      header_bad_q <= 1'b0;
    end else if (header_fault) begin
      header_bad_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_n_q   <= '0;
      q_count_q <= '0;
      p_count_q <= '0;
      a_count_q <= '0;
      t_q       <= '0;
    end else if (header_beat) begin
      log_n_q   <= header_log_n;
      q_count_q <= header_q_count;
      p_count_q <= header_p_count;
      a_count_q <= header_a_count;
      t_q       <= tbl_rd_rsp_i.data[TBL_T*WORD_BITS+:WORD_BITS];
    end
  end

  // ---------------------------------------------------------------------------
  // Tile shares
  // ---------------------------------------------------------------------------

  logic                   table_beat;
  logic [RP_TILES_W-1:0]  part_tiles;
  logic [RP_TILES_W-1:0]  part_q_first;
  logic [RP_TILES_W-1:0]  part_q_count;
  logic [RP_TILES_W-1:0]  part_p_first;
  logic [RP_TILES_W-1:0]  part_p_count;
  logic [RP_TILES_W-1:0]  part_q_max;
  logic [RP_TILES_W-1:0]  part_p_max;

  assign table_beat = running && !conv_q && beat_in;

  rp_csr_part u_part (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (uop_start),
      .header_i     (header_beat),
      .q_share_i    (table_beat && (received_q == BEAT_CNT_W'(TBL_Q_SHARE / BEAT_WORDS))),
      .p_share_i    (table_beat && (received_q == BEAT_CNT_W'(TBL_P_SHARE / BEAT_WORDS))),
      .data_i       (tbl_rd_rsp_i.data),
      .tile_i       (tile_i),
      .tiles_i      (tiles_i),
      .decided_o    (part_decided),
      .bad_o        (part_bad),
      .tiles_o      (part_tiles),
      .own_q_first_o(part_q_first),
      .own_q_count_o(part_q_count),
      .own_p_first_o(part_p_first),
      .own_p_count_o(part_p_count),
      .q_share_max_o(part_q_max),
      .p_share_max_o(part_p_max)
  );

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------

  logic                     buf_read;
  logic                     ram_read_q;
  logic [RP_AXI_DATA_W-1:0] buf_rdata;
  logic                     hold_free;

  // The RAM macros keep read data for one cycle only, so every beat is copied
  // into hold_q. The next beat is read two words ahead of the end of the
  // current one, which keeps the broadcast at one word per cycle.
  assign hold_free = !hold_valid_q || (word_q == WORD_SEL_W'(BEAT_WORDS - 1));
  assign buf_read  = running && (buffered_q != '0) && !fetch_q
                  && (!hold_valid_q || (word_q >= WORD_SEL_W'(BEAT_WORDS - 2)));
  assign last_word = running && hold_valid_q && (word_q == WORD_SEL_W'(BEAT_WORDS - 1))
                  && (hold_beat_q == last_beat_q);

  // The enable pins of the buffer macros load their nets heavily, so no
  // gate of the counter logic drives them. Every returned beat is written,
  // including error and flush beats, because its slot is reserved and never
  // read. The read enable comes from a flop that is set whenever the buffer
  // can hold a beat in the next cycle, which covers every buf_read, and
  // hold_q only takes the data after a buf_read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_read_q <= 1'b0;
    end else begin
      ram_read_q <= running && ((buffered_q != '0) || beat_store);
    end
  end

  rp_ram_1r1w #(
      .DEPTH(BUF_BEATS),
      .WIDTH(RP_AXI_DATA_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (beat_in),
      .waddr_i(received_q[BUF_IDX_W-1:0]),
      .wdata_i(tbl_rd_rsp_i.data),
      .re_i   (ram_read_q),
      .raddr_i(read_q[BUF_IDX_W-1:0]),
      .rdata_o(buf_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q   <= '0;
      received_q <= '0;
      read_q     <= '0;
      reserved_q <= '0;
      pending_q  <= '0;
      buffered_q <= '0;
    end else if (uop_start) begin
      issued_q   <= '0;
      received_q <= '0;
      read_q     <= '0;
      reserved_q <= '0;
      pending_q  <= '0;
      buffered_q <= '0;
    end else begin
      if (req_raise) begin
        issued_q <= issued_q + BEAT_CNT_W'(plan_beats_q);
      end
      reserved_q <= reserved_q + (req_raise ? BUF_CNT_W'(plan_beats_q) : '0) - BUF_CNT_W'(buf_read);
      pending_q <= pending_q + (req_raise ? BUF_CNT_W'(plan_beats_q) : '0) - BUF_CNT_W'(beat_in);
      buffered_q <= buffered_q + BUF_CNT_W'(beat_store) - BUF_CNT_W'(buf_read);
      if (beat_in) begin
        received_q <= received_q + BEAT_CNT_W'(1);
      end
      if (buf_read) begin
        read_q <= read_q + BEAT_CNT_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat hold register
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q      <= 1'b0;
      fetch_beat_q <= '0;
      hold_valid_q <= 1'b0;
      hold_beat_q  <= '0;
      word_q       <= '0;
    end else if (!running) begin
      fetch_q      <= 1'b0;
      hold_valid_q <= 1'b0;
      word_q       <= '0;
    end else begin
      fetch_q <= buf_read;
      if (buf_read) begin
        fetch_beat_q <= read_q[BEAT_IDX_W-1:0];
      end

      if (fetch_q) begin
        hold_valid_q <= 1'b1;
        hold_beat_q  <= fetch_beat_q;
      end else if (hold_free) begin
        hold_valid_q <= 1'b0;
      end

      if (hold_valid_q) begin
        word_q <= word_q + WORD_SEL_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_q) begin
      hold_q <= buf_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Constant broadcast
  // ---------------------------------------------------------------------------

  // A digit table packs ymul, corr and the matrix back to back, and word w
  // moves to the slot index of the same word in a conversion table.
  localparam logic [RP_TBL_IDX_W-1:0] SLOT_YMUL = RP_TBL_IDX_W'(CONV_YINV);
  localparam logic [RP_TBL_IDX_W-1:0] SLOT_CORR = RP_TBL_IDX_W'(CONV_CORR);
  localparam logic [RP_TBL_IDX_W-1:0] SLOT_MAC = RP_TBL_IDX_W'(CONV_MAC);

  logic [RP_TBL_IDX_W-1:0] table_index;
  logic [  RP_TBL_IDX_W:0] past_size;
  logic [  RP_TBL_IDX_W:0] past_corr;
  logic [RP_TBL_IDX_W-1:0] slot_index;

  assign table_index = {hold_beat_q, word_q};
  assign past_size   = {1'b0, table_index} - {1'b0, digit_size_q};
  assign past_corr   = {1'b0, table_index} - {1'b0, digit_mac_q};

  always_comb begin
    if (past_size[RP_TBL_IDX_W]) begin
      slot_index = SLOT_YMUL + table_index;
    end else if (past_corr[RP_TBL_IDX_W]) begin
      slot_index = SLOT_CORR + past_size[RP_TBL_IDX_W-1:0];
    end else begin
      slot_index = SLOT_MAC + past_corr[RP_TBL_IDX_W-1:0];
    end
  end

  // The words of a table with a bad header are not broadcast, so the
  // constant stores of the set keep their earlier contents. A failed share
  // check stops the broadcast before word 24, and words below 64 are stored
  // nowhere.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      const_wr_q <= '0;
    end else begin
      const_wr_q.valid      <= running && hold_valid_q && !conv_q && !header_bad_q && !part_bad;
      const_wr_q.conv_valid <= running && hold_valid_q && conv_q;
      if (running && hold_valid_q) begin
        const_wr_q.set   <= set_q;
        const_wr_q.ctx   <= ctx_q;
        const_wr_q.slot  <= slot_q;
        const_wr_q.index <= digit_q ? slot_index : table_index;
        const_wr_q.data  <= hold_q[word_q*WORD_BITS+:WORD_BITS];
      end
    end
  end

  assign const_wr_o = const_wr_q;

  // ---------------------------------------------------------------------------
  // Sequencing, completion and set information
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BASIS_IDLE;
      ctx_q   <= '0;
      set_q   <= '0;
      conv_q  <= 1'b0;
      digit_q <= 1'b0;
      slot_q  <= 1'b0;
      done_q  <= '0;
      err_q   <= '0;
    end else begin
      done_q <= '0;
      err_q  <= '0;

      unique case (state_q)
        BASIS_IDLE: begin
          if (uop_take) begin
            ctx_q   <= uop_i.hdr.ctx;
            set_q   <= uop_i.set;
            conv_q  <= uop_conv;
            digit_q <= (uop_i.op == CSR_DIGIT);
            slot_q  <= uop_i.slot;
            if (no_read) begin
              done_q <= '{valid: 1'b1, ctx: uop_i.hdr.ctx};
            end else begin
              state_q <= BASIS_RUN;
            end
          end
        end

        // A read error stops the table at once, and a bad header only after
        // its last word. Beats still in flight are discarded in BASIS_FLUSH.
        BASIS_RUN: begin
          if (fail_mem || fail_header) begin
            err_q   <= '{valid: 1'b1, ctx: ctx_q, code: fail_mem ? ERR_MEM : ERR_INV};
            state_q <= BASIS_FLUSH;
          end else if (last_word) begin
            state_q <= BASIS_LAST;
          end
        end

        BASIS_LAST: begin
          done_q  <= '{valid: 1'b1, ctx: ctx_q};
          state_q <= BASIS_IDLE;
        end

        BASIS_FLUSH: begin
          if (!req_valid_q && (pending_q == '0)) begin
            done_q  <= '{valid: 1'b1, ctx: ctx_q};
            state_q <= BASIS_IDLE;
          end
        end

        default: state_q <= BASIS_IDLE;
      endcase
    end
  end

  for (genvar set = 0; set < CFG.sets; set++) begin : g_set
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        set_info_q[set] <= '0;
      end else if (uop_start && !uop_conv && (uop_i.set == RP_SET_W'(set))) begin
        set_info_q[set].valid <= 1'b0;
      end else if ((state_q == BASIS_LAST) && !conv_q && (set_q == RP_SET_W'(set))) begin
        set_info_q[set] <= '{
            valid: 1'b1,
            log_n: log_n_q,
            q_count: q_count_q,
            p_count: p_count_q,
            a_count: a_count_q,
            t: t_q,
            tiles: part_tiles,
            own_q_first: part_q_first,
            own_q_count: part_q_count,
            own_p_first: part_p_first,
            own_p_count: part_p_count,
            q_share_max: part_q_max,
            p_share_max: part_p_max
        };
      end
    end
  end

  assign set_info_o = set_info_q;
  assign done_o     = done_q;
  assign err_o      = err_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  if ((BUF_BEATS & (BUF_BEATS - 1)) != 0 || BUF_BEATS < RP_AXI_BURST || BUF_BEATS > TBL_BEATS)
  begin : g_buf_check
    $error("rp_csr_basis: BUF_BEATS must be a power of two from 16 to the table beats");
  end

  logic [rp_clog2(RP_TBL_WORDS):0] expect_index_q;
  logic [                     1:0] open_q;
  logic                            err_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_index_q <= '0;
      open_q         <= '0;
      err_seen_q     <= 1'b0;
    end else begin
      if (uop_take) begin
        expect_index_q <= '0;
        err_seen_q     <= 1'b0;
      end else if (const_wr_o.valid || const_wr_o.conv_valid) begin
        expect_index_q <= expect_index_q + 1'b1;
      end
      if (err_o.valid) begin
        err_seen_q <= 1'b1;
      end
      open_q <= open_q + 2'(uop_take) - 2'(done_o.valid);
    end
  end

  int unsigned expect_slot;

  always_comb begin
    if (32'(expect_index_q) < 32'(digit_size_q)) begin
      expect_slot = CONV_YINV + 32'(expect_index_q);
    end else if (32'(expect_index_q) < 32'(digit_mac_q)) begin
      expect_slot = CONV_CORR + 32'(expect_index_q) - 32'(digit_size_q);
    end else begin
      expect_slot = CONV_MAC + 32'(expect_index_q) - 32'(digit_mac_q);
    end
  end

  const_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (const_wr_o.valid || const_wr_o.conv_valid)
    |-> 32'(const_wr_o.index) == (digit_q ? expect_slot : 32'(expect_index_q))
        && const_wr_o.set == set_q && const_wr_o.ctx == ctx_q && const_wr_o.slot == slot_q);

  one_kind_of_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(const_wr_o.valid && const_wr_o.conv_valid)
    && (!const_wr_o.valid || !conv_q) && (!const_wr_o.conv_valid || conv_q));

  one_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o.valid |-> open_q == 2'd1 && done_o.ctx == ctx_q);

  one_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q <= 2'd1);

  one_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_o.valid |-> !err_seen_q && err_o.ctx == ctx_q);

  req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_rd_req_o.valid && !tbl_rd_rsp_i.ready |=> tbl_rd_req_o.valid
                                                && $stable(
      tbl_rd_req_o.addr
  ) && $stable(
      tbl_rd_req_o.beats
  ));

  req_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_rd_req_o.valid |-> tbl_rd_req_o.beats != '0
                        && 32'(tbl_rd_req_o.beats) <= RP_AXI_BURST
                        && 32'(tbl_rd_req_o.addr[11:BEAT_BYTES_W])
                           + 32'(tbl_rd_req_o.beats) <= PAGE_BEATS);

  beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_rd_rsp_i.data_valid |-> pending_q != '0);

  space_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(reserved_q) <= BUF_BEATS && buffered_q <= reserved_q);

  data_ready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_rd_rsp_i.data_valid |-> tbl_rd_req_o.data_ready);

  page_step_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_step_q |-> !req_raise);

  ram_read_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_read |-> ram_read_q);

  hold_loads_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_q |-> hold_free);

  broadcast_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == BASIS_LAST |-> 32'(expect_index_q) == 32'(job_beats_q) * BEAT_WORDS - 1);

  no_header_check_of_conv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (err_o.valid && conv_q) |-> err_o.code == ERR_MEM);

  // Bad header
  logic read_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_err_q <= 1'b0;
    end else if (uop_take) begin
      read_err_q <= 1'b0;
    end else if (beat_in && tbl_rd_rsp_i.err) begin
      read_err_q <= 1'b1;
    end
  end

  read_error_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fail_mem |=> err_o.valid && err_o.code == ERR_MEM);

  invalid_after_whole_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (err_o.valid && err_o.code == ERR_INV)
    |-> (header_bad_q || part_bad) && !read_err_q && !conv_q && received_q == job_beats_q && pending_q == '0);

  bad_header_not_broadcast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_bad_q |-> !const_wr_o.valid);

  bad_header_not_resident :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (header_bad_q || part_bad) |-> state_q != BASIS_LAST);

  // the share check ends before the first word past the share words goes out
  shares_decided_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    const_wr_o.valid && (32'(const_wr_o.index) >= TBL_P_SHARE + BEAT_WORDS) |-> part_decided);

  shares_decided_by_last_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_word && !conv_q |-> part_decided);

  bad_shares_not_broadcast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    part_bad |-> !const_wr_o.valid || (32'(const_wr_o.index) < TBL_P_SHARE + BEAT_WORDS));

  bad_header_keeps_set_info :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (header_bad_q || part_bad) && (state_q != BASIS_IDLE) |=> $stable(
      set_info_q
  ));
`endif

endmodule
