// =============================================================================
// rp_key_walk.sv : limb-digit walk and window credits of a key stream
// =============================================================================

module rp_key_walk #(
  parameter int unsigned COUNT_W  = rp_pkg::RP_PRIME_W + 1,
  parameter int unsigned WINDOW_W = 8,
  parameter int unsigned CTX_W    = rp_pkg::RP_CTX_W
) (
  input  logic                clk_i,
  /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
  input  logic                rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // stream
  input  logic                start_i,
  input  logic [   CTX_W-1:0] ctx_i,
  input  logic [ COUNT_W-1:0] digits_i,
  input  logic [ COUNT_W-1:0] group_i,
  input  logic [   COUNT_W:0] positions_i,
  input  logic [WINDOW_W-1:0] window_i,
  input  logic                skip_i,
  // limb-digits
  input  logic                spend_i,
  input  logic                step_i,
  output logic                active_o,
  output logic                skipping_o,
  output logic                credit_o,
  output logic [ COUNT_W-1:0] digit_o,
  output logic [   COUNT_W:0] position_o,
  output logic                last_digit_o,
  output logic                last_position_o,
  output logic                last_group_o,
  // window space returned
  input  logic                credit_valid_i,
  input  logic [   CTX_W-1:0] credit_ctx_i,
  input  logic [ COUNT_W-1:0] credit_count_i
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned POS_W = COUNT_W + 1;
  localparam int unsigned CREDIT_W = WINDOW_W + 1;

  // ---------------------------------------------------------------------------
  // Stream geometry
  // ---------------------------------------------------------------------------

  logic                active_q;
  logic                skip_q;
  logic [   CTX_W-1:0] ctx_q;
  logic [ COUNT_W-1:0] digits_q;
  logic [ COUNT_W-1:0] group_q;
  logic [   POS_W-1:0] positions_q;
  logic [WINDOW_W-1:0] window_q;

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  // Digit by digit inside a position, position by position inside a group.
  // The digit counts from the first digit of the stream.

  logic [ COUNT_W-1:0] group_base_q;
  logic [ COUNT_W-1:0] group_end_q;
  logic [ COUNT_W-1:0] digit_q;
  logic [   POS_W-1:0] position_q;
  logic [CREDIT_W-1:0] credit_q;
  logic                skipping;
  logic                spend;
  logic                last_digit;
  logic                last_position;
  logic                last_group;
  logic [ COUNT_W-1:0] next_end;
  logic [CREDIT_W-1:0] credit_add;

  function automatic logic [COUNT_W-1:0] smaller(logic [COUNT_W-1:0] left,
                                                 logic [COUNT_W-1:0] right);
    return (left < right) ? left : right;
  endfunction

  // A stream that starts to skip keeps skipping to its end, because the
  // credits returned meanwhile are dropped.
  assign skipping      = skip_q || skip_i;
  assign spend         = spend_i && !skipping;
  assign last_digit    = (digit_q + 1'b1 == group_end_q);
  assign last_position = (position_q + 1'b1 == positions_q);
  assign last_group    = (group_end_q == digits_q);
  assign next_end      = group_end_q + smaller(digits_q - group_end_q, group_q);

  // skipped inner products return credits too, and they are dropped to keep the bound
  assign credit_add    = (active_q && !skipping && credit_valid_i && (credit_ctx_i == ctx_q))
                       ? CREDIT_W'(credit_count_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      skip_q       <= 1'b0;
      ctx_q        <= '0;
      digits_q     <= '0;
      group_q      <= '0;
      positions_q  <= '0;
      window_q     <= '0;
      group_base_q <= '0;
      group_end_q  <= '0;
      digit_q      <= '0;
      position_q   <= '0;
      credit_q     <= '0;
    end else if (start_i) begin
      active_q     <= (digits_i != '0) && (positions_i != '0);
      skip_q       <= 1'b0;
      ctx_q        <= ctx_i;
      digits_q     <= digits_i;
      group_q      <= group_i;
      positions_q  <= positions_i;
      window_q     <= window_i;
      group_base_q <= '0;
      group_end_q  <= smaller(digits_i, group_i);
      digit_q      <= '0;
      position_q   <= '0;
      credit_q     <= CREDIT_W'(window_i);
    end else begin
      credit_q <= credit_q - CREDIT_W'(spend) + credit_add;

      if (skip_i) begin
        skip_q <= 1'b1;
      end

      if (step_i) begin
        if (!last_digit) begin
          digit_q <= digit_q + 1'b1;
        end else if (!last_position) begin
          digit_q    <= group_base_q;
          position_q <= position_q + 1'b1;
        end else if (!last_group) begin
          group_base_q <= group_end_q;
          group_end_q  <= next_end;
          digit_q      <= group_end_q;
          position_q   <= '0;
        end else begin
          active_q <= 1'b0;
        end
      end
    end
  end

  assign active_o        = active_q;
  assign skipping_o      = skipping;
  assign credit_o        = (credit_q != '0);
  assign digit_o         = digit_q;
  assign position_o      = position_q;
  assign last_digit_o    = last_digit;
  assign last_position_o = last_position;
  assign last_group_o    = last_group;

`ifndef SYNTHESIS
  credit_within_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CREDIT_W'(window_q));

  credit_spent_only_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spend_i |-> (credit_q != '0) && !skipping);

  step_while_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i |-> active_q && !start_i);

  spend_in_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spend_i |-> active_q && !start_i);

  start_with_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> group_i != '0);

  // Window space that can still come back to the stream: spent credits and
  // skipped limb-digits, less what its context has returned. Only credits that
  // the count takes are bounded. A stream unit that aborts returns the events
  // of limb-digits it never walked, so the skipped inner products behind them
  // return credits that a skipping stream drops.
  logic [POS_W+COUNT_W:0] ref_owed_q;
  logic                   ref_own_credit;

  assign ref_own_credit = credit_valid_i && (credit_ctx_i == ctx_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_owed_q <= '0;
    end else if (start_i) begin
      ref_owed_q <= '0;
    end else begin
      ref_owed_q <= ref_owed_q + (POS_W + COUNT_W + 1)'(spend_i) + (POS_W + COUNT_W + 1)'(step_i && skipping) -
                    (ref_own_credit ? (POS_W + COUNT_W + 1)'(credit_count_i) : '0);
    end
  end

  credits_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ref_own_credit && active_q && !skipping) |-> (POS_W + COUNT_W + 1)'(credit_count_i) <= ref_owed_q);

  walk_in_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q |-> (group_base_q <= digit_q) && (digit_q < group_end_q) && (group_end_q <= digits_q)
                 && (position_q < positions_q));
`endif

endmodule
