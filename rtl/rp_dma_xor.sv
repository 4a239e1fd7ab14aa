// =============================================================================
// rp_dma_xor.sv : word permutation by an xor mask
// =============================================================================

module rp_dma_xor #(
    parameter  int unsigned WORDS  = 64,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned MASK_W = $clog2(WORDS)
) (
    input  logic [ WORDS-1:0][WIDTH-1:0] data_i,
    input  logic [MASK_W-1:0]            mask_i,
    output logic [ WORDS-1:0][WIDTH-1:0] data_o
);

  // data_o[w] = data_i[w ^ mask_i], built as one pair swap per mask bit. The stages are
  // variables of one block, so that a simulator sees a chain and not a loop through one array.
  always_comb begin
    logic [WORDS-1:0][WIDTH-1:0] stage;
    logic [WORDS-1:0][WIDTH-1:0] swapped;
    stage = data_i;
    for (int unsigned level = 0; level < MASK_W; level++) begin
      for (int unsigned word = 0; word < WORDS; word++) begin
        swapped[word] = mask_i[level] ? stage[word^(1<<level)] : stage[word];
      end
      stage = swapped;
    end
    data_o = stage;
  end

endmodule
