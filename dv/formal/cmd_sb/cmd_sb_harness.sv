// =============================================================================
// cmd_sb_harness.sv : issue order checks of the command scoreboard
// =============================================================================

module cmd_sb_harness
  import rp_pkg::*;
  import rp_cmd_pkg::*;
(
    input logic                      clk,
    input logic                      cand_valid,
    input rp_cmd_fp_t                cand_fp,
    input logic                      cand_convert,
    input logic                      halt,
    input logic                      job_ready,
    input logic                      free,
    input logic       [RP_CTX_W-1:0] free_ctx,
    input logic                      take,
    input logic                      retire_empty,
    input logic                      track
);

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

  logic                issue;
  logic [RP_CTX_W-1:0] issue_ctx;
  logic                src_pending;
  logic [  RP_CTX-1:0] issue_parents;
  logic [RP_CTX_COUNT_W-1:0] in_flight;

  rp_cmd_sb u_sb (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cand_valid_i   (cand_valid),
      .cand_fp_i      (cand_fp),
      .cand_convert_i (cand_convert),
      .halt_i         (halt),
      .job_ready_i    (job_ready),
      .retire_empty_i (retire_empty),
      .issue_o        (issue),
      .issue_ctx_o    (issue_ctx),
      .free_i         (free),
      .free_ctx_i     (free_ctx),
      .src_pending_o  (src_pending),
      .issue_parents_o(issue_parents),
      .in_flight_o    (in_flight)
  );

  // ---------------------------------------------------------------------------
  // Reference rules
  // ---------------------------------------------------------------------------

  function automatic logic same_handle(rp_cmd_href_t left, rp_cmd_href_t right);
    return left.valid && right.valid && (left.handle == right.handle);
  endfunction

  // two row ranges [first, last) that share a row
  function automatic logic share_rows(rp_cmd_rows_t left, rp_cmd_rows_t right);
    return left.valid && right.valid && (left.first < left.last) && (right.first < right.last) &&
        (left.first < right.last) && (right.first < left.last);
  endfunction

  // handles and rows written by `writer` that `other` reads or writes
  function automatic logic writes_into(rp_cmd_fp_t writer, rp_cmd_fp_t other);
    rp_cmd_href_t [1:0] handle_writes;
    rp_cmd_href_t [3:0] handle_uses;
    rp_cmd_rows_t [1:0] row_writes;
    rp_cmd_rows_t [3:0] row_uses;
    logic               hit;
    handle_writes = {writer.write_d, writer.write_s};
    handle_uses   = {other.read_a, other.read_b, other.write_d, other.write_s};
    row_writes    = {writer.rows_write, writer.rows_scratch};
    row_uses      = {other.rows_a, other.rows_b, other.rows_write, other.rows_scratch};
    hit           = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      for (int other_slot = 0; other_slot < 4; other_slot++) begin
        hit |= same_handle(handle_writes[slot], handle_uses[other_slot]);
        hit |= share_rows(row_writes[slot], row_uses[other_slot]);
      end
    end
    return hit;
  endfunction

  // memory ranges [first, last) that share a byte, one of them written
  function automatic logic memory_hazard(rp_cmd_fp_t left, rp_cmd_fp_t right);
    logic shared;
    shared = ({1'b0, left.mem_first} < left.mem_last) && ({1'b0, right.mem_first} < right.mem_last) &&
        ({1'b0, left.mem_first} < right.mem_last) && ({1'b0, right.mem_first} < left.mem_last);
    return shared && ((left.mem_write && (right.mem_read || right.mem_write)) ||
                      (right.mem_write && left.mem_read));
  endfunction

  function automatic logic must_wait(rp_cmd_fp_t later, rp_cmd_fp_t earlier);
    return later.fence || earlier.fence ||
        ((later.basis || earlier.basis) && ((later.sets & earlier.sets) != '0)) ||
        memory_hazard(later, earlier) || writes_into(later, earlier) || writes_into(earlier, later);
  endfunction

  // an earlier transform that writes the source of a later transform
  function automatic logic source_writer(rp_cmd_fp_t later, rp_cmd_fp_t earlier);
    return earlier.transform && same_handle(earlier.write_d, later.read_a);
  endfunction

  // ---------------------------------------------------------------------------
  // Contexts in flight and commands awaiting retirement
  // ---------------------------------------------------------------------------

  logic       [RP_CTX-1:0] busy_q;
  logic       [       4:0] queued_q;
  logic                    last_valid_q;
  logic                    last_issue_q;
  rp_cmd_fp_t              last_fp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= '0;
      queued_q     <= '0;
      last_valid_q <= 1'b0;
      last_issue_q <= 1'b0;
    end else begin
      if (issue) begin
        busy_q[issue_ctx] <= 1'b1;
      end
      if (free) begin
        busy_q[free_ctx] <= 1'b0;
      end
      queued_q     <= queued_q + 5'(issue) - 5'(take);
      last_valid_q <= cand_valid;
      last_issue_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    last_fp_q <= cand_fp;
  end

  // A conversion takes the lowest free of the first RP_CONV_CTX contexts, any
  // other command the lowest free one above them, else the lowest free one.
  logic [RP_CTX_COUNT_W-1:0] busy_count;
  logic [      RP_CTX_W-1:0] lowest_conv;
  logic [      RP_CTX_W-1:0] lowest_other;
  logic                      conv_free;
  logic                      other_free;
  logic [      RP_CTX_W-1:0] expected_ctx;

  always_comb begin
    busy_count   = '0;
    lowest_conv  = '0;
    lowest_other = '0;
    conv_free    = 1'b0;
    other_free   = 1'b0;
    for (int ctx = 0; ctx < RP_CTX; ctx++) begin
      busy_count += RP_CTX_COUNT_W'(busy_q[ctx]);
    end
    for (int ctx = RP_CTX - 1; ctx >= 0; ctx--) begin
      if (!busy_q[ctx] && ctx < int'(RP_CONV_CTX)) begin
        lowest_conv = RP_CTX_W'(ctx);
        conv_free   = 1'b1;
      end
      if (!busy_q[ctx] && ctx >= int'(RP_CONV_CTX)) begin
        lowest_other = RP_CTX_W'(ctx);
        other_free   = 1'b1;
      end
    end
    expected_ctx = (cand_convert || !other_free) ? lowest_conv : lowest_other;
  end

  // ---------------------------------------------------------------------------
  // Tracked earlier command
  // ---------------------------------------------------------------------------

  // One issued command, picked by the solver, is followed until it retires.
  // Every command that issues meanwhile is later in program order. ahead_q
  // counts the commands up to and including it that have not retired.
  logic                      tracked_q;
  logic                      pending_q;
  logic       [RP_CTX_W-1:0] tracked_ctx_q;
  rp_cmd_fp_t                tracked_fp_q;
  logic       [         4:0] ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q     <= 1'b0;
      pending_q     <= 1'b0;
      tracked_ctx_q <= '0;
      ahead_q       <= '0;
    end else if (!pending_q) begin
      if (issue && track) begin
        tracked_q     <= 1'b1;
        pending_q     <= 1'b1;
        tracked_ctx_q <= issue_ctx;
        ahead_q       <= queued_q + 5'(!take);
      end
    end else begin
      if (free && free_ctx == tracked_ctx_q) begin
        tracked_q <= 1'b0;
      end
      if (take) begin
        ahead_q   <= ahead_q - 1'b1;
        pending_q <= (ahead_q != 5'd1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!pending_q && issue && track) begin
      tracked_fp_q <= cand_fp;
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbour rules
  // ---------------------------------------------------------------------------

  // A busy context frees once, in any order. A command retires only after its
  // context has freed, so a take leaves at least one queued command per busy
  // context. The retirement queue is empty exactly when no command awaits
  // retirement, and the fetch window keeps at most RP_CMD_AHEAD commands there.
  always_comb begin
    if (rst_n) begin
      if (free) begin
        assume (busy_q[free_ctx]);
      end
      if (take) begin
        assume (queued_q > 5'(busy_count));
        if (tracked_q) begin
          assume (ahead_q > 5'd1);
        end
      end
      assume (retire_empty == (queued_q == '0));
      if (issue) begin
        assume (32'(queued_q) < RP_CMD_AHEAD);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  logic may_pass;

  // A transform may issue behind a conflicting transform. If that transform
  // writes its source, only when it writes in place, and behind that one
  // writer alone.
  assign may_pass = cand_fp.transform && tracked_fp_q.transform && (!source_writer(
      cand_fp, tracked_fp_q
  ) || same_handle(
      cand_fp.write_d, cand_fp.read_a
  ));

  always_comb begin
    if (rst_n) begin
      // bookkeeping agrees with the reference
      assert (u_sb.busy_q == busy_q);
      assert (in_flight == busy_count);
      assert (queued_q >= 5'(busy_count));
      assert (32'(queued_q) <= RP_CMD_AHEAD);
      assert (u_sb.compared_q == (last_valid_q && !last_issue_q));

      // each command issues once, into a free context
      if (issue) begin
        assert (cand_valid);
        assert (!busy_q[issue_ctx]);
        assert (issue_ctx == expected_ctx);
        assert (!cand_convert || 32'(issue_ctx) < RP_CONV_CTX);
        assert (!cand_convert || conv_free);
        assert (!last_issue_q);
        assert (!halt && job_ready);
        assert ((issue_parents & (issue_parents - 1'b1)) == '0);
      end

      // a fence issues only when every earlier command has retired
      if (issue && cand_fp.fence) begin
        assert (!pending_q);
      end

      if (pending_q) begin
        assert (ahead_q != '0 && ahead_q <= queued_q);
      end
      if (tracked_q) begin
        assert (pending_q);
        assert (busy_q[tracked_ctx_q]);
        assert (u_sb.fp_q[tracked_ctx_q] == tracked_fp_q);

        // the registered comparison sees every hazard with the tracked command
        if (u_sb.compared_q && must_wait(last_fp_q, tracked_fp_q)) begin
          assert (u_sb.conflict_q[tracked_ctx_q]);
        end

        // never ahead of a conflicting earlier command
        if (issue && must_wait(cand_fp, tracked_fp_q)) begin
          assert (may_pass);
        end
        if (issue) begin
          assert (issue_parents[tracked_ctx_q] == source_writer(cand_fp, tracked_fp_q));
        end
      end
    end
  end

endmodule
