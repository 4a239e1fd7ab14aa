// =============================================================================
// rp_spad_arb.sv : scratchpad requester arbiter
// =============================================================================

module rp_spad_arb #(
    parameter  int unsigned PORTS         = rp_pkg::RP_SPAD_PORTS,
    parameter  int unsigned STARVE_CYCLES = 8,
    localparam int unsigned PORT_W        = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int unsigned WAIT_W        = $clog2(STARVE_CYCLES + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [PORTS-1:0] valid_i,
    output logic [PORTS-1:0] gnt_o
);

  localparam logic [WAIT_W-1:0] STARVED = WAIT_W'(STARVE_CYCLES);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // first requesting port after `last`, wrapping around
  function automatic logic [PORTS-1:0] next_after(logic [PORTS-1:0] request,
                                                  logic [PORT_W-1:0] last);
    logic [PORTS-1:0] upper;
    for (int unsigned port = 0; port < PORTS; port++) begin
      upper[port] = request[port] && (PORT_W'(port) > last);
    end
    if (|upper) begin
      return upper & (~upper + PORTS'(1));
    end
    return request & (~request + PORTS'(1));
  endfunction

  function automatic logic [PORT_W-1:0] index_of(logic [PORTS-1:0] onehot);
    logic [PORT_W-1:0] index = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (onehot[port]) begin
        index = index | PORT_W'(port);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic                          run_q;
  logic [ PORTS-1:0][WAIT_W-1:0] wait_q;
  logic [PORT_W-1:0]             starve_last_q;
  logic [PORT_W-1:0]             share_last_q;

  logic [ PORTS-1:0]             starving;
  logic [ PORTS-1:0]             pick;

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------
  // Port 0 comes first and the others share the remaining cycles round-robin.
  // A port that has waited STARVE_CYCLES cycles is starving, and starving
  // ports are served round-robin ahead of port 0 with a pointer of their own,
  // so no port waits more than STARVE_CYCLES + PORTS - 1 cycles.

  for (genvar port = 0; port < PORTS; port++) begin : g_starving
    assign starving[port] = valid_i[port] && (wait_q[port] == STARVED);
  end

  always_comb begin
    if (|starving) begin
      pick = next_after(starving, starve_last_q);
    end else if (valid_i[0]) begin
      pick = PORTS'(1);
    end else begin
      pick = next_after(valid_i & ~PORTS'(1), share_last_q);
    end
  end

  // No grant in reset or in the first cycle after it.
  assign gnt_o = run_q ? pick : '0;

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= 1'b0;
      wait_q        <= '0;
      starve_last_q <= '0;
      share_last_q  <= '0;
    end else begin
      run_q <= 1'b1;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (!valid_i[port] || gnt_o[port]) begin
          wait_q[port] <= '0;
        end else if (wait_q[port] != STARVED) begin
          wait_q[port] <= wait_q[port] + WAIT_W'(1);
        end
      end
      if ((|starving) && (|gnt_o)) begin
        starve_last_q <= index_of(gnt_o);
      end
      if (|gnt_o[PORTS-1:1]) begin
        share_last_q <= index_of(gnt_o);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));

  gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~valid_i) == '0);

  gnt_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (run_q && (|valid_i)) |-> (|gnt_o));

  starving_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|starving) |-> ((gnt_o & starving) != '0) || !run_q);

  // Cycles each request has waited, held until its grant as every requester
  // keeps it. Under that rule a request is granted within WAIT_BOUND cycles
  // of its first, the grant cycle counted.
  localparam int unsigned WAIT_BOUND = STARVE_CYCLES + PORTS - 1;
  localparam int unsigned BOUND_W = $clog2(WAIT_BOUND + 2);

  logic [PORTS-1:0]              ref_waiting_q;
  logic [PORTS-1:0][BOUND_W-1:0] ref_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_waiting_q <= '0;
      ref_wait_q    <= '0;
    end else begin
      ref_waiting_q <= valid_i & ~gnt_o;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (!valid_i[port] || gnt_o[port]) begin
          ref_wait_q[port] <= '0;
        end else if (32'(ref_wait_q[port]) <= WAIT_BOUND) begin
          ref_wait_q[port] <= ref_wait_q[port] + 1'b1;
        end
      end
    end
  end

  held_until_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ref_waiting_q & ~valid_i) == '0);

  for (genvar port = 0; port < PORTS; port++) begin : g_wait_bound
    wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ref_wait_q[port]) < WAIT_BOUND);
  end
`endif

endmodule
