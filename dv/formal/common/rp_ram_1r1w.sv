// =============================================================================
// rp_ram_1r1w.sv : RAM wrapper model for the proofs
// =============================================================================

// Stands in for rtl/rp_ram_1r1w.sv in the proofs only. It keeps the wrapper's
// contract and no more: a read of the address written in the same cycle
// returns the old word, and read data is a free value in every cycle that
// does not follow a read, as it is on the macros.

module rp_ram_1r1w #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem_q     [DEPTH];
  logic [WIDTH-1:0] word_q;
  logic             read_q;

  (* anyseq *)logic [WIDTH-1:0] lost_word;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      word_q <= mem_q[raddr_i];
    end
    read_q <= re_i;
  end

  assign rdata_o = read_q ? word_q : lost_word;

  always_comb begin
    if (we_i) begin
      assert (32'(waddr_i) < DEPTH);
    end
    if (re_i) begin
      assert (32'(raddr_i) < DEPTH);
    end
  end

endmodule
