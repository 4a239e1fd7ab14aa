// =============================================================================
// rp_twf_const.sv : prime constants and twiddle seeds of every set
// =============================================================================

module rp_twf_const #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned WIDTH = CFG.word_bits,
    localparam int unsigned CONST_AW = $clog2(CFG.sets * CFG.limbs_max),
    localparam int unsigned SEED_AW = CONST_AW + 5
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  rp_pkg::rp_const_wr_t                const_wr_i,
    input  logic                                const_re_i,
    input  logic                 [CONST_AW-1:0] const_raddr_i,  // {set, prime}
    output logic                 [   WIDTH-1:0] q_o,
    output logic                 [   WIDTH-1:0] qinv_o,
    output logic                 [   WIDTH-1:0] r2_o,
    output logic                 [   WIDTH-1:0] half_o,
    input  logic                                seed_re_i,
    input  logic                 [ SEED_AW-1:0] seed_raddr_i,   // {set, prime, inverse, k}
    output logic                 [   WIDTH-1:0] seed_o
);

  import rp_pkg::*;

  localparam int unsigned LOG_LIMBS = $clog2(CFG.limbs_max);
  localparam int unsigned ENTRIES = CFG.sets * CFG.limbs_max;

  // ---------------------------------------------------------------------------
  // Prime constants and seeds
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */  // conversion-table words go to rp_scale only
  rp_const_wr_t                const_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [RP_TBL_IDX_W-1:0] seed_offset;
  logic         [RP_TBL_IDX_W-1:0] prime_offset;
  logic         [RP_TBL_IDX_W-1:0] qinv_offset;
  logic         [RP_TBL_IDX_W-1:0] r2_offset;
  logic         [RP_TBL_IDX_W-1:0] half_offset;
  logic                        seed_we;
  logic                        prime_we;
  logic                        qinv_we;
  logic                        r2_we;
  logic                        half_we;
  logic         [CONST_AW-1:0] const_waddr;
  logic         [ SEED_AW-1:0] seed_waddr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      const_q <= '0;
    end else begin
      const_q <= const_wr_i;
    end
  end

  always_comb begin
    seed_offset = const_q.index - RP_TBL_IDX_W'(TBL_SEED);
    prime_offset = const_q.index - RP_TBL_IDX_W'(TBL_PRIME);
    qinv_offset = const_q.index - RP_TBL_IDX_W'(TBL_QINV);
    r2_offset = const_q.index - RP_TBL_IDX_W'(TBL_R2);
    half_offset = const_q.index - RP_TBL_IDX_W'(TBL_HALF);
    seed_we      = const_q.valid && (const_q.index >= RP_TBL_IDX_W'(TBL_SEED))
                 && (seed_offset < RP_TBL_IDX_W'(32 * CFG.limbs_max));
    prime_we     = const_q.valid && (const_q.index >= RP_TBL_IDX_W'(TBL_PRIME))
                 && (prime_offset < RP_TBL_IDX_W'(CFG.limbs_max));
    qinv_we      = const_q.valid && (const_q.index >= RP_TBL_IDX_W'(TBL_QINV))
                 && (qinv_offset < RP_TBL_IDX_W'(CFG.limbs_max));
    r2_we = const_q.valid && (const_q.index >= RP_TBL_IDX_W'(TBL_R2)) && (r2_offset < RP_TBL_IDX_W'(CFG.limbs_max));
    half_we      = const_q.valid && (const_q.index >= RP_TBL_IDX_W'(TBL_HALF))
                 && (half_offset < RP_TBL_IDX_W'(CFG.limbs_max));
    const_waddr = {const_q.set, const_q.index[LOG_LIMBS-1:0]};
    seed_waddr = {const_q.set, seed_offset[LOG_LIMBS+4:0]};
  end

  rp_ram_1r1w #(
      .DEPTH(ENTRIES * 32),
      .WIDTH(WIDTH)
  ) u_seed_ram (
      .clk_i  (clk_i),
      .we_i   (seed_we),
      .waddr_i(seed_waddr),
      .wdata_i(const_q.data[WIDTH-1:0]),
      .re_i   (seed_re_i),
      .raddr_i(seed_raddr_i),
      .rdata_o(seed_o)
  );

  rp_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WIDTH)
  ) u_prime_ram (
      .clk_i  (clk_i),
      .we_i   (prime_we),
      .waddr_i(const_waddr),
      .wdata_i(const_q.data[WIDTH-1:0]),
      .re_i   (const_re_i),
      .raddr_i(const_raddr_i),
      .rdata_o(q_o)
  );

  rp_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WIDTH)
  ) u_qinv_ram (
      .clk_i  (clk_i),
      .we_i   (qinv_we),
      .waddr_i(const_waddr),
      .wdata_i(const_q.data[WIDTH-1:0]),
      .re_i   (const_re_i),
      .raddr_i(const_raddr_i),
      .rdata_o(qinv_o)
  );

  rp_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WIDTH)
  ) u_r2_ram (
      .clk_i  (clk_i),
      .we_i   (r2_we),
      .waddr_i(const_waddr),
      .wdata_i(const_q.data[WIDTH-1:0]),
      .re_i   (const_re_i),
      .raddr_i(const_raddr_i),
      .rdata_o(r2_o)
  );

  rp_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WIDTH)
  ) u_half_ram (
      .clk_i  (clk_i),
      .we_i   (half_we),
      .waddr_i(const_waddr),
      .wdata_i(const_q.data[WIDTH-1:0]),
      .re_i   (const_re_i),
      .raddr_i(const_raddr_i),
      .rdata_o(half_o)
  );

endmodule
