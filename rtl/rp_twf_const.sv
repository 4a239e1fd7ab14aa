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
    /* verilator lint_off SYNCASYNCNET */  // assertion disable conditions sample the reset too
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // conversion-table words go to rp_scale only
    input  rp_pkg::rp_const_wr_t                const_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                const_re_i,
    input  logic                 [CONST_AW-1:0] const_raddr_i,      // {set, prime}
    output logic                 [   WIDTH-1:0] q_o,
    output logic                 [   WIDTH-1:0] qinv_o,
    output logic                 [   WIDTH-1:0] r2_o,
    output logic                 [   WIDTH-1:0] half_o,
    input  logic                                seed_re_next_i,     // read in the next cycle
    input  logic                 [ SEED_AW-1:0] seed_raddr_next_i,  // {set, prime, inverse, k}
    output logic                 [   WIDTH-1:0] seed_o
);

  import rp_pkg::*;

  localparam int unsigned LOG_LIMBS = $clog2(CFG.limbs_max);
  localparam int unsigned ENTRIES = CFG.sets * CFG.limbs_max;
  localparam int unsigned CONSTS = 4;
  localparam int unsigned SEEDS = ENTRIES * 32;
  // Banks of 1,024 seeds at most, so that one address copy reaches no more
  // than eight macros of a full-size table
  localparam int unsigned SEED_BANKS = (SEEDS >= 4096) ? SEEDS / 1024 : 4;
  localparam int unsigned BANK_W = $clog2(SEED_BANKS);
  localparam int unsigned BANK_AW = SEED_AW - BANK_W;

  // base indices of the constant tables: prime, qinv, r2, half
  localparam logic [CONSTS-1:0][RP_TBL_IDX_W-1:0] CONST_BASE = {
    RP_TBL_IDX_W'(TBL_HALF),
    RP_TBL_IDX_W'(TBL_R2),
    RP_TBL_IDX_W'(TBL_QINV),
    RP_TBL_IDX_W'(TBL_PRIME)
  };

  // ---------------------------------------------------------------------------
  // Write ports, one register copy per RAM and seed bank
  // ---------------------------------------------------------------------------

  // Each copy drives the macros of one RAM or bank only, so no write net
  // reaches more than a bank of macros. The copies load together.
  logic [RP_TBL_IDX_W-1:0]               seed_offset;
  logic [     SEED_AW-1:0]               seed_waddr;
  logic                                  seed_hit;
  logic [      CONSTS-1:0]               const_hit;
  logic [  SEED_BANKS-1:0]               seed_we_q;
  logic [  SEED_BANKS-1:0][ BANK_AW-1:0] seed_waddr_q;
  logic [  SEED_BANKS-1:0][   WIDTH-1:0] seed_wdata_q;
  logic [      CONSTS-1:0]               const_we_q;
  logic [      CONSTS-1:0][CONST_AW-1:0] const_waddr_q;
  logic [      CONSTS-1:0][   WIDTH-1:0] const_wdata_q;

  always_comb begin
    seed_offset = const_wr_i.index - RP_TBL_IDX_W'(TBL_SEED);
    seed_waddr  = {const_wr_i.set, seed_offset[LOG_LIMBS+4:0]};
    seed_hit    = const_wr_i.valid && (const_wr_i.index >= RP_TBL_IDX_W'(TBL_SEED))
                && (seed_offset < RP_TBL_IDX_W'(32 * CFG.limbs_max));
    for (int unsigned constant = 0; constant < CONSTS; constant++) begin
      const_hit[constant] = const_wr_i.valid && (const_wr_i.index >= CONST_BASE[constant])
                       && (const_wr_i.index - CONST_BASE[constant] < RP_TBL_IDX_W'(CFG.limbs_max));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_we_q  <= '0;
      const_we_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < SEED_BANKS; bank++) begin
        seed_we_q[bank] <= seed_hit && (seed_waddr[SEED_AW-1-:BANK_W] == BANK_W'(bank));
      end
      const_we_q <= const_hit;
    end
  end

  // Each copy loads only for a write of its own RAM. Copies with a common
  // load condition would be merged back into one register by synthesis.
  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < SEED_BANKS; bank++) begin
      if (seed_hit && (seed_waddr[SEED_AW-1-:BANK_W] == BANK_W'(bank))) begin
        seed_waddr_q[bank] <= seed_waddr[BANK_AW-1:0];
        seed_wdata_q[bank] <= const_wr_i.data[WIDTH-1:0];
      end
    end
    for (int unsigned constant = 0; constant < CONSTS; constant++) begin
      if (const_hit[constant]) begin
        const_waddr_q[constant] <= {const_wr_i.set, const_wr_i.index[LOG_LIMBS-1:0]};
        const_wdata_q[constant] <= const_wr_i.data[WIDTH-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Seed read ports, one register copy per bank
  // ---------------------------------------------------------------------------

  logic [SEED_BANKS-1:0]              seed_re_q;
  logic [SEED_BANKS-1:0][BANK_AW-1:0] seed_raddr_q;
  logic [    BANK_W-1:0]              seed_bank_q;
  logic [    BANK_W-1:0]              seed_out_bank_q;
  logic [SEED_BANKS-1:0][  WIDTH-1:0] seed_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_re_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < SEED_BANKS; bank++) begin
        seed_re_q[bank] <= seed_re_next_i && (seed_raddr_next_i[SEED_AW-1-:BANK_W] == BANK_W'(bank));
      end
    end
  end

  // the bank of a read selects its data a cycle later, as in the RAM wrapper
  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < SEED_BANKS; bank++) begin
      if (seed_re_next_i && (seed_raddr_next_i[SEED_AW-1-:BANK_W] == BANK_W'(bank))) begin
        seed_raddr_q[bank] <= seed_raddr_next_i[BANK_AW-1:0];
      end
    end
    seed_bank_q     <= seed_raddr_next_i[SEED_AW-1-:BANK_W];
    seed_out_bank_q <= seed_bank_q;
  end

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------

  for (genvar bank = 0; bank < SEED_BANKS; bank++) begin : g_seed_bank
    rp_ram_1r1w #(
        .DEPTH(SEEDS / SEED_BANKS),
        .WIDTH(WIDTH)
    ) u_seed_ram (
        .clk_i  (clk_i),
        .we_i   (seed_we_q[bank]),
        .waddr_i(seed_waddr_q[bank]),
        .wdata_i(seed_wdata_q[bank]),
        .re_i   (seed_re_q[bank]),
        .raddr_i(seed_raddr_q[bank]),
        .rdata_o(seed_rdata[bank])
    );
  end

  assign seed_o = seed_rdata[seed_out_bank_q];

  logic [CONSTS-1:0][WIDTH-1:0] const_rdata;

  for (genvar constant = 0; constant < CONSTS; constant++) begin : g_const
    rp_ram_1r1w #(
        .DEPTH(ENTRIES),
        .WIDTH(WIDTH)
    ) u_const_ram (
        .clk_i  (clk_i),
        .we_i   (const_we_q[constant]),
        .waddr_i(const_waddr_q[constant]),
        .wdata_i(const_wdata_q[constant]),
        .re_i   (const_re_i),
        .raddr_i(const_raddr_i),
        .rdata_o(const_rdata[constant])
    );
  end

  assign q_o    = const_rdata[0];
  assign qinv_o = const_rdata[1];
  assign r2_o   = const_rdata[2];
  assign half_o = const_rdata[3];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  one_seed_bank_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(seed_we_q));
  one_seed_bank_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(seed_re_q));
  one_constant_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({|seed_we_q, const_we_q}));
`endif

  if ((SEEDS % SEED_BANKS != 0) || (2 ** SEED_AW != SEEDS)) begin : g_bank_check
    $error("rp_twf_const: the seed banks must split the seed table evenly");
  end

endmodule
