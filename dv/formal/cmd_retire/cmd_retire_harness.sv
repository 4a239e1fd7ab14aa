// =============================================================================
// cmd_retire_harness.sv : order and status checks of retirement
// =============================================================================

module cmd_retire_harness
  import rp_pkg::*;
  import rp_cmd_pkg::*;
(
    input logic                        clk,
    input rp_ring_cfg_t                ring,
    input logic         [        63:0] cycle,
    input logic                        rec_write,
    input logic         [RP_CTX_W-1:0] rec_ctx,
    input rp_cmd_rec_t                 rec,
    input logic         [  RP_CTX-1:0] complete,
    input rp_err_code_e [  RP_CTX-1:0] error,
    input rp_invalid_e  [  RP_CTX-1:0] detail,
    input logic         [  RP_CTX-1:0] tainted,
    input rp_mwr_rsp_t                 cpl_wr_rsp,
    input logic                        fetch_busy,
    input logic                        fetch_error,
    input logic         [        31:0] fetch_err_index,
    input logic         [         3:0] in_flight,
    input logic                        dma_idle
);

  localparam int unsigned SLOTS = RP_AXI_DATA_W / 128;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  logic rst_n;
  logic started_q = 1'b0;

  assign rst_n = started_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  rp_mwr_req_t                   cpl_wr_req;
  logic                          free;
  logic           [RP_CTX_W-1:0] free_ctx;
  rp_cmd_poison_t                poison;
  logic           [        31:0] retired;
  rp_cmd_status_t                status;

  rp_cmd_retire u_retire (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ring_i           (ring),
      .cycle_i          (cycle),
      .rec_write_i      (rec_write),
      .rec_ctx_i        (rec_ctx),
      .rec_i            (rec),
      .complete_i       (complete),
      .error_i          (error),
      .detail_i         (detail),
      .tainted_i        (tainted),
      .cpl_wr_req_o     (cpl_wr_req),
      .cpl_wr_rsp_i     (cpl_wr_rsp),
      .free_o           (free),
      .free_ctx_o       (free_ctx),
      .poison_o         (poison),
      .retired_o        (retired),
      .fetch_busy_i     (fetch_busy),
      .fetch_error_i    (fetch_error),
      .fetch_err_index_i(fetch_err_index),
      .in_flight_i      (in_flight),
      .dma_idle_i       (dma_idle),
      .status_o         (status)
  );

  // ---------------------------------------------------------------------------
  // Contexts in flight
  // ---------------------------------------------------------------------------

  logic        [  RP_CTX-1:0] busy_q;
  logic        [RP_CTX_W-1:0] alloc_q;
  logic        [RP_CTX_W-1:0] oldest_q;
  logic        [        31:0] freed_q;
  logic        [        31:0] answered_q;
  logic        [         5:0] awaiting_q;
  logic        [  RP_CTX-1:0] complete_q;
  logic                       tainted_q;
  logic        [RP_CTX_W-1:0] last_oldest_q;
  rp_cmd_rec_t [  RP_CTX-1:0] rec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= '0;
      alloc_q       <= '0;
      oldest_q      <= '0;
      freed_q       <= '0;
      answered_q    <= '0;
      awaiting_q    <= '0;
      complete_q    <= '0;
      tainted_q     <= 1'b0;
      last_oldest_q <= '0;
    end else begin
      if (rec_write) begin
        busy_q[rec_ctx] <= 1'b1;
        alloc_q         <= alloc_q + 1'b1;
      end
      if (free) begin
        busy_q[free_ctx] <= 1'b0;
        oldest_q         <= oldest_q + 1'b1;
        freed_q          <= freed_q + 1'b1;
      end
      if (cpl_wr_rsp.done) begin
        answered_q <= answered_q + 1'b1;
      end
      awaiting_q    <= awaiting_q + 6'(free) - 6'(cpl_wr_rsp.done);
      complete_q    <= complete & ~(free ? (RP_CTX'(1) << free_ctx) : '0);
      tainted_q     <= tainted[oldest_q];
      last_oldest_q <= oldest_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_write) begin
      rec_q[rec_ctx] <= rec;
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbour rules
  // ---------------------------------------------------------------------------

  // The scoreboard allocates contexts in ring order. A context completes from
  // the cycle after its issue and stays complete until it frees. Its taint is
  // final once every older context has freed, and the write port answers
  // only writes it has taken.
  always_comb begin
    if (rst_n) begin
      if (rec_write) begin
        assume (rec_ctx == alloc_q && !busy_q[rec_ctx]);
      end
      assume ((complete & ~busy_q) == '0);
      assume ((complete_q & ~complete) == '0);
      if (busy_q[oldest_q] && last_oldest_q == oldest_q) begin
        assume (tainted[oldest_q] == tainted_q);
      end
      if (cpl_wr_rsp.done) begin
        assume (awaiting_q != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record on the write port
  // ---------------------------------------------------------------------------

  rp_cpl_t           record;
  logic        [1:0] slot;
  rp_cmd_rec_t       expected;
  logic              failed;

  always_comb begin
    slot = '0;
    for (int index = 0; index < SLOTS; index++) begin
      if (cpl_wr_req.strb[index*16]) begin
        slot = 2'(index);
      end
    end
    record   = rp_cpl_t'(cpl_wr_req.data[slot*128+:128]);
    expected = rec_q[oldest_q];
    failed   = !expected.runs ? (expected.status != ST_OK) : tainted[oldest_q];
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      // bookkeeping agrees with the reference
      assert (u_retire.oldest_q == oldest_q);
      assert (u_retire.sequence_q + 32'(u_retire.advance_q) == freed_q);
      assert (retired == answered_q - 32'(u_retire.response_done_q));
      // past RETIRE_WAIT, encoded 0
      if (2'(u_retire.state_q) != 2'd0) begin
        assert (complete[oldest_q]);
        assert (!u_retire.advance_q);
      end
      for (int ctx = 0; ctx < RP_CTX; ctx++) begin
        if (busy_q[ctx]) begin
          assert (u_retire.u_records.mem_q[ctx] == rec_q[ctx]);
        end
      end

      // the oldest context retires, once, when complete
      if (free) begin
        assert (free_ctx == oldest_q);
        assert (busy_q[free_ctx]);
        assert (complete[free_ctx]);
      end

      // its record carries its ring sequence and its own fields
      if (cpl_wr_req.valid) begin
        assert (busy_q[oldest_q] && complete[oldest_q]);
        assert (cpl_wr_req.strb == (RP_AXI_STRB_W'(16'hffff) << (slot * 16)));
        assert (record.seq == freed_q);
        assert (record.opcode == expected.opcode);
        assert (record.dst == expected.dst);
        assert (record.start_cycle == expected.start_cycle);

        // a poisoned or failed command never retires OK, nor clears poison
        if (failed) begin
          assert (record.status != 8'(ST_OK));
          assert (poison.clear_mask == '0);
        end
        if (expected.runs && tainted[oldest_q]) begin
          assert (record.status == 8'(ST_POISONED));
        end
      end
    end
  end

endmodule
