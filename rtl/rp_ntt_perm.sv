// =============================================================================
// rp_ntt_perm.sv : butterfly operand gather and result scatter
// =============================================================================

module rp_ntt_perm #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned LANES = 64,
    localparam int unsigned LOG_L = $clog2(LANES)
) (
    input  logic                          clk_i,
    input  logic [2*LANES-1:0][WIDTH-1:0] window_i,   // two half-rows, a's first
    input  logic [        2:0]            gather_i,   // pair distance, log2, at most LOG_L
    // a and b two cycles after window_i, window_o two cycles after x_i
    output logic [  LANES-1:0][WIDTH-1:0] a_o,
    output logic [  LANES-1:0][WIDTH-1:0] b_o,
    input  logic [  LANES-1:0][WIDTH-1:0] x_i,
    input  logic [  LANES-1:0][WIDTH-1:0] y_i,
    input  logic [        2:0]            scatter_i,
    output logic [2*LANES-1:0][WIDTH-1:0] window_o
);

  // ---------------------------------------------------------------------------
  // Gather: lane i pairs the elements whose index bit k is 0 and 1
  // ---------------------------------------------------------------------------

  logic [  LANES-1:0][WIDTH-1:0] a;
  logic [  LANES-1:0][WIDTH-1:0] b;
  logic [2*LANES-1:0][WIDTH-1:0] window;
  logic [2*LANES-1:0][WIDTH-1:0] window_q;
  logic [        2:0]            gather_q;
  logic [  LANES-1:0][WIDTH-1:0] x_q;
  logic [  LANES-1:0][WIDTH-1:0] y_q;
  logic [        2:0]            scatter_q;

  always_ff @(posedge clk_i) begin
    window_q  <= window_i;
    gather_q  <= gather_i;
    x_q       <= x_i;
    y_q       <= y_i;
    scatter_q <= scatter_i;
  end

  always_comb begin
    a = window_q[LANES-1:0];
    b = window_q[2*LANES-1:LANES];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned k = 0; k < LOG_L; k++) begin
        if (gather_q == 3'(k)) begin
          a[lane] = window_q[((lane>>k)<<(k+1))|(lane&((1<<k)-1))];
          b[lane] = window_q[((lane>>k)<<(k+1))|(1<<k)|(lane&((1<<k)-1))];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scatter: the inverse of the gather
  // ---------------------------------------------------------------------------

  always_comb begin
    window = {y_q, x_q};
    for (int unsigned element = 0; element < 2 * LANES; element++) begin
      for (int unsigned k = 0; k < LOG_L; k++) begin
        if (scatter_q == 3'(k)) begin
          if ((element & (1 << k)) != 0) begin
            window[element] = y_q[((element>>(k+1))<<k)|(element&((1<<k)-1))];
          end else begin
            window[element] = x_q[((element>>(k+1))<<k)|(element&((1<<k)-1))];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    a_o      <= a;
    b_o      <= b;
    window_o <= window;
  end

endmodule
