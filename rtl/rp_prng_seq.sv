// =============================================================================
// rp_prng_seq.sv : key stream order, credits, primes and events
// =============================================================================

module rp_prng_seq #(
  parameter rp_pkg::rp_cfg_t CFG   = rp_pkg::RP_CFG_W64_FULL,
  parameter int unsigned     SEQ_W = 7
) (
  input  logic                                    clk_i,
  /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
  input  logic                                    rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_off UNUSEDSIGNAL */  // the conversion fields and the context are for other stores
  input  rp_pkg::rp_const_wr_t                    const_wr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                    uop_valid_i,
  input  rp_pkg::rp_stream_uop_t                  uop_i,
  output logic                                    uop_ready_o,
  input  rp_pkg::rp_credit_t                      credit_i,
  input  logic [              rp_pkg::RP_CTX-1:0] abort_i,
  // chunk jobs
  output logic                                    job_valid_o,
  input  logic                                    job_ready_i,
  output logic [                       SEQ_W-1:0] job_seq_o,
  output logic [                             7:0] job_digit_o,
  output logic [                             7:0] job_limb_o,
  output logic [                            31:0] job_chunk_o,
  output logic [                           255:0] job_seed_o,
  output logic [               CFG.word_bits-1:0] job_prime_o,
  output logic [               CFG.word_bits-1:0] job_mask_o,
  // writer
  output logic                                    start_o,
  output logic                                    clear_o,
  output logic [            rp_pkg::RP_CTX_W-1:0] ctx_o,
  output logic [          rp_pkg::RP_LOG_N_W-1:0] log_n_o,
  output logic [                             7:0] window_o,
  output logic [            rp_pkg::RP_ROW_W-1:0] window_row_o,
  input  logic                                    written_i,
  input  logic                                    pending_i,
  output rp_pkg::rp_done_t                        done_o,
  output logic                                    busy_o
);

  import rp_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned WIDTH = CFG.word_bits;
  localparam int unsigned LIMB_W = rp_clog2(CFG.limbs_max);
  localparam int unsigned PRIME_DEPTH = CFG.sets * CFG.limbs_max;
  localparam int unsigned PRIME_AW = rp_clog2(PRIME_DEPTH);
  localparam int unsigned LOG_CHUNK = rp_clog2(RP_PRNG_CHUNK);
  localparam int unsigned COUNT_W = 2 * (RP_PRIME_W + 1);  // limb-digits of a stream
  localparam int unsigned CHUNK_W = RP_LOG_N_W + 12;
  localparam int unsigned PRIME_W = RP_PRIME_W + 1;

  typedef logic [WIDTH-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Prime store, every set
  // ---------------------------------------------------------------------------

  logic                we_q;
  logic [PRIME_AW-1:0] waddr_q;
  word_t               wdata_q;
  logic                prime_re;
  logic [PRIME_AW-1:0] prime_raddr;
  word_t               prime_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_q    <= 1'b0;
      waddr_q <= '0;
      wdata_q <= '0;
    end else begin
      we_q    <= const_wr_i.valid && (const_wr_i.index >= RP_TBL_IDX_W'(TBL_PRIME))
          && (const_wr_i.index < RP_TBL_IDX_W'(TBL_PRIME + CFG.limbs_max));
      waddr_q <= PRIME_AW'({const_wr_i.set, LIMB_W'(const_wr_i.index - RP_TBL_IDX_W'(TBL_PRIME))});
      wdata_q <= const_wr_i.data[WIDTH-1:0];
    end
  end

  rp_ram_1r1w #(
    .DEPTH(PRIME_DEPTH),
    .WIDTH(WIDTH)
  ) u_prime (
    .clk_i  (clk_i),
    .we_i   (we_q),
    .waddr_i(waddr_q),
    .wdata_i(wdata_q),
    .re_i   (prime_re),
    .raddr_i(prime_raddr),
    .rdata_o(prime_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stream state
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_READ,
    ST_LATCH,
    ST_ISSUE,
    ST_DRAIN,
    ST_FLUSH
  } state_e;

  state_e         state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the address fields belong to the streamed half
  rp_stream_uop_t uop_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           aborted;

  assign uop_ready_o = (state_q == ST_IDLE);
  assign aborted     = abort_i[uop_q.hdr.ctx];
  assign busy_o      = (state_q != ST_IDLE);

  // chunks of a limb-digit and events
  logic [  CHUNK_W-1:0] chunk_q;
  logic [  CHUNK_W-1:0] chunks_q;
  logic [  COUNT_W-1:0] total_q;
  logic [  COUNT_W-1:0] pulses_q;
  logic [    SEQ_W-1:0] seq_q;
  word_t                prime_q;
  word_t                mask_q;
  logic [          7:0] limb_q;

  // limb-digits
  logic                 walk_start;
  logic                 walk_skip;
  logic [    PRIME_W:0] positions;
  logic [  PRIME_W-1:0] digit;
  logic [    PRIME_W:0] position;
  logic                 chunk_last;
  logic                 digit_last;
  logic                 position_last;
  logic                 group_last;
  logic                 credit;
  logic                 spend;
  logic                 step;
  logic                 flush_pulse;
  /* verilator lint_off UNUSEDSIGNAL */  // a set holds limbs_max primes
  logic [  PRIME_W-1:0] prime_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 in_p;
  logic                 positions_empty;

  assign positions_empty = (uop_q.p_count == '0) && (uop_q.level == '0);

  assign chunk_last = (chunk_q == chunks_q - 1'b1);
  assign walk_start = (state_q == ST_SETUP);
  assign walk_skip  = aborted || (state_q == ST_FLUSH);
  assign positions  = (PRIME_W + 1)'(uop_q.p_count) + (PRIME_W + 1)'(uop_q.level);

  // position b below k is key limb L + b (P prime b), above it Q prime b - k
  assign in_p        = (position < (PRIME_W + 1)'(uop_q.p_count));
  assign prime_index = PRIME_W'(in_p ? (PRIME_W + 1)'(uop_q.q_count) + position
                                     : position - (PRIME_W + 1)'(uop_q.p_count));

  assign spend       = (state_q == ST_READ) && credit && !aborted;
  assign step        = (state_q == ST_ISSUE) && !aborted && job_ready_i && chunk_last;
  assign flush_pulse = (state_q == ST_FLUSH) && !pending_i && (pulses_q != total_q);

  assign prime_re    = spend;
  assign prime_raddr = PRIME_AW'({uop_q.set, LIMB_W'(prime_index)});

  rp_key_walk u_walk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (walk_start),
    .ctx_i          (uop_q.hdr.ctx),
    .digits_i       (uop_q.digits),
    .group_i        (uop_q.group),
    .positions_i    (positions),
    .window_i       (uop_q.window),
    .skip_i         (walk_skip),
    .spend_i        (spend),
    .step_i         (step),
    /* verilator lint_off PINCONNECTEMPTY */  // the state machine knows both
    .active_o       (),
    .skipping_o     (),
    /* verilator lint_on PINCONNECTEMPTY */
    .credit_o       (credit),
    .digit_o        (digit),
    .position_o     (position),
    .last_digit_o   (digit_last),
    .last_position_o(position_last),
    .last_group_o   (group_last),
    .credit_valid_i (credit_i.valid),
    .credit_ctx_i   (credit_i.ctx),
    .credit_count_i (credit_i.count)
  );

  // smear of the prime: every bit below its top bit
  function automatic word_t bit_mask(word_t value);
    word_t smeared;
    smeared = value;
    for (int unsigned shift = 1; shift < WIDTH; shift = shift * 2) begin
      smeared = smeared | (smeared >> shift);
    end
    return smeared;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      uop_q        <= '0;
      chunk_q      <= '0;
      chunks_q     <= '0;
      total_q      <= '0;
      pulses_q     <= '0;
      seq_q        <= '0;
      prime_q      <= '0;
      mask_q       <= '0;
      limb_q       <= '0;
    end else begin

      // events
      if (written_i || flush_pulse) begin
        pulses_q <= pulses_q + 1'b1;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (uop_valid_i) begin
            uop_q   <= uop_i;
            state_q <= ST_SETUP;
          end
        end

        ST_SETUP: begin
          total_q      <= COUNT_W'(uop_q.digits) * COUNT_W'(uop_q.p_count + uop_q.level);
          chunks_q     <= CHUNK_W'(1) << (uop_q.log_n - RP_LOG_N_W'(LOG_CHUNK));
          chunk_q      <= '0;
          pulses_q     <= '0;
          seq_q        <= '0;
          if (uop_q.hdr.skip || aborted || uop_q.digits == '0 || positions_empty) begin
            state_q <= ST_FLUSH;
          end else begin
            state_q <= ST_READ;
          end
        end

        ST_READ: begin
          if (aborted) begin
            state_q <= ST_FLUSH;
          end else if (spend) begin
            limb_q  <= 8'(in_p ? uop_q.key_level + position : position - uop_q.p_count);
            state_q <= ST_LATCH;
          end
        end

        ST_LATCH: begin
          prime_q <= prime_rdata;
          mask_q  <= bit_mask(prime_rdata);
          state_q <= aborted ? ST_FLUSH : ST_ISSUE;
        end

        ST_ISSUE: begin
          if (aborted) begin
            state_q <= ST_FLUSH;
          end else if (job_ready_i) begin
            seq_q   <= seq_q + 1'b1;
            chunk_q <= chunk_last ? '0 : chunk_q + 1'b1;
            if (chunk_last) begin
              state_q <= (digit_last && position_last && group_last) ? ST_DRAIN : ST_READ;
            end
          end
        end

        ST_DRAIN: begin
          if (aborted) begin
            state_q <= ST_FLUSH;
          end else if (pulses_q == total_q) begin
            state_q <= ST_IDLE;
          end
        end

        ST_FLUSH: begin
          if (!pending_i && pulses_q == total_q) begin
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign job_valid_o  = (state_q == ST_ISSUE) && !aborted;
  assign job_seq_o    = seq_q;
  assign job_digit_o  = 8'(digit);
  assign job_limb_o   = limb_q;
  assign job_chunk_o  = 32'(chunk_q);
  assign job_seed_o   = uop_q.seed;
  assign job_prime_o  = prime_q;
  assign job_mask_o   = mask_q;

  assign start_o      = (state_q == ST_SETUP);
  assign clear_o      = (state_q == ST_FLUSH);
  assign ctx_o        = uop_q.hdr.ctx;
  assign log_n_o      = uop_q.log_n;
  assign window_o     = uop_q.window;
  assign window_row_o = uop_q.window_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= '0;
    end else begin
      done_o.valid <= written_i || flush_pulse;
      done_o.ctx   <= uop_q.hdr.ctx;
    end
  end

`ifndef SYNTHESIS
  pulses_within_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q != ST_IDLE && state_q != ST_SETUP) |-> (pulses_q <= total_q));

  one_event_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(written_i && flush_pulse));

  written_only_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) written_i |-> (state_q != ST_IDLE));

  job_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (job_valid_o && !job_ready_i) |=> $stable(job_seq_o));
`endif

endmodule
