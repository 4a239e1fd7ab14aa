// =============================================================================
// rp_bconv_result_syn.sv : conversion result rows by configuration
// =============================================================================

// The parameters are those that rp_bconv_ctrl gives its result rows.
module rp_bconv_result_syn #(
    parameter int unsigned CFG_SEL = 0,
    localparam rp_pkg::rp_cfg_t CFG = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                      (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                      (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                       rp_pkg::RP_CFG_W32_LAYOUT,
    localparam int unsigned ROWS = 16,
    localparam int unsigned HALF = CFG.lanes * CFG.word_bits,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             claim_i,
    input  logic             write_i,
    input  logic             high_i,
    input  logic [ROW_W-1:0] write_row_i,
    input  logic [ HALF-1:0] wdata_i,
    input  logic             drain_i,
    input  logic             release_i,
    input  logic             re_i,
    input  logic [ROW_W-1:0] raddr_i,
    output logic [ HALF-1:0] low_o,
    output logic [ HALF-1:0] high_o,
    output logic [  ROW_W:0] used_o,
    output logic [  ROW_W:0] ready_o,
    output logic [ROW_W-1:0] read_row_o
);

  rp_bconv_result #(
      .ROWS(ROWS),
      .HALF(HALF)
  ) u_result (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .claim_i    (claim_i),
      .write_i    (write_i),
      .high_i     (high_i),
      .write_row_i(write_row_i),
      .wdata_i    (wdata_i),
      .drain_i    (drain_i),
      .release_i  (release_i),
      .re_i       (re_i),
      .raddr_i    (raddr_i),
      .low_o      (low_o),
      .high_o     (high_o),
      .used_o     (used_o),
      .ready_o    (ready_o),
      .read_row_o (read_row_o)
  );

endmodule
