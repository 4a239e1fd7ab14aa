// =============================================================================
// rp_auto_ctl.sv : butterfly switch settings of one row
// =============================================================================

module rp_auto_ctl #(
    parameter  rp_pkg::rp_cfg_t CFG   = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned     LOG_C = rp_pkg::rp_clog2(rp_pkg::rp_row_coefs(CFG)),
    localparam int unsigned     LOG_E = rp_pkg::rp_clog2(rp_pkg::rp_coef_per_word(CFG)),
    localparam int unsigned     LOG_B = rp_pkg::rp_log_banks(CFG),
    localparam int unsigned     COEFS = 1 << LOG_C,
    localparam int unsigned     CTL_W = COEFS - 1,
    localparam int unsigned     MULTS = COEFS / 2
) (
    input  logic [MULTS-1:0][LOG_C-1:0] multiples_i,  // k y mod 2^LOG_C for y < COEFS / 2
    input  logic [LOG_C-1:0]            carry_i,
    input  logic [LOG_B-1:0]            dst_mask_i,
    input  logic [LOG_B-1:0]            src_mask_i,
    output logic [CTL_W-1:0]            ctl_o
);

  function automatic int unsigned reverse_bits(int unsigned value, int unsigned bits);
    int unsigned result = 0;
    for (int unsigned index = 0; index < bits; index++) begin
      result = (result << 1) | ((value >> index) & 1);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Bank masks as position bits
  // ---------------------------------------------------------------------------
  // A row position is bank x E + slot, and both rows store their banks xor
  // their sweep mask. The destination mask also reorders the switches of
  // each stage, which costs a few control bits instead of data multiplexers.

  logic [LOG_C-1:0] dst_flip;
  logic [LOG_C-1:0] src_flip;
  logic [LOG_C-2:0] dst_flip_rev;

  assign dst_flip = LOG_C'(dst_mask_i) << LOG_E;
  assign src_flip = LOG_C'(src_mask_i) << LOG_E;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < LOG_C - 1; bit_index++) begin
      dst_flip_rev[bit_index] = dst_flip[LOG_C-1-bit_index];
    end
  end

  // ---------------------------------------------------------------------------
  // Switches of each stage
  // ---------------------------------------------------------------------------
  // With y the bit reverse of a position, stage t settles bit t of
  // k y + carry, which is y_t xor bit t of k (y mod 2^t) + carry.

  for (genvar stage = 0; stage < LOG_C; stage++) begin : g_stage
    localparam int unsigned COUNT = 1 << stage;
    localparam int unsigned FIRST = COUNT - 1;
    localparam int unsigned BIT = LOG_C - 1 - stage;

    logic [COUNT-1:0] sum_bit;
    logic [COUNT-1:0] reordered[stage+1];
    logic             flip;

    // bit t of each sum
    for (genvar low = 0; low < COUNT; low++) begin : g_sum
      /* verilator lint_off UNUSEDSIGNAL */  // only the top bit of a sum sets a switch
      logic [stage:0] sum;
      /* verilator lint_on UNUSEDSIGNAL */

      assign sum          = multiples_i[low][stage:0] + carry_i[stage:0];
      assign sum_bit[low] = sum[stage];
    end

    // reorder by the destination mask
    assign reordered[0] = sum_bit;

    for (genvar level = 0; level < stage; level++) begin : g_reorder
      for (genvar low = 0; low < COUNT; low++) begin : g_bit
        assign reordered[level+1][low] = dst_flip_rev[level] ? reordered[level][low^(1<<level)]
                                                             : reordered[level][low];
      end
    end

    assign flip = dst_flip[BIT] ^ src_flip[BIT];

    // switch of each group, indexed by the position bits above BIT
    for (genvar group = 0; group < COUNT; group++) begin : g_switch
      localparam int unsigned LOW = reverse_bits(group, stage);

      assign ctl_o[FIRST+group] = reordered[stage][LOW] ^ flip;
    end
  end

endmodule
