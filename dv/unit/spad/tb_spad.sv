// =============================================================================
// tb_spad.sv : scratchpad testbench wrapper with flat test signals
// =============================================================================

`include "rp_typedef.svh"

module tb_spad #(
    parameter int unsigned CFG_SEL = 2
) ();

  import rp_pkg::*;
  import rp_ecc_pkg::*;

  localparam rp_cfg_t CFG = (CFG_SEL == 0) ? RP_CFG_W64_FULL :
                            (CFG_SEL == 1) ? RP_CFG_W32_FULL :
                            (CFG_SEL == 2) ? RP_CFG_W64_LAYOUT :
                                             RP_CFG_W32_LAYOUT;

  `RP_SPAD_TYPEDEFS(CFG)

  localparam int unsigned PORTS = RP_SPAD_PORTS;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned ADDR_W = rp_bank_aw(CFG);
  localparam int unsigned ROW_BITS = BANKS * RP_BANK_BITS;

  // ---------------------------------------------------------------------------
  // Signals driven and read by the test
  // ---------------------------------------------------------------------------

  logic                    clk_i;
  logic                    rst_ni;

  logic [            31:0] cfg_sel;
  logic [            31:0] cfg_banks;
  logic [            31:0] cfg_addr_w;
  logic [            31:0] cfg_rows;

  logic [       PORTS-1:0] req_valid;
  logic [       PORTS-1:0] req_write;
  logic [    RP_CTX_W-1:0] req_ctx       [PORTS];
  logic [BANKS*ADDR_W-1:0] req_addr      [PORTS];
  logic [    ROW_BITS-1:0] req_wdata     [PORTS];

  logic [       PORTS-1:0] rsp_gnt;
  logic [       PORTS-1:0] rsp_rvalid;
  logic [       PORTS-1:0] rsp_err;
  logic [    RP_CTX_W-1:0] rsp_rctx      [PORTS];
  logic [    ROW_BITS-1:0] rsp_rdata     [PORTS];

  logic                    inject_single;
  logic                    inject_double;
  logic [             7:0] inject_bank;
  logic                    inject_done;
  logic                    ecc_corr;
  logic                    ecc_uncorr;

  assign cfg_sel    = CFG_SEL;
  assign cfg_banks  = BANKS;
  assign cfg_addr_w = ADDR_W;
  assign cfg_rows   = CFG.rows;

  // ---------------------------------------------------------------------------
  // Scratchpad
  // ---------------------------------------------------------------------------

  spad_req_t      [PORTS-1:0] req;
  spad_rsp_t      [PORTS-1:0] rsp;
  rp_ecc_inject_t             inject;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    assign req[port].valid = req_valid[port];
    assign req[port].write = req_write[port];
    assign req[port].ctx   = req_ctx[port];
    assign req[port].addr  = req_addr[port];
    assign req[port].wdata = req_wdata[port];

    assign rsp_gnt[port]    = rsp[port].gnt;
    assign rsp_rvalid[port] = rsp[port].rvalid;
    assign rsp_err[port]    = rsp[port].err_double;
    assign rsp_rctx[port]   = rsp[port].rctx;
    assign rsp_rdata[port]  = rsp[port].rdata;
  end

  assign inject.arm_single = inject_single;
  assign inject.arm_double = inject_double;
  assign inject.bank       = inject_bank;

  rp_spad #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req),
      .rsp_o        (rsp),
      .inject_i     (inject),
      .inject_done_o(inject_done),
      .ecc_corr_o   (ecc_corr),
      .ecc_uncorr_o (ecc_uncorr)
  );

  // ---------------------------------------------------------------------------
  // ECC encoder and decoder on their own
  // ---------------------------------------------------------------------------

  logic [ECC_DATA_W-1:0] ecc_data;
  logic [ECC_CODE_W-1:0] ecc_encoded;
  logic [ECC_CODE_W-1:0] ecc_codeword;
  logic [ECC_DATA_W-1:0] ecc_decoded;
  logic                  ecc_corrected;
  logic                  ecc_uncorrectable;

  rp_ecc_enc u_enc (
      .data_i    (ecc_data),
      .codeword_o(ecc_encoded)
  );

  rp_ecc_dec u_dec (
      .codeword_i     (ecc_codeword),
      .data_o         (ecc_decoded),
      .corrected_o    (ecc_corrected),
      .uncorrectable_o(ecc_uncorrectable)
  );

endmodule
