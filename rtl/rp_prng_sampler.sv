// =============================================================================
// rp_prng_sampler.sv : rejection sampling of one stream into its chunk
// =============================================================================

module rp_prng_sampler #(
  parameter rp_pkg::rp_cfg_t CFG   = rp_pkg::RP_CFG_W64_FULL,
  parameter int unsigned     SEQ_W = 7,
  parameter bit              HOLD  = 1'b0
) (
  input  logic                                                  clk_i,
  /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
  input  logic                                                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                                  clear_i,
  input  logic                                                  boundary_i,
  input  logic [                                       1343:0] block_i,
  input  logic                                                  load_i,
  input  logic [                                CFG.word_bits-1:0] prime_i,
  input  logic [                                CFG.word_bits-1:0] mask_i,
  input  logic [                                        SEQ_W-1:0] seq_i,
  input  logic                                                  release_i,
  output logic                                                  free_o,
  output logic                                                  full_o,
  output logic [         $clog2(rp_pkg::RP_PRNG_CHUNK+1)-1:0] fill_o,
  output logic [                                        SEQ_W-1:0] seq_o,
  output logic [rp_pkg::RP_PRNG_CHUNK-1:0][CFG.word_bits-1:0] chunk_o
);

  import rp_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned WIDTH = CFG.word_bits;
  localparam int unsigned BLOCK_WORDS = 1344 / WIDTH;
  localparam int unsigned SAMPLES = RP_BANK_BITS / WIDTH;  // words tested per cycle
  localparam int unsigned CHUNK = RP_PRNG_CHUNK;
  localparam int unsigned FILL_W = rp_clog2(CHUNK + 1);
  localparam int unsigned LEFT_W = rp_clog2(BLOCK_WORDS + 1);
  localparam int unsigned COUNT_W = rp_clog2(SAMPLES + 1);

  typedef logic [WIDTH-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------

  logic              running_q;
  logic [ SEQ_W-1:0] seq_q;
  word_t             prime_q;
  word_t             mask_q;
  logic [FILL_W-1:0] fill_q;
  logic              complete;
  logic              finish;
  logic [ SEQ_W-1:0] seq_out;

  logic [CHUNK-1:0][WIDTH-1:0] fill_chunk_q;
  logic [ FILL_W+1:0]          fill_sum;

  // complete as the last words are written, so that the stream is free at a
  // boundary that falls on that cycle
  assign complete = running_q && (fill_sum >= (FILL_W + 2)'(CHUNK));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      seq_q     <= '0;
      prime_q   <= '0;
      mask_q    <= '0;
    end else if (clear_i) begin
      running_q <= 1'b0;
    end else if (load_i) begin
      running_q <= 1'b1;
      seq_q     <= seq_i;
      prime_q   <= prime_i;
      mask_q    <= mask_i;
    end else if (finish) begin
      running_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Finished chunk
  // ---------------------------------------------------------------------------
  // With HOLD a finished chunk moves to a second buffer, so the stream takes
  // its next job at its next boundary instead of waiting until the writer
  // reaches the chunk. The move waits for an empty buffer and not for a release
  // in the same cycle, to keep the grant out of the enable of the buffer.
  // The writer is offered the held chunk, or else the one being filled with
  // its count of sampled words. A held chunk is always the older of the two.

  if (HOLD) begin : g_hold
    logic                        hold_full_q;
    logic                        moving_q;
    logic [ SEQ_W-1:0]           hold_seq_q;
    logic [CHUNK-1:0][WIDTH-1:0] hold_q;

    assign finish = complete && !hold_full_q;

    // The words of the finishing cycle are still being written, so the copy
    // follows a cycle later from the chunk buffer, which a new chunk does not
    // write before its first block. Meanwhile the chunk buffer is offered.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        moving_q <= 1'b0;
      end else begin
        moving_q <= finish;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_full_q <= 1'b0;
        hold_seq_q  <= '0;
      end else if (clear_i) begin
        hold_full_q <= 1'b0;
      end else if (finish) begin
        hold_full_q <= 1'b1;
        hold_seq_q  <= seq_q;
      end else if (release_i) begin
        hold_full_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (moving_q) begin
        hold_q <= fill_chunk_q;
      end
    end

    assign free_o  = !running_q || finish;
    assign full_o  = hold_full_q;
    assign seq_out = hold_full_q ? hold_seq_q : seq_q;
    assign chunk_o = (hold_full_q && !moving_q) ? hold_q : fill_chunk_q;
    assign fill_o  = hold_full_q ? FILL_W'(CHUNK) : (running_q ? fill_q : '0);
  end else begin : g_direct
    logic full_q;

    assign finish = complete;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        full_q <= 1'b0;
      end else if (clear_i) begin
        full_q <= 1'b0;
      end else if (finish) begin
        full_q <= 1'b1;
      end else if (release_i) begin
        full_q <= 1'b0;
      end
    end

    assign free_o  = !running_q && !full_q;
    assign full_o  = full_q;
    assign seq_out = seq_q;
    assign chunk_o = fill_chunk_q;
    assign fill_o  = (running_q || full_q) ? fill_q : '0;
  end

  assign seq_o = seq_out;

  // ---------------------------------------------------------------------------
  // Block buffer
  // ---------------------------------------------------------------------------

  // The next block arrives 12 cycles after the last one and is read in
  // ceil(BLOCK_WORDS / SAMPLES) = 11 cycles, so the buffer is always empty by then.
  logic [BLOCK_WORDS-1:0][WIDTH-1:0] block_q;
  logic [     LEFT_W-1:0]            left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else if (clear_i || load_i) begin
      left_q <= '0;
    end else if (boundary_i && running_q) begin
      left_q <= LEFT_W'(BLOCK_WORDS);
    end else if (left_q > LEFT_W'(SAMPLES)) begin
      left_q <= left_q - LEFT_W'(SAMPLES);
    end else begin
      left_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (boundary_i) begin
      block_q <= block_i[BLOCK_WORDS*WIDTH-1:0];
    end else begin
      block_q <= block_q >> (SAMPLES * WIDTH);
    end
  end

  // ---------------------------------------------------------------------------
  // Test against the prime
  // ---------------------------------------------------------------------------

  logic  [SAMPLES-1:0] accept_q;
  word_t [SAMPLES-1:0] sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= '0;
    end else if (clear_i || load_i) begin
      accept_q <= '0;
    end else begin
      for (int unsigned sample = 0; sample < SAMPLES; sample++) begin
        accept_q[sample] <= running_q && (LEFT_W'(sample) < left_q)
            && ((block_q[sample] & mask_q) < prime_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned sample = 0; sample < SAMPLES; sample++) begin
      sample_q[sample] <= block_q[sample] & mask_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk
  // ---------------------------------------------------------------------------

  logic [SAMPLES-1:0][FILL_W-1:0] place;
  logic [COUNT_W-1:0]             accepted;

  always_comb begin
    accepted = '0;
    for (int unsigned sample = 0; sample < SAMPLES; sample++) begin
      place[sample] = fill_q + FILL_W'(accepted);
      accepted      = accepted + COUNT_W'(accept_q[sample]);
    end
    fill_sum = (FILL_W + 2)'(fill_q) + (FILL_W + 2)'(accepted);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (clear_i || load_i) begin
      fill_q <= '0;
    end else if (fill_sum > (FILL_W + 2)'(CHUNK)) begin
      fill_q <= FILL_W'(CHUNK);
    end else begin
      fill_q <= FILL_W'(fill_sum);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned sample = 0; sample < SAMPLES; sample++) begin
      if (accept_q[sample] && place[sample] < FILL_W'(CHUNK)) begin
        fill_chunk_q[place[sample][FILL_W-2:0]] <= sample_q[sample];
      end
    end
  end

`ifndef SYNTHESIS
  load_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> (free_o && boundary_i));

  release_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> full_o);

  no_release_at_finish :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> !release_i);

  block_read_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (boundary_i && running_q && !clear_i) |-> (left_q == '0));

  // the words of the chunk offered to the writer stay put once sampled
  for (genvar word = 0; word < CHUNK; word++) begin : g_sampled
    sampled_word_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(fill_o) > word && !clear_i) |=>
        ((seq_o != $past(seq_o)) || (fill_o == '0) || $stable(chunk_o[word])));
  end

  fill_in_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q <= FILL_W'(CHUNK));
`endif

endmodule
