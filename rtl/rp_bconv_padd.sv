// =============================================================================
// rp_bconv_padd.sv : adder pipelined in chunks
// =============================================================================

module rp_bconv_padd #(
    parameter  int unsigned WIDTH  = 128,
    parameter  int unsigned CHUNK  = 64,
    localparam int unsigned STAGES = (WIDTH + CHUNK - 1) / CHUNK
) (
    input  logic             clk_i,
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o
);

  // sum_o = a_i + b_i + carry_i modulo 2^WIDTH, STAGES cycles later. Stage k
  // adds chunk k and hands its carry to the next stage.

  localparam int unsigned PAD = STAGES * CHUNK;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    /* verilator lint_off UNUSEDSIGNAL */  // chunks below a stage are not read again
    logic [PAD-1:0] a_in;
    logic [PAD-1:0] b_in;
    logic [PAD-1:0] a_q;
    logic [PAD-1:0] b_q;
    logic [PAD-1:0] sum_q;
    logic           carry_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [PAD-1:0] sum_in;
    logic           carry_in;
    logic [CHUNK:0] chunk_sum;

    if (stage == 0) begin : g_first
      assign a_in     = PAD'(a_i);
      assign b_in     = PAD'(b_i);
      assign sum_in   = '0;
      assign carry_in = carry_i;
    end else begin : g_next
      assign a_in     = g_stage[stage-1].a_q;
      assign b_in     = g_stage[stage-1].b_q;
      assign sum_in   = g_stage[stage-1].sum_q;
      assign carry_in = g_stage[stage-1].carry_q;
    end

    rp_lane_add #(
        .WIDTH(CHUNK + 1)
    ) u_add (
        .a_i    ({1'b0, a_in[stage*CHUNK+:CHUNK]}),
        .b_i    ({1'b0, b_in[stage*CHUNK+:CHUNK]}),
        .carry_i(carry_in),
        .sum_o  (chunk_sum)
    );

    always_ff @(posedge clk_i) begin
      a_q                       <= a_in;
      b_q                       <= b_in;
      sum_q                     <= sum_in;
      sum_q[stage*CHUNK+:CHUNK] <= chunk_sum[CHUNK-1:0];
      carry_q                   <= chunk_sum[CHUNK];
    end
  end

  assign sum_o = g_stage[STAGES-1].sum_q[WIDTH-1:0];

endmodule
