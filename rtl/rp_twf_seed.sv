// =============================================================================
// rp_twf_seed.sv : seed fetch and seed registers of the chain job
// =============================================================================

module rp_twf_seed #(
    parameter  rp_pkg::rp_cfg_t CFG       = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned     WIDTH     = CFG.word_bits,
    localparam int unsigned     LOG_LIMBS = $clog2(CFG.limbs_max),
    localparam int unsigned     SEED_AW   = $clog2(CFG.sets * CFG.limbs_max) + 5,
    localparam int unsigned     SEEDS     = 16
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            take_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the fetch reads the prime fields only
    input  rp_ntt_pkg::ntt_entry_t                          entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   [  rp_pkg::RP_SET_W-1:0] set_i,
    /* verilator lint_off UNUSEDSIGNAL */  // primes past limbs_max are never stored
    input  logic                   [rp_pkg::RP_PRIME_W-1:0] prime_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            inv_i,
    output logic                                            seed_re_next_o,
    output logic                   [           SEED_AW-1:0] seed_raddr_next_o,
    input  logic                   [             WIDTH-1:0] seed_rdata_i,
    output logic                   [             WIDTH-1:0] seed_o           [SEEDS],
    output logic                   [             SEEDS-1:0] seed_valid_o
);

  import rp_pkg::*;

  logic             seed_fetch_q;
  logic [      3:0] seed_next_q;
  logic             seed_capture_q;
  logic [      3:0] seed_capture_index_q;
  logic [SEEDS-1:0] seed_valid_q;
  logic [WIDTH-1:0] seed_q               [SEEDS];
  logic             seed_fetch_next;
  logic [      3:0] seed_index_next;

  // ---------------------------------------------------------------------------
  // Next read
  // ---------------------------------------------------------------------------

  // Seeds are read from the top down, the order in which the B chain needs
  // them, while the chains already run. The seed table registers its read
  // address one copy per bank, so the next read is formed here from the next
  // state of the fetch.
  always_comb begin
    seed_fetch_next = seed_fetch_q;
    seed_index_next = seed_next_q;
    if (take_i && !entry_i.skip) begin
      seed_fetch_next = 1'b1;
      seed_index_next = 4'(entry_i.log_n - 5'd1);
    end else if (seed_fetch_q) begin
      seed_index_next = seed_next_q - 4'd1;
      if (seed_next_q == '0) begin
        seed_fetch_next = 1'b0;
      end
    end
    seed_re_next_o = seed_fetch_next;
    if (take_i) begin
      seed_raddr_next_o = {entry_i.set, entry_i.prime[LOG_LIMBS-1:0], entry_i.inv, seed_index_next};
    end else begin
      seed_raddr_next_o = {set_i, prime_i[LOG_LIMBS-1:0], inv_i, seed_index_next};
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch and capture
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_fetch_q         <= 1'b0;
      seed_next_q          <= '0;
      seed_capture_q       <= 1'b0;
      seed_capture_index_q <= '0;
      seed_valid_q         <= '0;
    end else begin
      seed_capture_q       <= seed_fetch_q;
      seed_capture_index_q <= seed_next_q;
      if (seed_capture_q) begin
        seed_valid_q[seed_capture_index_q] <= 1'b1;
      end
      seed_fetch_q <= seed_fetch_next;
      seed_next_q  <= seed_index_next;
      if (take_i && !entry_i.skip) begin
        seed_valid_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seed_capture_q) begin
      seed_q[seed_capture_index_q] <= seed_rdata_i;
    end
  end

  assign seed_o       = seed_q;
  assign seed_valid_o = seed_valid_q;

endmodule
