// =============================================================================
// fifo_harness.sv : two tracked words through the FIFO
// =============================================================================

module fifo_harness #(
    parameter int unsigned DEPTH   = 3,
    parameter bit          USE_RAM = 1'b0
) (
    input logic       clk,
    input logic       in_valid,
    input logic [1:0] in_data,
    input logic       out_ready
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // Every word is FILLER but two, FIRST and then SECOND, each pushed at most
  // once at a time the solver picks. Their places in the queue are tracked.
  localparam logic [1:0] FILLER = 2'd0;
  localparam logic [1:0] FIRST = 2'd1;
  localparam logic [1:0] SECOND = 2'd2;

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

  logic               in_ready;
  logic               out_valid;
  logic [        1:0] out_data;
  logic [COUNT_W-1:0] count;

  rp_fifo #(
      .DEPTH  (DEPTH),
      .data_t (logic [1:0]),
      .USE_RAM(USE_RAM)
  ) u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // ---------------------------------------------------------------------------
  // Shadow queue
  // ---------------------------------------------------------------------------

  // The RAM body may leave the head empty for one cycle while a read is in
  // flight, so there empty is checked as a one-cycle gap rather than exactly.

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] held_q;
  logic               first_in_q;
  logic               first_seen_q;
  logic [COUNT_W-1:0] first_ahead_q;
  logic               second_in_q;
  logic               waited_q;
  logic               second_seen_q;
  logic [COUNT_W-1:0] second_ahead_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= '0;
      first_in_q     <= 1'b0;
      first_seen_q   <= 1'b0;
      first_ahead_q  <= '0;
      second_in_q    <= 1'b0;
      second_seen_q  <= 1'b0;
      second_ahead_q <= '0;
      waited_q       <= 1'b0;
    end else begin
      held_q   <= held_q + COUNT_W'(push) - COUNT_W'(pop);
      waited_q <= !out_valid && (held_q != '0);

      if (push && in_data == FIRST) begin
        first_in_q    <= 1'b1;
        first_seen_q  <= 1'b1;
        first_ahead_q <= held_q - COUNT_W'(pop);
      end else if (pop && first_in_q) begin
        if (first_ahead_q == '0) begin
          first_in_q <= 1'b0;
        end else begin
          first_ahead_q <= first_ahead_q - 1'b1;
        end
      end

      if (push && in_data == SECOND) begin
        second_in_q    <= 1'b1;
        second_seen_q  <= 1'b1;
        second_ahead_q <= held_q - COUNT_W'(pop);
      end else if (pop && second_in_q) begin
        if (second_ahead_q == '0) begin
          second_in_q <= 1'b0;
        end else begin
          second_ahead_q <= second_ahead_q - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n && push) begin
      assume (in_data == FILLER || in_data == FIRST || in_data == SECOND);
      if (in_data == FIRST) begin
        assume (!first_seen_q);
      end
      if (in_data == SECOND) begin
        assume (first_seen_q && !second_seen_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      // count, full and empty exact
      assert (count == held_q);
      assert (32'(held_q) <= DEPTH);
      assert (in_ready == (32'(held_q) != DEPTH));
      assert (out_valid -> (held_q != '0));
      if (!USE_RAM) begin
        assert (out_valid == (held_q != '0));
      end
      if (waited_q) begin
        assert (out_valid);
      end

      // a tracked word leaves at its turn, once, and nothing else looks like it
      if (out_valid && out_data == FIRST) begin
        assert (first_in_q && first_ahead_q == '0);
      end
      if (out_valid && first_in_q && first_ahead_q == '0) begin
        assert (out_data == FIRST);
      end
      if (out_valid && out_data == SECOND) begin
        assert (second_in_q && second_ahead_q == '0);
      end
      if (out_valid && second_in_q && second_ahead_q == '0) begin
        assert (out_data == SECOND);
      end
      if (out_valid) begin
        assert (out_data == FILLER || out_data == FIRST || out_data == SECOND);
      end
    end
  end

endmodule
