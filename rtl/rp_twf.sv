// =============================================================================
// rp_twf.sv : twiddle factory, per-limb tables from prime seeds
// =============================================================================

module rp_twf #(
    parameter  rp_pkg::rp_cfg_t CFG    = rp_pkg::RP_CFG_W64_FULL,
    // The lanes are a power-of-two multiple of the pool. W32 keeps half the lanes because a quarter lets the
    // transform wait for twiddles at N = 2^12 (0.871 of the butterfly slots busy, not 0.923).
    parameter  int unsigned     MULS   = (CFG.word_bits == 32) ? CFG.lanes / 2 : CFG.lanes / 4,
    localparam int unsigned     LANES  = CFG.lanes,
    localparam int unsigned     WIDTH  = CFG.word_bits,
    localparam int unsigned     LOG_L  = $clog2(CFG.lanes),
    localparam int unsigned     RING   = rp_ntt_pkg::twf_ring(CFG),
    localparam int unsigned     RING_W = $clog2(RING)
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  rp_pkg::rp_const_wr_t                                           const_wr_i,
    input  rp_ntt_pkg::ntt_entry_t [rp_ntt_pkg::NTT_QUEUE-1:0]             entry_i,
    input  rp_ntt_pkg::ntt_qptr_t                                          tail_i,
    input  logic                   [rp_ntt_pkg::NTT_QUEUE-1:0]             released_i,
    input  logic                                                           row_tile_i,
    /* verilator lint_off UNUSEDSIGNAL */  // entry pointers index the queue without their wrap bit
    input  rp_ntt_pkg::ntt_qptr_t                                          row_first_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   [                      3:0]             row_count_i,
    output rp_ntt_pkg::ntt_qptr_t                                          build_ptr_o,
    output logic                   [               RING_W-1:0]             build_words_o,
    output logic                   [rp_ntt_pkg::NTT_QUEUE-1:0][RING_W-1:0] base_o,
    output rp_ntt_pkg::ntt_qptr_t                                          free_ptr_o,
    input  logic                                                           tw_re_i,      // read in the next cycle
    input  logic                   [               RING_W-1:0]             tw_addr_i,
    input  logic                   [                LOG_L-1:0]             tw_offset_i,  // in the cycle of the read
    input  logic                   [                LOG_L-1:0]             tw_mask_i,
    input  logic                   [                      2:0]             tw_shift_i,
    output logic                   [                LANES-1:0][ WIDTH-1:0] tw_o
);

  import rp_pkg::*;
  import rp_ntt_pkg::*;

  localparam int unsigned GROUPS = LANES / MULS;
  localparam int unsigned LOG_K = $clog2(MULS);
  localparam int unsigned LOG_G = $clog2(GROUPS);
  localparam int unsigned A_DEPTH = (32'd1 << CFG.log_n_max) / CFG.lanes;
  localparam int unsigned A_W = $clog2(A_DEPTH);
  localparam int unsigned CHAIN_W = A_W + 1;
  localparam int unsigned TILE_W = 8;
  localparam twf_layouts_t LAYOUTS = twf_layouts(CFG);
  localparam int unsigned LOG_LIMBS = $clog2(CFG.limbs_max);
  localparam int unsigned ENTRIES = CFG.sets * CFG.limbs_max;
  localparam int unsigned CONST_AW = $clog2(ENTRIES);
  localparam int unsigned SEED_AW = CONST_AW + 5;
  localparam int unsigned MUL_LAT = TWF_MUL_LAT;
  localparam int unsigned SEEDS = 16;

  // chain job being fetched or run
  typedef enum logic [1:0] {
    CHAIN_IDLE,
    CHAIN_FETCH,
    CHAIN_RUN,
    CHAIN_DONE
  } chain_state_e;

  chain_state_e                  chain_state_q;
  ntt_qptr_t                     chain_ptr_q;
  logic         [  RP_SET_W-1:0] chain_set_q;
  /* verilator lint_off UNUSEDSIGNAL */  // primes past limbs_max are never stored
  logic         [RP_PRIME_W-1:0] chain_prime_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [           4:0] chain_log_n_q;
  twf_layout_t                   chain_layout;
  logic                          chain_inv_q;
  logic         [           4:0] fetch_count_q;

  logic         [  CONST_AW-1:0] const_raddr;
  logic                          const_re;
  logic         [   SEED_AW-1:0] seed_raddr_next;
  logic                          seed_re_next;
  logic         [     WIDTH-1:0] q_rdata;
  logic         [     WIDTH-1:0] qinv_rdata;
  logic         [     WIDTH-1:0] r2_rdata;
  logic         [     WIDTH-1:0] half_rdata;
  logic         [     WIDTH-1:0] seed_rdata;

  logic         [     SEEDS-1:0] seed_valid_q;

  assign const_raddr = {chain_set_q, chain_prime_q[LOG_LIMBS-1:0]};
  assign const_re    = (chain_state_q == CHAIN_FETCH) && (fetch_count_q == '0);

  rp_twf_const #(
      .CFG(CFG)
  ) u_const (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .const_wr_i   (const_wr_i),
      .const_re_i   (const_re),
      .const_raddr_i(const_raddr),
      .q_o          (q_rdata),
      .qinv_o       (qinv_rdata),
      .r2_o         (r2_rdata),
      .half_o       (half_rdata),
      .seed_re_next_i   (seed_re_next),
      .seed_raddr_next_i(seed_raddr_next),
      .seed_o       (seed_rdata)
  );

  // ---------------------------------------------------------------------------
  // Chain job: A[w] = psi^brv(w*L) and B[u] = psi^brv(u) for one limb
  // ---------------------------------------------------------------------------
  // A table word is w = A[w] * B elementwise. A comes from its own multiplier,
  // B from the shared pool, where it goes ahead of the table words.

  /* verilator lint_off UNUSEDSIGNAL */  // the chain reads the prime fields only
  ntt_entry_t              chain_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [ WIDTH-1:0] chain_q_q;
  logic       [ WIDTH-1:0] chain_qinv_q;
  logic       [ WIDTH-1:0] chain_r2_q;
  logic       [ WIDTH-1:0] seed_q                                  [SEEDS];
  logic       [CHAIN_W-1:0] chain_words;  // A entries
  logic                    handoff;
  logic                    handoff_early;
  logic                    handed_q;  // the bulk of this job runs beside its A chain
  logic                    chain_end;
  logic                    a_behind;     // the next A word of the bulk is not yet written
  logic                    a_port_bulk;  // the bulk reads the A RAM of the chain
  logic                    chain_take;

  assign chain_entry = entry_i[chain_ptr_q[NTT_QUEUE_W-1:0]];
  assign chain_take  = (chain_state_q == CHAIN_IDLE) && (chain_ptr_q != tail_i);
  assign chain_words = CHAIN_W'(32'd1 << (chain_log_n_q - 5'(LOG_L)));

  // A chain
  logic              a_par_q;  // A RAM of the chain job
  logic [CHAIN_W-1:0] a_issue_q;
  logic [CHAIN_W-1:0] a_written_q;
  logic              a_read_valid_q;
  logic              a_read_first_q;
  logic [       3:0] a_read_seed_q;
  logic [CHAIN_W-1:0] a_top;
  logic [CHAIN_W-1:0] a_source;
  logic              a_fire;
  logic [       3:0] a_seed_index;
  logic              a_mul_valid;
  logic [ WIDTH-1:0] a_mul_a;
  logic [ WIDTH-1:0] a_mul_b;
  logic              a_res_valid;
  logic [ WIDTH-1:0] a_res;
  logic [ WIDTH-1:0] a_chain_rdata;

  always_comb begin
    a_top = '0;
    for (int unsigned bit_index = 0; bit_index < CHAIN_W; bit_index++) begin
      if (a_issue_q[bit_index]) begin
        a_top = CHAIN_W'(32'd1 << bit_index);
      end
    end
    a_source     = a_issue_q - a_top;
    a_seed_index = '0;
    for (int unsigned bit_index = 0; bit_index < CHAIN_W; bit_index++) begin
      if (a_issue_q[bit_index]) begin
        a_seed_index = 4'(chain_log_n_q - 5'(LOG_L) - 5'd1 - 5'(bit_index));
      end
    end
    a_fire = (chain_state_q == CHAIN_RUN) && (a_issue_q < chain_words)
           && ((a_issue_q == '0) || ((a_source < a_written_q) && seed_valid_q[a_seed_index]
                                     && !a_port_bulk));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_read_valid_q <= 1'b0;
    end else begin
      a_read_valid_q <= a_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    a_read_first_q <= (a_issue_q == '0);
    a_read_seed_q  <= a_seed_index;
  end

  assign a_mul_valid = a_read_valid_q;
  assign a_mul_a     = a_read_first_q ? chain_r2_q : a_chain_rdata;
  assign a_mul_b     = a_read_first_q ? WIDTH'(1) : seed_q[a_read_seed_q];

  rp_twf_mul #(
      .WIDTH(WIDTH),
      .COUNT(1)
  ) u_chain_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(a_mul_valid),
      .q_i    (chain_q_q),
      .qinv_i (chain_qinv_q),
      .b_i    (a_mul_b),
      .a_i    (a_mul_a),
      .valid_o(a_res_valid),
      .p_o    (a_res)
  );

  // B chain on the pool
  logic                        pool_b_res;
  logic [      2:0]            pool_log_count;
  logic [LANES-1:0][WIDTH-1:0] b_next_q;
  logic [LANES-1:0][WIDTH-1:0] b_cur_q;
  logic [  LOG_L:0]            b_produced_q;
  logic [      2:0]            b_level_q;
  logic [LOG_L-1:0]            b_chunk_q;
  logic                        b_fire;
  logic [  LOG_L:0]            b_level_size;
  logic [LOG_L-1:0]            b_chunks;
  logic [  LOG_L:0]            b_dest;
  logic [      2:0]            b_log_count;

  always_comb begin
    b_level_size = (LOG_L + 1)'(1) << b_level_q;
    b_chunks = (32'(b_level_q) > LOG_K) ? LOG_L'(1) << (32'(b_level_q) - LOG_K) : LOG_L'(1);
    b_log_count = (32'(b_level_q) > LOG_K) ? 3'(LOG_K) : b_level_q;
    b_dest = b_level_size + ((LOG_L + 1)'(b_chunk_q) << LOG_K);
    b_fire       = (chain_state_q == CHAIN_RUN) && (32'(b_level_q) < LOG_L)
                 && (b_produced_q >= b_level_size)
                 && seed_valid_q[4'(chain_log_n_q - 5'd1 - 5'(b_level_q))];
  end

  // chain control
  assign chain_end = (a_written_q == chain_words) && (b_produced_q == (LOG_L + 1)'(LANES));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_state_q <= CHAIN_IDLE;
      handed_q      <= 1'b0;
      chain_ptr_q   <= '0;
      fetch_count_q <= '0;
      a_par_q       <= 1'b0;
      a_issue_q     <= '0;
      a_written_q   <= '0;
      b_produced_q  <= '0;
      b_level_q     <= '0;
      b_chunk_q     <= '0;
    end else begin
      unique case (chain_state_q)
        CHAIN_IDLE: begin
          if (chain_ptr_q != tail_i) begin
            if (chain_entry.skip) begin
              chain_ptr_q <= chain_ptr_q + 1'b1;
            end else begin
              chain_state_q <= CHAIN_FETCH;
              fetch_count_q <= '0;
            end
          end
        end
        CHAIN_FETCH: begin
          fetch_count_q <= fetch_count_q + 5'd1;
          if (fetch_count_q == 5'd1) begin
            chain_state_q <= CHAIN_RUN;
            a_issue_q     <= '0;
            a_written_q   <= '0;
            b_produced_q  <= (LOG_L + 1)'(1);
            b_level_q     <= '0;
            b_chunk_q     <= '0;
          end
        end
        CHAIN_RUN: begin
          if (a_fire) begin
            a_issue_q <= a_issue_q + 1'b1;
          end
          if (a_res_valid) begin
            a_written_q <= a_written_q + 1'b1;
          end
          if (b_fire) begin
            if (b_chunk_q == b_chunks - 1'b1) begin
              b_chunk_q <= '0;
              b_level_q <= b_level_q + 3'd1;
            end else begin
              b_chunk_q <= b_chunk_q + 1'b1;
            end
          end
          if (pool_b_res) begin
            b_produced_q <= b_produced_q + ((LOG_L + 1)'(1) << pool_log_count);
          end
          if (handoff) begin
            chain_ptr_q <= chain_ptr_q + 1'b1;
          end
          if (chain_end && (handed_q || handoff)) begin
            chain_state_q <= CHAIN_IDLE;
            handed_q      <= 1'b0;
            a_par_q       <= !a_par_q;
          end else if (chain_end) begin
            chain_state_q <= CHAIN_DONE;
          end else if (handoff) begin
            handed_q <= 1'b1;
          end
        end
        CHAIN_DONE: begin
          if (handoff) begin
            chain_state_q <= CHAIN_IDLE;
            chain_ptr_q   <= chain_ptr_q + 1'b1;
            a_par_q       <= !a_par_q;
          end
        end
        default: chain_state_q <= CHAIN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (chain_take) begin
      chain_set_q   <= chain_entry.set;
      chain_prime_q <= chain_entry.prime;
      chain_log_n_q <= chain_entry.log_n;
      chain_layout  <= LAYOUTS[chain_entry.log_n];
      chain_inv_q   <= chain_entry.inv;
    end
    if ((chain_state_q == CHAIN_FETCH) && (fetch_count_q == 5'd1)) begin
      chain_q_q    <= q_rdata;
      chain_qinv_q <= qinv_rdata;
      chain_r2_q   <= r2_rdata;
    end
  end

  rp_twf_seed #(
      .CFG(CFG)
  ) u_seed (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .take_i           (chain_take),
      .entry_i          (chain_entry),
      .set_i            (chain_set_q),
      .prime_i          (chain_prime_q),
      .inv_i            (chain_inv_q),
      .seed_re_next_o   (seed_re_next),
      .seed_raddr_next_o(seed_raddr_next),
      .seed_rdata_i     (seed_rdata),
      .seed_o           (seed_q),
      .seed_valid_o     (seed_valid_q)
  );

  // ---------------------------------------------------------------------------
  // Multiplier pool
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic             chain;       // B entry, else a table word chunk
    logic [LOG_L:0]   dest;        // first B entry
    logic [2:0]       log_count;
    logic [2:0]       level;
    logic             seed_entry;  // entry 2^level is the seed itself (forward, B[0] = R)
    logic [LOG_L-1:0] chunk;       // chunk of the table word
  } pool_tag_t;

  // bulk state
  typedef enum logic [1:0] {
    BULK_IDLE,
    BULK_RUN,
    BULK_DRAIN
  } bulk_state_e;

  bulk_state_e                         bulk_state_q;
  ntt_qptr_t                           bulk_ptr_q;
  logic        [ WIDTH-1:0]            bulk_q_q;
  logic        [ WIDTH-1:0]            bulk_qinv_q;
  logic        [RING_W-1:0]            bulk_words_q;  // table words of the limb
  logic                                bulk_par_q;
  logic        [RING_W-1:0]            bulk_word_q;  // word being issued
  logic        [ LOG_G-1:0]            bulk_chunk_q;
  logic        [RING_W-1:0]            bulk_done_q;  // words written
  logic        [ WIDTH-1:0]            a_cur_q;
  logic        [ WIDTH-1:0]            a_next_q;
  logic                                a_cur_load_q;
  logic                                a_next_load_q;
  logic                                bulk_fire;
  logic                                bulk_a_re;
  logic                                bulk_a_next;
  logic        [   A_W-1:0]            bulk_a_raddr;
  logic        [ WIDTH-1:0]            a_bulk_rdata;
  logic                                ring_room;

  logic                                pool_valid;
  logic        [ WIDTH-1:0]            pool_q;
  logic        [ WIDTH-1:0]            pool_qinv;
  logic        [ WIDTH-1:0]            pool_b;
  logic        [  MULS-1:0][WIDTH-1:0] pool_a;
  pool_tag_t                           pool_tag;
  pool_tag_t                           pool_tag_q                               [MUL_LAT];
  logic                                pool_res_valid;
  logic        [  MULS-1:0][WIDTH-1:0] pool_res;

  // the first chunk of a word takes its ring word and reads the next A word
  assign bulk_fire = (bulk_state_q == BULK_RUN) && !b_fire && !a_cur_load_q
                   && ((bulk_chunk_q != '0) || (ring_room && !a_behind));

  always_comb begin
    pool_valid = b_fire || bulk_fire;
    pool_tag   = '0;
    if (b_fire) begin
      pool_q              = chain_q_q;
      pool_qinv           = chain_qinv_q;
      pool_b              = seed_q[4'(chain_log_n_q-5'd1-5'(b_level_q))];
      pool_a              = b_next_q[LOG_G'(b_chunk_q)*MULS+:MULS];
      pool_tag.chain      = 1'b1;
      pool_tag.dest       = b_dest;
      pool_tag.log_count  = b_log_count;
      pool_tag.level      = b_level_q;
      pool_tag.seed_entry = !chain_inv_q && (b_chunk_q == '0);
    end else begin
      pool_q         = bulk_q_q;
      pool_qinv      = bulk_qinv_q;
      pool_b         = a_cur_q;
      pool_a         = b_cur_q[bulk_chunk_q*MULS+:MULS];
      pool_tag.chunk = LOG_L'(bulk_chunk_q);
    end
  end

  always_ff @(posedge clk_i) begin
    pool_tag_q[0] <= pool_tag;
    for (int unsigned stage = 1; stage < MUL_LAT; stage++) begin
      pool_tag_q[stage] <= pool_tag_q[stage-1];
    end
  end

  rp_twf_mul #(
      .WIDTH(WIDTH),
      .COUNT(MULS)
  ) u_pool_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(pool_valid),
      .q_i    (pool_q),
      .qinv_i (pool_qinv),
      .b_i    (pool_b),
      .a_i    (pool_a),
      .valid_o(pool_res_valid),
      .p_o    (pool_res)
  );

  pool_tag_t pool_res_tag;
  assign pool_res_tag   = pool_tag_q[MUL_LAT-1];
  assign pool_b_res     = pool_res_valid && pool_res_tag.chain;
  assign pool_log_count = pool_res_tag.log_count;

  // B entries from the pool and from the chain multiplier
  always_ff @(posedge clk_i) begin
    if ((chain_state_q == CHAIN_FETCH) && (fetch_count_q == 5'd1) && chain_inv_q) begin
      b_next_q[0] <= half_rdata;
    end
    if ((chain_state_q == CHAIN_RUN) && a_res_valid && (a_written_q == '0) && !chain_inv_q) begin
      b_next_q[0] <= a_res;
    end
    if (pool_b_res) begin
      for (int unsigned entry = 0; entry < LANES; entry++) begin
        logic [LOG_L:0] mask;
        mask = ((LOG_L + 1)'(1) << pool_res_tag.log_count) - 1'b1;
        if (((LOG_L + 1)'(entry) & ~mask) == pool_res_tag.dest) begin
          if (pool_res_tag.seed_entry && ((LOG_L + 1)'(entry) == pool_res_tag.dest)) begin
            b_next_q[entry] <= seed_q[4'(chain_log_n_q-5'd1-5'(pool_res_tag.level))];
          end else begin
            b_next_q[entry] <= pool_res[LOG_K'((LOG_L+1)'(entry)&mask)];
          end
        end
      end
    end
    if (handoff) begin
      b_cur_q <= b_next_q;
    end
  end

  // ---------------------------------------------------------------------------
  // A RAMs, one per job in flight
  // ---------------------------------------------------------------------------

  logic [1:0]            a_re;
  logic [1:0][  A_W-1:0] a_raddr;
  logic [1:0][WIDTH-1:0] a_rdata;
  logic                  a_we;
  logic                  bulk_read_par;

  // the first read of a job goes out in the handoff cycle, before bulk_par_q moves
  assign bulk_read_par = (bulk_state_q == BULK_IDLE) ? a_par_q : bulk_par_q;
  assign a_we = (chain_state_q == CHAIN_RUN) && a_res_valid;

  for (genvar ram = 0; ram < 2; ram++) begin : g_a_ram
    assign a_re[ram]    = (a_fire && (a_par_q == 1'(ram)) && (a_issue_q != '0))
                        || (bulk_a_re && (bulk_read_par == 1'(ram)));
    assign a_raddr[ram] = (bulk_a_re && (bulk_read_par == 1'(ram))) ? bulk_a_raddr : A_W'(a_source);

    rp_ram_1r1w #(
        .DEPTH(A_DEPTH),
        .WIDTH(WIDTH)
    ) u_a_ram (
        .clk_i  (clk_i),
        .we_i   (a_we && (a_par_q == 1'(ram))),
        .waddr_i(A_W'(a_written_q)),
        .wdata_i(a_res),
        .re_i   (a_re[ram]),
        .raddr_i(a_raddr[ram]),
        .rdata_o(a_rdata[ram])
    );
  end

  assign a_chain_rdata = a_rdata[a_par_q];
  assign a_bulk_rdata  = a_rdata[bulk_par_q];

  // ---------------------------------------------------------------------------
  // Table ring
  // ---------------------------------------------------------------------------

  logic [RING_W-1:0] write_ptr;
  logic              word_we;
  logic [   A_W-1:0] walk_word;
  logic [   A_W-1:0] walk_first_word;

  // The bulk may start once B is complete and the A word of its first read is
  // written, while the chain still runs. It then reads A behind the chain.
  assign handoff_early = (chain_state_q == CHAIN_RUN) && !handed_q
                       && (b_produced_q == (LOG_L + 1)'(LANES)) && (a_written_q != '0)
                       && (CHAIN_W'(walk_first_word) < a_written_q);
  assign handoff = ((chain_state_q == CHAIN_DONE) || handoff_early) && (bulk_state_q == BULK_IDLE);

  rp_twf_ring #(
      .CFG   (CFG),
      .TILE_W(TILE_W)
  ) u_ring (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .entry_i    (entry_i),
      .released_i (released_i),
      .row_tile_i (row_tile_i),
      .row_first_i(row_first_i),
      .row_count_i(row_count_i),
      .chain_ptr_i(chain_ptr_q),
      .build_ptr_i(bulk_ptr_q),
      .handoff_i  (handoff),
      .take_i     (bulk_fire && (bulk_chunk_q == '0)),
      .word_we_i  (word_we),
      .room_o     (ring_room),
      .write_ptr_o(write_ptr),
      .base_o     (base_o),
      .free_ptr_o (free_ptr_o)
  );

  // ---------------------------------------------------------------------------
  // Walk of the limb table: the A word of each table word in ring order
  // ---------------------------------------------------------------------------

  rp_twf_walk #(
      .CFG   (CFG),
      .TILE_W(TILE_W)
  ) u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .handoff_i   (handoff),
      .step_i      (bulk_a_next),
      .log_n_i     (chain_log_n_q),
      .inv_i       (chain_inv_q),
      .layout_i    (chain_layout),
      .word_o      (walk_word),
      .first_word_o(walk_first_word)
  );

  // ---------------------------------------------------------------------------
  // Table words: word w = A[w] * B
  // ---------------------------------------------------------------------------

  logic [ LANES-1:0][WIDTH-1:0] word_q;
  logic [ LANES-1:0][WIDTH-1:0] word_full;
  logic                         last_chunk;
  ntt_qptr_t                    build_ptr_q;
  logic [RING_W-1:0]            build_words_q;

  assign last_chunk   = (bulk_chunk_q == LOG_G'(GROUPS - 1));
  assign bulk_a_next  = bulk_fire && (bulk_chunk_q == '0) && (bulk_word_q + 1'b1 < bulk_words_q);
  assign bulk_a_re    = ((bulk_state_q == BULK_IDLE) && handoff) || bulk_a_next;
  assign a_behind     = handed_q && (bulk_word_q + 1'b1 < bulk_words_q)
                      && (CHAIN_W'(walk_word) >= a_written_q);
  assign a_port_bulk  = bulk_a_re && (bulk_read_par == a_par_q);
  assign bulk_a_raddr = ((bulk_state_q == BULK_IDLE) && handoff) ? walk_first_word : walk_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bulk_state_q  <= BULK_IDLE;
      bulk_ptr_q    <= '0;
      bulk_word_q   <= '0;
      bulk_chunk_q  <= '0;
      bulk_done_q   <= '0;
      bulk_par_q    <= 1'b0;
      a_cur_load_q  <= 1'b0;
      a_next_load_q <= 1'b0;
      build_ptr_q   <= '0;
      build_words_q <= '0;
    end else begin
      a_cur_load_q  <= 1'b0;
      a_next_load_q <= bulk_a_re && (bulk_state_q != BULK_IDLE);
      unique case (bulk_state_q)
        BULK_IDLE: begin
          if (handoff) begin
            bulk_state_q <= BULK_RUN;
            bulk_ptr_q   <= chain_ptr_q;
            bulk_par_q   <= a_par_q;
            bulk_word_q  <= '0;
            bulk_chunk_q <= '0;
            bulk_done_q  <= '0;
            a_cur_load_q <= 1'b1;
          end
        end
        BULK_RUN: begin
          if (bulk_fire) begin
            bulk_chunk_q <= bulk_chunk_q + 1'b1;
            if (last_chunk) begin
              bulk_word_q <= bulk_word_q + 1'b1;
              if (bulk_word_q + 1'b1 == bulk_words_q) begin
                bulk_state_q <= BULK_DRAIN;
              end
            end
          end
        end
        BULK_DRAIN: begin
          if (bulk_done_q == bulk_words_q) begin
            bulk_state_q <= BULK_IDLE;
            bulk_ptr_q   <= bulk_ptr_q + 1'b1;
            bulk_done_q  <= '0;
          end
        end
        default: bulk_state_q <= BULK_IDLE;
      endcase
      if (word_we) begin
        bulk_done_q <= bulk_done_q + 1'b1;
      end

      // A cycle behind the count, so that a word is never read in its write
      // cycle. An idle bulk reports the chain's entry, because the chain passes
      // skipped entries without a build. Held at the last build, the pointer
      // falls a whole queue behind after 16 skips and later limbs look built.
      build_ptr_q   <= (bulk_state_q == BULK_IDLE) ? chain_ptr_q : bulk_ptr_q;
      build_words_q <= (bulk_state_q == BULK_IDLE) ? '0 : bulk_done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (handoff) begin
      bulk_q_q     <= chain_q_q;
      bulk_qinv_q  <= chain_qinv_q;
      bulk_words_q <= RING_W'(chain_layout.limb_words);
    end
    if (a_cur_load_q) begin
      a_cur_q <= a_bulk_rdata;
    end
    if (a_next_load_q) begin
      a_next_q <= a_bulk_rdata;
    end
    // with two chunks a word, the next A arrives in the cycle it is needed
    if (bulk_fire && last_chunk) begin
      a_cur_q <= a_next_load_q ? a_bulk_rdata : a_next_q;
    end
  end

  // assemble a word from its chunks as they leave the pool
  always_comb begin
    word_full = word_q;
    word_full[pool_res_tag.chunk[LOG_G-1:0]*MULS+:MULS] = pool_res;
  end

  assign word_we = pool_res_valid && !pool_res_tag.chain
                 && (pool_res_tag.chunk[LOG_G-1:0] == LOG_G'(GROUPS - 1));

  always_ff @(posedge clk_i) begin
    if (pool_res_valid && !pool_res_tag.chain) begin
      word_q <= word_full;
    end
  end

  assign build_ptr_o   = build_ptr_q;
  assign build_words_o = build_words_q;

  // ---------------------------------------------------------------------------
  // Table RAM and lane distribution
  // ---------------------------------------------------------------------------
  // A word is written from word_q in the cycle after word_we.

  rp_twf_spread #(
      .CFG(CFG)
  ) u_spread (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .we_i     (word_we),
      .waddr_i  (write_ptr),
      .wdata_i  (word_q),
      .re_i     (tw_re_i),
      .raddr_i  (tw_addr_i),
      .offset_i (tw_offset_i),
      .mask_i   (tw_mask_i),
      .shift_i  (tw_shift_i),
      .twiddle_o(tw_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ram_ports_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bulk_state_q != BULK_IDLE) && (chain_state_q == CHAIN_RUN) && !handed_q
    |-> (bulk_par_q != a_par_q));
  a_ram_one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(a_fire && (a_issue_q != '0) && a_port_bulk));
  a_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bulk_a_re && (chain_state_q == CHAIN_RUN) && (bulk_read_par == a_par_q)
    |-> (CHAIN_W'(bulk_a_raddr) < a_written_q));
  handed_chain_on_bulk_ram :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handed_q |-> (chain_state_q == CHAIN_RUN) && (b_produced_q == (LOG_L + 1)'(LANES))
                 && ((bulk_state_q == BULK_IDLE) || (bulk_par_q == a_par_q)));
  chain_results_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_res_valid |-> (chain_state_q == CHAIN_RUN));
  pool_b_results_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pool_b_res |-> (chain_state_q == CHAIN_RUN));
  word_writes_in_bulk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_we |-> (bulk_state_q != BULK_IDLE) && (bulk_done_q < bulk_words_q));
  build_within_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (tail_i - build_ptr_q) <= ntt_qptr_t'(NTT_QUEUE));
  ring_words_written_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_we |-> (32'(write_ptr) == (32'(base_o[bulk_ptr_q[NTT_QUEUE_W-1:0]]) + 32'(bulk_done_q))
                                     % RING));
`endif

endmodule
