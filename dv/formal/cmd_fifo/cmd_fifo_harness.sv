// =============================================================================
// cmd_fifo_harness.sv : two tracked words through the command FIFO
// =============================================================================

module cmd_fifo_harness #(
    parameter int unsigned DEPTH = 4
) (
    input logic       clk,
    input logic       flush,
    input logic       push,
    input logic [1:0] push_data,
    input logic       pop
);

  // entries of the RAM, the read in flight and the output ring
  localparam int unsigned SPACE = DEPTH + 4;
  localparam int unsigned COUNT_W = $clog2(SPACE + 1);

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

  logic       push_ready;
  logic       pop_valid;
  logic [1:0] pop_data;

  rp_cmd_fifo #(
      .DEPTH (DEPTH),
      .data_t(logic [1:0])
  ) u_fifo (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .push_i      (push),
      .push_data_i (push_data),
      .push_ready_o(push_ready),
      .pop_valid_o (pop_valid),
      .pop_data_o  (pop_data),
      .pop_i       (pop)
  );

  // ---------------------------------------------------------------------------
  // Shadow queue
  // ---------------------------------------------------------------------------

  logic               taken;
  logic               given;
  logic [COUNT_W-1:0] held_q;
  logic               waited_q;
  logic               first_in_q;
  logic               first_seen_q;
  logic [COUNT_W-1:0] first_ahead_q;
  logic               second_in_q;
  logic               second_seen_q;
  logic [COUNT_W-1:0] second_ahead_q;

  assign taken = push && !flush;
  assign given = pop && !flush;

  // A flush empties the queue, and the tracked words may be pushed again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= '0;
      waited_q       <= 1'b0;
      first_in_q     <= 1'b0;
      first_seen_q   <= 1'b0;
      first_ahead_q  <= '0;
      second_in_q    <= 1'b0;
      second_seen_q  <= 1'b0;
      second_ahead_q <= '0;
    end else if (flush) begin
      held_q         <= '0;
      waited_q       <= 1'b0;
      first_in_q     <= 1'b0;
      first_seen_q   <= 1'b0;
      first_ahead_q  <= '0;
      second_in_q    <= 1'b0;
      second_seen_q  <= 1'b0;
      second_ahead_q <= '0;
    end else begin
      held_q   <= held_q + COUNT_W'(taken) - COUNT_W'(given);
      waited_q <= !pop_valid && (held_q != '0);

      if (taken && push_data == FIRST) begin
        first_in_q    <= 1'b1;
        first_seen_q  <= 1'b1;
        first_ahead_q <= held_q - COUNT_W'(given);
      end else if (given && first_in_q) begin
        if (first_ahead_q == '0) begin
          first_in_q <= 1'b0;
        end else begin
          first_ahead_q <= first_ahead_q - 1'b1;
        end
      end

      if (taken && push_data == SECOND) begin
        second_in_q    <= 1'b1;
        second_seen_q  <= 1'b1;
        second_ahead_q <= held_q - COUNT_W'(given);
      end else if (given && second_in_q) begin
        if (second_ahead_q == '0) begin
          second_in_q <= 1'b0;
        end else begin
          second_ahead_q <= second_ahead_q - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbour rules
  // ---------------------------------------------------------------------------

  // The fetch buffer and the unit queues push only when ready, or in a flush,
  // and pop only a valid head.
  always_comb begin
    if (rst_n) begin
      assume (!push || push_ready || flush);
      assume (!pop || pop_valid);
      if (push && !flush) begin
        assume (push_data == FILLER || push_data == FIRST || push_data == SECOND);
        if (push_data == FIRST) begin
          assume (!first_seen_q);
        end
        if (push_data == SECOND) begin
          assume (first_seen_q && !second_seen_q);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      // Room and occupancy. Push ready falls with the RAM full, which leaves
      // two to four words in the ring and the read in flight.
      assert (32'(held_q) <= SPACE);
      assert (push_ready || (32'(held_q) >= DEPTH + 2));

      // Empty is not exact: a word pushed while a RAM read is in flight goes
      // to the RAM, and the ring may run dry for one cycle behind it.
      assert (!pop_valid || (held_q != '0));
      if (waited_q) begin
        assert (pop_valid);
      end

      // a tracked word leaves at its turn, once, and nothing else looks like it
      if (pop_valid && pop_data == FIRST) begin
        assert (first_in_q && first_ahead_q == '0);
      end
      if (pop_valid && first_in_q && first_ahead_q == '0) begin
        assert (pop_data == FIRST);
      end
      if (pop_valid && pop_data == SECOND) begin
        assert (second_in_q && second_ahead_q == '0);
      end
      if (pop_valid && second_in_q && second_ahead_q == '0) begin
        assert (pop_data == SECOND);
      end
      if (pop_valid) begin
        assert (pop_data == FILLER || pop_data == FIRST || pop_data == SECOND);
      end
    end
  end

endmodule
