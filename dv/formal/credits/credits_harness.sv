// =============================================================================
// credits_harness.sv : window credits of the key-stream walk
// =============================================================================

module credits_harness #(
  parameter int unsigned COUNT_W  = 3,
  parameter int unsigned WINDOW_W = 3,
  parameter int unsigned CTX_W    = 1
) (
  input logic                clk,
  input logic                start,
  input logic [   CTX_W-1:0] ctx,
  input logic [ COUNT_W-1:0] digits,
  input logic [ COUNT_W-1:0] group,
  input logic [   COUNT_W:0] positions,
  input logic [WINDOW_W-1:0] window,
  input logic                skip,
  input logic                spend,
  input logic                step,
  input logic                credit_valid,
  input logic [   CTX_W-1:0] credit_ctx,
  input logic [ COUNT_W-1:0] credit_count
);

  localparam int unsigned CREDIT_W = WINDOW_W + 1;
  localparam int unsigned STEPS_W = 2 * COUNT_W + 1;
  localparam int unsigned OWED_W = STEPS_W + 1;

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
  // Walk
  // ---------------------------------------------------------------------------

  logic               active;
  logic               skipping;
  logic               credit;
  logic [COUNT_W-1:0] digit;
  logic [  COUNT_W:0] position;
  logic               last_digit;
  logic               last_position;
  logic               last_group;

  rp_key_walk #(
    .COUNT_W (COUNT_W),
    .WINDOW_W(WINDOW_W),
    .CTX_W   (CTX_W)
  ) u_walk (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .start_i        (start),
    .ctx_i          (ctx),
    .digits_i       (digits),
    .group_i        (group),
    .positions_i    (positions),
    .window_i       (window),
    .skip_i         (skip),
    .spend_i        (spend),
    .step_i         (step),
    .active_o       (active),
    .skipping_o     (skipping),
    .credit_o       (credit),
    .digit_o        (digit),
    .position_o     (position),
    .last_digit_o   (last_digit),
    .last_position_o(last_position),
    .last_group_o   (last_group),
    .credit_valid_i (credit_valid),
    .credit_ctx_i   (credit_ctx),
    .credit_count_i (credit_count)
  );

  // ---------------------------------------------------------------------------
  // Consumer
  // ---------------------------------------------------------------------------
  // owed_q counts the limb-digits whose window space can still come back as a
  // credit of the stream's context: every limb-digit started with a credit,
  // and once the stream skips, every limb-digit handed on as a skip as well.
  // The consumer returns them in pulses of any size at any time, or never.

  logic [  CTX_W-1:0] ctx_q;
  logic [ OWED_W-1:0] owed_q;
  logic [STEPS_W-1:0] steps_q;
  logic [STEPS_W-1:0] stream_size_q;
  logic               own_credit;
  logic               final_step;

  assign own_credit = credit_valid && (credit_ctx == ctx_q);
  assign final_step = step && last_digit && last_position && last_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_q         <= '0;
      owed_q        <= '0;
      steps_q       <= '0;
      stream_size_q <= '0;
    end else if (start) begin
      ctx_q         <= ctx;
      owed_q        <= '0;
      steps_q       <= '0;
      stream_size_q <= STEPS_W'(digits) * STEPS_W'(positions);
    end else begin
      owed_q <= owed_q + OWED_W'(spend) + OWED_W'(step && skipping)
              - (own_credit ? OWED_W'(credit_count) : '0);
      if (step) begin
        steps_q <= steps_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rules of the users and the consumer
  // ---------------------------------------------------------------------------
  // Both users spend a credit only when one is held and the stream does not
  // skip, step only inside a stream, and start a stream with a group of at
  // least one digit. Credits of the stream's context that reach a running
  // stream which does not skip never exceed what is owed, so a stream's credits
  // never arrive after the next stream of the same context has started. An
  // aborted stream unit returns the events of limb-digits it never walked, so
  // credits beyond the owed ones reach a skipping stream. Credits of other
  // contexts are unconstrained.

  always_comb begin
    if (rst_n) begin
      assume (!spend || (credit && !skipping && active && !start));
      assume (!step || (active && !start));
      assume (!start || (group != '0));
      assume (!own_credit || !active || skipping || (OWED_W'(credit_count) <= owed_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Proved properties
  // ---------------------------------------------------------------------------

  // never above w, and so never below zero, where the count would wrap above w
  credit_within_window :
  assert property (@(posedge clk) !rst_n || (u_walk.credit_q <= CREDIT_W'(u_walk.window_q)));

  // a spend never meets an empty count
  credit_held_at_spend :
  assert property (@(posedge clk) !rst_n || !u_walk.spend || (u_walk.credit_q != '0));

  // every credit spent is held by the consumer or back in the count, none lost and none made
  credit_conserved :
  assert property (@(posedge clk) !rst_n || !active || skipping
                   || (OWED_W'(u_walk.credit_q) + owed_q == OWED_W'(u_walk.window_q)));

  // returns of skipped limb-digits and late returns are dropped, so the count stays within w
  skipped_credits_dropped :
  assert property (@(posedge clk) !rst_n || !skipping || (u_walk.credit_add == '0));

  walk_in_stream :
  assert property (@(posedge clk) !rst_n || !active
                   || ((u_walk.group_base_q <= u_walk.digit_q) && (u_walk.digit_q < u_walk.group_end_q)
                       && (u_walk.group_end_q <= u_walk.digits_q) && (u_walk.group_q != '0)
                       && (u_walk.position_q < u_walk.positions_q)));

  // limb-digits walked so far, from the place of the walk
  steps_walked :
  assert property (@(posedge clk) !rst_n || !active
                   || (steps_q == STEPS_W'(u_walk.group_base_q) * STEPS_W'(u_walk.positions_q)
                                  + STEPS_W'(u_walk.position_q)
                                    * STEPS_W'(u_walk.group_end_q - u_walk.group_base_q)
                                  + STEPS_W'(u_walk.digit_q - u_walk.group_base_q)));

  stream_length :
  assert property (@(posedge clk) !rst_n || !active || !final_step || (steps_q + 1'b1 == stream_size_q));

  stream_size_kept :
  assert property (@(posedge clk) !rst_n || !active
                   || (stream_size_q == STEPS_W'(u_walk.digits_q) * STEPS_W'(u_walk.positions_q)));

  // the harness follows the stream's context
  same_context :
  assert property (@(posedge clk) !rst_n || (ctx_q == u_walk.ctx_q));

  // ---------------------------------------------------------------------------
  // Reached states
  // ---------------------------------------------------------------------------

  stream_waits_for_credit :
  cover property (@(posedge clk) rst_n && active && !skipping && !credit && (window != '0));

  stream_ends_with_window_out :
  cover property (@(posedge clk) rst_n && final_step && !skipping && (owed_q == OWED_W'(u_walk.window_q))
                  && (u_walk.window_q > WINDOW_W'(1)));

  credits_come_back :
  cover property (@(posedge clk) rst_n && final_step && !skipping && (u_walk.window_q != '0)
                  && (steps_q > STEPS_W'(u_walk.window_q)));

  skip_after_spending :
  cover property (@(posedge clk) rst_n && active && skip && !u_walk.skip_q && (owed_q > OWED_W'(1)));

endmodule
