// =============================================================================
// rp_prng.sv : key generator, SHAKE128 streams into the key window
// =============================================================================

module rp_prng
  import rp_pkg::*;
#(
  parameter rp_cfg_t CFG        = RP_CFG_W64_FULL,
  parameter type     spad_req_t = logic,
  parameter type     spad_rsp_t = logic
) (
  input  logic              clk_i,
  /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
  input  logic              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  rp_const_wr_t      const_wr_i,
  input  logic              uop_valid_i,
  input  rp_stream_uop_t    uop_i,
  output logic              uop_ready_o,
  input  rp_credit_t        credit_i,
  input  logic [RP_CTX-1:0] abort_i,
  output rp_done_t          done_o,
  output rp_err_t           err_o,
  output spad_req_t         spad_req_o,
  input  spad_rsp_t         spad_rsp_i,
  output logic              busy_o
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned WIDTH = CFG.word_bits;
  localparam int unsigned CORES = CFG.prng_cores;
  localparam int unsigned SLOTS = 2 * CORES;
  localparam int unsigned SEQ_W = 7;
  localparam int unsigned RATE_BITS = 1344;
  localparam int unsigned CHUNK = RP_PRNG_CHUNK;

  // A W32 stream fills a chunk about 5 % faster than the 64-byte target
  // empties it, so only those builds give every stream a second chunk buffer.
  localparam bit HOLD = (WIDTH == 32);
  localparam int unsigned CHUNKS_HELD = HOLD ? 2 * SLOTS : SLOTS;

  typedef logic [WIDTH-1:0] word_t;

  if (CORES < 1 || CORES > 6) begin : g_cores_check
    $error("rp_prng: prng_cores must be 1 to 6");
  end

  // ---------------------------------------------------------------------------
  // Stream order
  // ---------------------------------------------------------------------------

  logic                  job_valid;
  logic                  job_ready;
  logic [     SEQ_W-1:0] job_seq;
  logic [           7:0] job_digit;
  logic [           7:0] job_limb;
  logic [          31:0] job_chunk;
  logic [         255:0] job_seed;
  word_t                 job_prime;
  word_t                 job_mask;
  logic                  start;
  logic                  clear;
  logic [  RP_CTX_W-1:0] ctx;
  logic [RP_LOG_N_W-1:0] log_n;
  logic [           7:0] window;
  logic [  RP_ROW_W-1:0] window_row;
  logic                  written;
  logic                  pending;

  // The abort of a context reaches the state of every core, so it is taken
  // from a register; a stream may stop a cycle later.
  logic [RP_CTX-1:0] abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= abort_i;
    end
  end

  rp_prng_seq #(
    .CFG  (CFG),
    .SEQ_W(SEQ_W)
  ) u_seq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .const_wr_i  (const_wr_i),
    .uop_valid_i (uop_valid_i),
    .uop_i       (uop_i),
    .uop_ready_o (uop_ready_o),
    .credit_i    (credit_i),
    .abort_i     (abort_q),
    .job_valid_o (job_valid),
    .job_ready_i (job_ready),
    .job_seq_o   (job_seq),
    .job_digit_o (job_digit),
    .job_limb_o  (job_limb),
    .job_chunk_o (job_chunk),
    .job_seed_o  (job_seed),
    .job_prime_o (job_prime),
    .job_mask_o  (job_mask),
    .start_o     (start),
    .clear_o     (clear),
    .ctx_o       (ctx),
    .log_n_o     (log_n),
    .window_o    (window),
    .window_row_o(window_row),
    .written_i   (written),
    .pending_i   (pending),
    .done_o      (done_o),
    .busy_o      (busy_o)
  );

  assign err_o = '0;

  // ---------------------------------------------------------------------------
  // Absorb
  // ---------------------------------------------------------------------------

  // seed, digit, key limb and chunk index (38 bytes), then the SHAKE padding
  logic [1599:0] absorbed;

  always_comb begin
    absorbed                 = '0;
    absorbed[255:0]          = job_seed;
    absorbed[263:256]        = job_digit;
    absorbed[271:264]        = job_limb;
    absorbed[303:272]        = job_chunk;
    absorbed[311:304]        = 8'h1f;
    absorbed[RATE_BITS-1-:8] = 8'h80;
  end

  // ---------------------------------------------------------------------------
  // Cores and samplers
  // ---------------------------------------------------------------------------

  logic [SLOTS-1:0]                   boundary;
  logic [SLOTS-1:0]                   free;
  logic [SLOTS-1:0]                   load;
  logic [SLOTS-1:0]                   full;
  logic [SLOTS-1:0][rp_clog2(CHUNK+1)-1:0] fill;
  logic [SLOTS-1:0]                   release_slot;
  logic [SLOTS-1:0][SEQ_W-1:0]        seq;
  logic [SLOTS-1:0][CHUNK-1:0][WIDTH-1:0] chunk;
  logic [CORES-1:0][1599:0]           core_state;
  logic [CORES-1:0]                   core_boundary;
  logic [CORES-1:0]                   core_stream;

  // The cores run two cycles apart, so at most one stream is at its boundary
  // in a cycle, and with six cores exactly one. That stream takes the job if
  // it is free.
  assign load      = job_valid ? (boundary & free) : '0;
  assign job_ready = |load;

  for (genvar core = 0; core < CORES; core++) begin : g_core
    rp_prng_core #(
      .PHASE(core)
    ) u_core (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .load_i    (|load[2*core+:2]),
      .absorbed_i(absorbed),
      .boundary_o(core_boundary[core]),
      .stream_o  (core_stream[core]),
      .state_o   (core_state[core])
    );

    assign boundary[2*core]   = core_boundary[core] && !core_stream[core];
    assign boundary[2*core+1] = core_boundary[core] && core_stream[core];

    for (genvar stream = 0; stream < 2; stream++) begin : g_stream
      rp_prng_sampler #(
        .CFG  (CFG),
        .SEQ_W(SEQ_W),
        .HOLD (HOLD)
      ) u_sampler (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (clear),
        .boundary_i(boundary[2*core+stream]),
        .block_i   (core_state[core][RATE_BITS-1:0]),
        .load_i    (load[2*core+stream]),
        .prime_i   (job_prime),
        .mask_i    (job_mask),
        .seq_i     (job_seq),
        .release_i (release_slot[2*core+stream]),
        .free_o    (free[2*core+stream]),
        .full_o    (full[2*core+stream]),
        .fill_o    (fill[2*core+stream]),
        .seq_o     (seq[2*core+stream]),
        .chunk_o   (chunk[2*core+stream])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Reorder and writer
  // ---------------------------------------------------------------------------

  rp_prng_writer #(
    .CFG       (CFG),
    .SLOTS     (SLOTS),
    .SEQ_W     (SEQ_W),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t)
  ) u_writer (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (start),
    .clear_i     (clear),
    .ctx_i       (ctx),
    .log_n_i     (log_n),
    .window_i    (window),
    .window_row_i(window_row),
    .full_i      (full),
    .fill_i      (fill),
    .seq_i       (seq),
    .chunk_i     (chunk),
    .release_o   (release_slot),
    .spad_req_o  (spad_req_o),
    .spad_rsp_i  (spad_rsp_i),
    .done_o      (written),
    .pending_o   (pending)
  );

`ifndef SYNTHESIS
  one_boundary_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (CORES == 6) ? $onehot(boundary) : $onehot0(boundary));

  one_load_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(load));

  // chunks waiting in the reorder stage never exceed the slots and their second buffers
  reorder_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (job_seq - u_writer.head_seq_q) <= SEQ_W'(CHUNKS_HELD));

  no_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !err_o.valid);
`endif

endmodule
