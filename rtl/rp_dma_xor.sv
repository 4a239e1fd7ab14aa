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

  // data_o[w] = data_i[w ^ mask_i], built as one pair swap per mask bit
  logic [MASK_W:0][WORDS-1:0][WIDTH-1:0] stage;

  assign stage[0] = data_i;

  for (genvar level = 0; level < MASK_W; level++) begin : g_level
    for (genvar word = 0; word < WORDS; word++) begin : g_word
      assign stage[level+1][word] = mask_i[level] ? stage[level][word ^ (1 << level)]
                                                  : stage[level][word];
    end
  end

  assign data_o = stage[MASK_W];

endmodule
