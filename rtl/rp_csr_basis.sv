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
    /* verilator lint_off UNUSEDSIGNAL */  // the table reader takes ready and last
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
  localparam int unsigned BEAT_BYTES_W = rp_clog2(RP_AXI_DATA_W / 8);

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    BASIS_IDLE,
    BASIS_RUN,
    BASIS_LAST,
    BASIS_FLUSH
  } basis_state_e;

  basis_state_e                    state_q;
  logic         [    RP_CTX_W-1:0] ctx_q;
  logic         [    RP_SET_W-1:0] set_q;
  logic                            conv_q;
  logic                            digit_q;
  logic                            slot_q;
  logic         [RP_TBL_IDX_W-1:0] digit_size_q;
  logic         [RP_TBL_IDX_W-1:0] digit_mac_q;
  logic         [  RP_LOG_N_W-1:0] log_n_q;
  logic         [             7:0] q_count_q;
  logic         [             7:0] p_count_q;
  logic         [             7:0] a_count_q;
  logic         [            63:0] t_q;
  rp_done_t                        done_q;
  rp_err_t                         err_q;
  rp_const_wr_t                    const_wr_q;
  rp_set_info_t [    CFG.sets-1:0] set_info_q;

  logic                            uop_take;
  logic                            uop_start;
  logic                            uop_conv;
  logic                            no_read;
  logic                            running;
  logic         [  BEAT_CNT_W-1:0] uop_beats;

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
      digit_size_q <= RP_TBL_IDX_W'(uop_i.size);
      digit_mac_q  <= RP_TBL_IDX_W'(uop_i.size) + RP_TBL_IDX_W'(uop_i.targets);
    end
  end

  // ---------------------------------------------------------------------------
  // Table reads
  // ---------------------------------------------------------------------------

  logic [BEAT_CNT_W-1:0] received;
  logic                  word_valid;
  logic [BEAT_IDX_W-1:0] word_beat;
  logic [WORD_SEL_W-1:0] word;
  logic [ WORD_BITS-1:0] word_data;
  logic                  last_word;
  logic                  drained;

  rp_csr_table_read #(
      .BUF_BEATS(BUF_BEATS)
  ) u_read (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (uop_start),
      .addr_i      (uop_i.addr[RP_ADDR_W-1:BEAT_BYTES_W]),
      .beats_i     (uop_beats),
      .running_i   (running),
      .tbl_rd_req_o(tbl_rd_req_o),
      .tbl_rd_rsp_i(tbl_rd_rsp_i),
      .received_o  (received),
      .word_valid_o(word_valid),
      .word_beat_o (word_beat),
      .word_o      (word),
      .word_data_o (word_data),
      .last_word_o (last_word),
      .drained_o   (drained)
  );

  // ---------------------------------------------------------------------------
  // Returned beats and header check
  // ---------------------------------------------------------------------------

  logic                  beat_in;
  logic                  header_beat;
  logic [RP_LOG_N_W-1:0] header_log_n;
  logic [           7:0] header_q_count;
  logic [           7:0] header_p_count;
  logic [           7:0] header_a_count;
  logic [           9:0] header_limbs;
  logic                  header_ok;
  logic                  header_fault;
  logic                  header_bad_q;
  logic                  fail_mem;
  logic                  fail_header;
  logic                  part_decided;
  logic                  part_bad;

  assign beat_in = tbl_rd_rsp_i.data_valid;
  assign header_beat = running && !conv_q && beat_in && (received == '0);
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
      .q_share_i    (table_beat && (received == BEAT_CNT_W'(TBL_Q_SHARE / BEAT_WORDS))),
      .p_share_i    (table_beat && (received == BEAT_CNT_W'(TBL_P_SHARE / BEAT_WORDS))),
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

  assign table_index = {word_beat, word};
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
      const_wr_q.valid      <= running && word_valid && !conv_q && !header_bad_q && !part_bad;
      const_wr_q.conv_valid <= running && word_valid && conv_q;
      if (running && word_valid) begin
        const_wr_q.set   <= set_q;
        const_wr_q.ctx   <= ctx_q;
        const_wr_q.slot  <= slot_q;
        const_wr_q.index <= digit_q ? slot_index : table_index;
        const_wr_q.data  <= word_data;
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
          if (drained) begin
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
  logic [rp_clog2(RP_TBL_WORDS):0] expect_index_q;
  logic [                     1:0] open_q;
  logic                            err_seen_q;
  logic [          BEAT_CNT_W-1:0] job_beats_q;

  always_ff @(posedge clk_i) begin
    if (uop_start) begin
      job_beats_q <= uop_beats;
    end
  end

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
    |-> (header_bad_q || part_bad) && !read_err_q && !conv_q && received == job_beats_q && drained);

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
