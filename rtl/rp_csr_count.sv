// =============================================================================
// rp_csr_count.sv : wide counter built from segments with registered carries
// =============================================================================

module rp_csr_count #(
    parameter int unsigned WIDTH    = 64,
    parameter int unsigned SEG_W    = 16,
    parameter bit          SATURATE = 1'b0
) (
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             clear_i,
    input  logic             load_i,
    input  logic [WIDTH-1:0] load_value_i,
    input  logic             inc_i,
    output logic [WIDTH-1:0] value_o
);

  // ---------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------

  // Each segment keeps a flag that it holds all ones, so the carry into a
  // segment is an AND of flags and the longest carry chain is one segment.
  // A plain wide increment synthesizes as a ripple chain that misses 360 MHz.
  localparam int unsigned SEGS = (WIDTH + SEG_W - 1) / SEG_W;
  localparam int unsigned PADDED = SEGS * SEG_W;

  logic [  SEGS-1:0][SEG_W-1:0] value_q;
  logic [  SEGS-1:0]            ones_q;
  logic [  SEGS-1:0]            carry;
  logic [PADDED-1:0]            load_padded;
  logic                         full;

  assign load_padded = PADDED'(load_value_i);

  // A saturating counter stops at all ones, read from the registered flags
  // so the check adds no chain through the value.
  assign full = SATURATE && (&ones_q);

  // carry chain in one block, so that a simulator does not see a loop through carry
  always_comb begin
    logic chain;
    chain = inc_i && !full;
    for (int unsigned seg = 0; seg < SEGS; seg++) begin
      carry[seg] = chain;
      chain      = chain && ones_q[seg];
    end
  end

  for (genvar seg = 0; seg < SEGS; seg++) begin : g_seg
    logic [SEG_W-1:0] load_seg;

    assign load_seg = load_padded[seg*SEG_W+:SEG_W];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q[seg] <= '0;
        ones_q[seg]  <= 1'b0;
      end else if (clear_i) begin
        value_q[seg] <= '0;
        ones_q[seg]  <= 1'b0;
      end else if (load_i) begin
        value_q[seg] <= load_seg;
        ones_q[seg]  <= &load_seg;
      end else if (carry[seg]) begin
        value_q[seg] <= value_q[seg] + SEG_W'(1);
        ones_q[seg]  <= value_q[seg] == {{(SEG_W - 1) {1'b1}}, 1'b0};
      end
    end
  end

  assign value_o = WIDTH'(value_q);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar seg = 0; seg < SEGS; seg++) begin : g_check
    ones_flag_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ones_q[seg] == (&value_q[seg]));
  end

  if (SATURATE) begin : g_check_saturate
    saturated_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (&value_o) && !clear_i && !load_i |=> (&value_o));
  end
`endif

endmodule
