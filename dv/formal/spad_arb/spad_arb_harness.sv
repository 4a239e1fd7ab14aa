// =============================================================================
// spad_arb_harness.sv : grant and waiting bound of the scratchpad arbiter
// =============================================================================

module spad_arb_harness #(
    parameter int unsigned PORTS         = 8,
    parameter int unsigned STARVE_CYCLES = 8
) (
    input logic             clk,
    input logic [PORTS-1:0] valid
);

  // A request is granted within this many cycles of its first, the grant
  // cycle counted, as the arbiter states it.
  localparam int unsigned WAIT_BOUND = STARVE_CYCLES + PORTS - 1;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  logic       rst_n;
  logic       started_q = 1'b0;
  logic [1:0] age_q;

  assign rst_n = started_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q != 2'd2) begin
      age_q <= age_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  logic [PORTS-1:0] gnt;

  rp_spad_arb #(
      .PORTS        (PORTS),
      .STARVE_CYCLES(STARVE_CYCLES)
  ) u_arb (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .gnt_o  (gnt)
  );

  // ---------------------------------------------------------------------------
  // Requesters
  // ---------------------------------------------------------------------------

  // A request stays valid until its grant, as every scratchpad requester
  // keeps it (the scratchpad checks this with req_stable).
  logic [PORTS-1:0] waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= valid & ~gnt;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ((waiting_q & ~valid) == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Waiting counters
  // ---------------------------------------------------------------------------

  logic [PORTS-1:0][WAIT_W-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (!valid[port] || gnt[port]) begin
          wait_q[port] <= '0;
        end else if (32'(wait_q[port]) <= WAIT_BOUND) begin
          wait_q[port] <= wait_q[port] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      // one grant for every bank, to a port that asks
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~valid) == '0);

      // no idle cycle while a port asks, from the second cycle after reset
      if (age_q == 2'd2 && valid != '0) begin
        assert (gnt != '0);
      end

      // no request goes WAIT_BOUND cycles without a grant
      for (int unsigned port = 0; port < PORTS; port++) begin
        assert (32'(wait_q[port]) < WAIT_BOUND);
      end
    end
  end

endmodule
