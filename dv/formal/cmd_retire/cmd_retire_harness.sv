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
    input logic         [  RP_CTX-1:0] settled,
    input rp_mwr_rsp_t                 cpl_wr_rsp,
    input logic                        fetch_busy,
    input logic                        fetch_error,
    input logic         [        31:0] fetch_err_index,
    input logic         [RP_CTX_COUNT_W-1:0] in_flight,
    input logic                        dma_idle
);

  localparam int unsigned CPL_SLOTS = RP_AXI_DATA_W / 128;
  localparam int unsigned SLOTS = 1 << RP_CMD_RETIRE_W;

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
  rp_cmd_alpha_t                 alpha;
  logic                          empty;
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
      .settled_i        (settled),
      .cpl_wr_req_o     (cpl_wr_req),
      .cpl_wr_rsp_i     (cpl_wr_rsp),
      .free_o           (free),
      .free_ctx_o       (free_ctx),
      .poison_o         (poison),
      .raised_i         ('0),
      .alpha_o          (alpha),
      .empty_o          (empty),
      .retired_o        (retired),
      .fetch_busy_i     (fetch_busy),
      .fetch_error_i    (fetch_error),
      .fetch_err_index_i(fetch_err_index),
      .in_flight_i      (in_flight),
      .dma_idle_i       (dma_idle),
      .status_o         (status)
  );

  // ---------------------------------------------------------------------------
  // Contexts and queue slots
  // ---------------------------------------------------------------------------

  logic            [                 RP_CTX-1:0] busy_q;
  logic            [RP_CMD_RETIRE_W-1:0]         slot_q          [RP_CTX];
  logic            [RP_CMD_RETIRE_W-1:0]         head_q;
  logic            [RP_CMD_RETIRE_W-1:0]         tail_q;
  logic            [  RP_CMD_RETIRE_W:0]         count_q;
  logic            [                  SLOTS-1:0] done_q;
  rp_cmd_rec_t                                   rec_q           [SLOTS];
  rp_cmd_outcome_t                               outcome_q       [SLOTS];
  logic            [                       31:0] taken_q;
  logic            [                       31:0] answered_q;
  logic            [                        5:0] awaiting_q;
  logic            [                 RP_CTX-1:0] complete_q;
  logic            [                 RP_CTX-1:0] settled_q;
  logic            [                 RP_CTX-1:0] tainted_q;
  rp_err_code_e    [                 RP_CTX-1:0] error_q;
  rp_invalid_e     [                 RP_CTX-1:0] detail_q;
  logic            [                  SLOTS-1:0] queued;
  logic                                          accept;

  assign accept = cpl_wr_req.valid && cpl_wr_rsp.ready;

  // slots from the head up to, not including, the tail
  always_comb begin
    for (int index = 0; index < SLOTS; index++) begin
      logic [RP_CMD_RETIRE_W-1:0] distance;
      distance      = RP_CMD_RETIRE_W'(index) - head_q;
      queued[index] = {1'b0, distance} < count_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= '0;
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      done_q     <= '0;
      taken_q    <= '0;
      answered_q <= '0;
      awaiting_q <= '0;
      complete_q <= '0;
      settled_q  <= '0;
    end else begin
      if (rec_write) begin
        busy_q[rec_ctx] <= 1'b1;
        done_q[tail_q]  <= 1'b0;
        tail_q          <= tail_q + 1'b1;
      end
      if (free) begin
        busy_q[free_ctx]         <= 1'b0;
        done_q[slot_q[free_ctx]] <= 1'b1;
      end
      if (accept) begin
        head_q  <= head_q + 1'b1;
        taken_q <= taken_q + 1'b1;
      end
      if (cpl_wr_rsp.done) begin
        answered_q <= answered_q + 1'b1;
      end
      count_q    <= count_q + (RP_CMD_RETIRE_W + 1)'(rec_write) - (RP_CMD_RETIRE_W + 1)'(accept);
      awaiting_q <= awaiting_q + 6'(accept) - 6'(cpl_wr_rsp.done);
      complete_q <= complete & ~(free ? (RP_CTX'(1) << free_ctx) : '0);
      settled_q  <= settled & busy_q & ~(free ? (RP_CTX'(1) << free_ctx) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rec_write) begin
      slot_q[rec_ctx] <= tail_q;
      rec_q[tail_q]   <= rec;
    end
    if (free) begin
      outcome_q[slot_q[free_ctx]] <= '{
          error: error[free_ctx],
          detail: detail[free_ctx],
          tainted: tainted[free_ctx]
      };
    end
    tainted_q <= tainted;
    error_q   <= error;
    detail_q  <= detail;
  end

  // ---------------------------------------------------------------------------
  // Neighbour rules
  // ---------------------------------------------------------------------------

  // The scoreboard issues into a free context, and the fetch window leaves a
  // queue slot for it (rp_cmd retire_room). A context completes from the cycle
  // after its issue and stays complete until it frees. Once it has no writer
  // left it stays so, and its taint is final. Its error and reason are final
  // once it is complete. The write port answers only writes it has taken.
  // Units report only the defined error codes.
  always_comb begin
    if (rst_n) begin
      for (int ctx = 0; ctx < RP_CTX; ctx++) begin
        assume (error[ctx] <= ERR_LINK);
      end
      if (rec_write) begin
        assume (!busy_q[rec_ctx]);
        assume (32'(count_q) < SLOTS);
      end
      assume ((complete & ~busy_q) == '0);
      assume ((complete_q & ~complete) == '0);
      assume ((settled_q & ~settled) == '0);
      for (int ctx = 0; ctx < RP_CTX; ctx++) begin
        if (settled_q[ctx]) begin
          assume (tainted[ctx] == tainted_q[ctx]);
        end
        if (complete_q[ctx]) begin
          assume (error[ctx] == error_q[ctx]);
          assume (detail[ctx] == detail_q[ctx]);
        end
      end
      if (cpl_wr_rsp.done) begin
        assume (awaiting_q != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record on the write port
  // ---------------------------------------------------------------------------

  rp_cpl_t                  record;
  logic            [   1:0] slot;
  rp_cmd_rec_t              expected;
  rp_cmd_outcome_t          outcome;
  logic                     failed;
  rp_cmd_rec_t              freed_rec;
  logic                     freed_failed;

  always_comb begin
    slot = '0;
    for (int index = 0; index < CPL_SLOTS; index++) begin
      if (cpl_wr_req.strb[index*16]) begin
        slot = 2'(index);
      end
    end
    record       = rp_cpl_t'(cpl_wr_req.data[slot*128+:128]);
    expected     = rec_q[head_q];
    outcome      = outcome_q[head_q];
    failed       = !expected.runs ? (expected.status != ST_OK) :
                   (outcome.tainted || outcome.error != ERR_NONE);
    freed_rec    = rec_q[slot_q[free_ctx]];
    freed_failed = tainted[free_ctx] || (error[free_ctx] != ERR_NONE);
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      // bookkeeping agrees with the reference
      assert (u_retire.head_q == head_q);
      assert (u_retire.tail_q == tail_q);
      assert (u_retire.count_q == count_q);
      assert (32'(count_q) <= SLOTS);
      assert ((tail_q - head_q) == count_q[RP_CMD_RETIRE_W-1:0]);
      assert (empty == (count_q == '0));
      assert (u_retire.sequence_q + 32'(u_retire.advance_q) == taken_q);
      assert (retired == answered_q - 32'(u_retire.response_done_q));
      for (int index = 0; index < SLOTS; index++) begin
        if (queued[index]) begin
          assert (u_retire.u_records.mem_q[index] == rec_q[index]);
          assert (u_retire.finished_q[index] == done_q[index]);
          if (done_q[index]) begin
            assert (u_retire.outcome_q[index] == outcome_q[index]);
            assert (outcome_q[index].error <= ERR_LINK);
          end
        end else begin
          assert (!u_retire.finished_q[index]);
        end
      end
      for (int ctx = 0; ctx < RP_CTX; ctx++) begin
        if (busy_q[ctx]) begin
          assert (u_retire.slot_q[ctx] == slot_q[ctx]);
          assert (queued[slot_q[ctx]] && !done_q[slot_q[ctx]]);
          assert (u_retire.update_q[ctx].runs == rec_q[slot_q[ctx]].runs);
          assert (u_retire.update_q[ctx].handle == rec_q[slot_q[ctx]].poison_handle);
          assert (u_retire.update_q[ctx].mask == rec_q[slot_q[ctx]].poison_mask);
          assert (u_retire.update_q[ctx].clear_on_ok == rec_q[slot_q[ctx]].clear_on_ok);
          assert (u_retire.update_q[ctx].poison_on_error == rec_q[slot_q[ctx]].poison_on_error);
          assert (u_retire.update_q[ctx].raises == rec_q[slot_q[ctx]].raises);
          for (int other = 0; other < RP_CTX; other++) begin
            if (other != ctx && busy_q[other]) begin
              assert (slot_q[other] != slot_q[ctx]);
            end
          end
        end
      end
      // past RETIRE_WAIT, encoded 0
      if (2'(u_retire.state_q) != 2'd0) begin
        assert (queued[head_q] && done_q[head_q]);
        assert (!u_retire.advance_q);
      end
      if (u_retire.release_q) begin
        assert (busy_q[u_retire.release_ctx_q]);
        assert (complete[u_retire.release_ctx_q] && settled[u_retire.release_ctx_q]);
      end

      // a context frees once, when complete and settled, and gives the handle
      // update of its own record for its outcome
      if (free) begin
        assert (busy_q[free_ctx]);
        assert (complete[free_ctx] && settled[free_ctx]);
        assert (poison.valid == (freed_rec.runs &&
                                 (freed_failed ? freed_rec.poison_on_error : freed_rec.clear_on_ok)));
        assert (poison.handle == freed_rec.poison_handle);
        assert (poison.set_mask == (freed_failed ? freed_rec.poison_mask : 3'b000));
        assert (poison.clear_mask == (freed_failed ? 3'b000 : freed_rec.poison_mask));
        assert (alpha.valid == freed_rec.raises);
        assert (!alpha.valid || alpha.handle == freed_rec.poison_handle);
      end else begin
        assert (!poison.valid);
        assert (!alpha.valid);
      end

      // the oldest command retires in ring order, with its sequence, its own
      // fields and the outcome it finished with
      if (cpl_wr_req.valid) begin
        assert (queued[head_q] && done_q[head_q]);
        assert (cpl_wr_req.strb == (RP_AXI_STRB_W'(16'hffff) << (slot * 16)));
        assert (record.seq == taken_q);
        assert (record.opcode == expected.opcode);
        assert (record.dst == expected.dst);
        assert (record.start_cycle == expected.start_cycle);
        if (failed) begin
          assert (record.status != 8'(ST_OK));
        end else begin
          assert (record.status == (expected.runs ? 8'(ST_OK) : 8'(expected.status)));
        end
        if (expected.runs && outcome.tainted) begin
          assert (record.status == 8'(ST_POISONED));
        end
      end
    end
  end

endmodule
