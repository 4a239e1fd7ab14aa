// =============================================================================
// fakeram_256x128.sv : simulation model of the 256 x 128 RAM macro
// =============================================================================

module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  logic [127:0] mem[256];

  // Read data is unknown after any cycle without a read, so a user that
  // expects it to hold is caught in simulation.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end

endmodule
