// =============================================================================
// rp_cmd_inc.sv : two-stage registered incrementer
// =============================================================================

// Both outputs follow the input by two cycles. The command unit uses it on
// ring bases, which change only while ENABLE is 0.
module rp_cmd_inc #(
    parameter  int unsigned WIDTH = 42,
    localparam int unsigned LOW   = WIDTH / 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] value_i,
    output logic [WIDTH-1:0] value_o,
    output logic [WIDTH-1:0] plus_one_o
);

  logic [        LOW:0] low_sum_q;
  logic [      LOW-1:0] low_q;
  logic [WIDTH-LOW-1:0] high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_sum_q  <= '0;
      low_q      <= '0;
      high_q     <= '0;
      value_o    <= '0;
      plus_one_o <= '0;
    end else begin
      low_sum_q  <= {1'b0, value_i[LOW-1:0]} + 1'b1;
      low_q      <= value_i[LOW-1:0];
      high_q     <= value_i[WIDTH-1:LOW];
      value_o    <= {high_q, low_q};
      plus_one_o <= {high_q + (WIDTH - LOW)'(low_sum_q[LOW]), low_sum_q[LOW-1:0]};
    end
  end

endmodule
