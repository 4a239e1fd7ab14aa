// =============================================================================
// fakeram7_64x256.sv : simulation model of the 64 x 256 RAM macro
// =============================================================================

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem[64];

  // Read data is unknown after any cycle without a read, so a user that
  // expects it to hold is caught in simulation.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end

endmodule
