// =============================================================================
// rp_auto_net.sv : butterfly network of one scratchpad row
// =============================================================================

module rp_auto_net #(
    parameter  rp_pkg::rp_cfg_t CFG   = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned     WIDTH = CFG.word_bits,
    localparam int unsigned     LOG_C = rp_pkg::rp_clog2(rp_pkg::rp_row_coefs(CFG)),
    localparam int unsigned     COEFS = 1 << LOG_C,
    localparam int unsigned     CTL_W = COEFS - 1
) (
    input  logic [COEFS-1:0][WIDTH-1:0] data_i,
    input  logic [CTL_W-1:0]            ctl_i,
    output logic [COEFS-1:0][WIDTH-1:0] data_o
);

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  // Stage t swaps the coefficients whose positions differ in bit LOG_C-1-t.
  // Its 2^t switches are ctl_i[2^t-1 +: 2^t], one per value of the position
  // bits above that bit, so the highest position bit is settled first.

  logic [COEFS-1:0][WIDTH-1:0] stage_data[LOG_C+1];

  assign stage_data[0] = data_i;

  for (genvar stage = 0; stage < LOG_C; stage++) begin : g_stage
    localparam int unsigned BIT = LOG_C - 1 - stage;
    localparam int unsigned FIRST = (1 << stage) - 1;

    for (genvar position = 0; position < COEFS; position++) begin : g_coef
      localparam int unsigned GROUP = position >> (BIT + 1);
      localparam int unsigned PARTNER = position ^ (1 << BIT);

      assign stage_data[stage+1][position] = ctl_i[FIRST+GROUP] ? stage_data[stage][PARTNER]
                                                                 : stage_data[stage][position];
    end
  end

  assign data_o = stage_data[LOG_C];

endmodule
