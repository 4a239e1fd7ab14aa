// =============================================================================
// rp_tb_tiles.sv : ring of rp_top tiles with flattened ports
// =============================================================================

`include "rp_tb_axi.svh"

// -----------------------------------------------------------------------------
// Register port of one tile (AXI4-Lite)
// -----------------------------------------------------------------------------

`define RP_TB_CSR_PORTS(P) \
  input  logic [11:0] P``_awaddr, \
  input  logic [2:0]  P``_awprot, \
  input  logic        P``_awvalid, \
  output logic        P``_awready, \
  input  logic [31:0] P``_wdata, \
  input  logic [3:0]  P``_wstrb, \
  input  logic        P``_wvalid, \
  output logic        P``_wready, \
  output logic [1:0]  P``_bresp, \
  output logic        P``_bvalid, \
  input  logic        P``_bready, \
  input  logic [11:0] P``_araddr, \
  input  logic [2:0]  P``_arprot, \
  input  logic        P``_arvalid, \
  output logic        P``_arready, \
  output logic [31:0] P``_rdata, \
  output logic [1:0]  P``_rresp, \
  output logic        P``_rvalid, \
  input  logic        P``_rready

`define RP_TB_CSR_CONNECT(P, T) \
  assign csr_req[T].aw_addr  = P``_awaddr; \
  assign csr_req[T].aw_prot  = P``_awprot; \
  assign csr_req[T].aw_valid = P``_awvalid; \
  assign csr_req[T].w_data   = P``_wdata; \
  assign csr_req[T].w_strb   = P``_wstrb; \
  assign csr_req[T].w_valid  = P``_wvalid; \
  assign csr_req[T].b_ready  = P``_bready; \
  assign csr_req[T].ar_addr  = P``_araddr; \
  assign csr_req[T].ar_prot  = P``_arprot; \
  assign csr_req[T].ar_valid = P``_arvalid; \
  assign csr_req[T].r_ready  = P``_rready; \
  assign P``_awready = csr_rsp[T].aw_ready; \
  assign P``_wready  = csr_rsp[T].w_ready; \
  assign P``_bresp   = csr_rsp[T].b_resp; \
  assign P``_bvalid  = csr_rsp[T].b_valid; \
  assign P``_arready = csr_rsp[T].ar_ready; \
  assign P``_rdata   = csr_rsp[T].r_data; \
  assign P``_rresp   = csr_rsp[T].r_resp; \
  assign P``_rvalid  = csr_rsp[T].r_valid

module rp_tb_tiles #(
  parameter int unsigned CFG_SEL    = 2,
  parameter int unsigned TILES      = 2,
  parameter int unsigned LINK_DELAY = 0
) (
  input  logic         clk_i,

  // ---------------------------------------------------------------------------
  // Resets and interrupts, one per tile
  // ---------------------------------------------------------------------------
  input  logic         rst0_ni,
  input  logic         rst1_ni,
  input  logic         rst2_ni,
  input  logic         rst3_ni,
  output logic         irq0_o,
  output logic         irq1_o,
  output logic         irq2_o,
  output logic         irq3_o,

  // ---------------------------------------------------------------------------
  // Link wires as each tile drives them and the credits each tile is given
  // ---------------------------------------------------------------------------
  output logic [3:0]   mon_up_o,
  output logic [3:0]   mon_valid_o,
  output logic [3:0]   mon_credit_o,
  output logic [511:0] mon_data0_o,
  output logic [511:0] mon_data1_o,
  output logic [511:0] mon_data2_o,
  output logic [511:0] mon_data3_o,

  // ---------------------------------------------------------------------------
  // Register, ciphertext and key ports of each tile
  // ---------------------------------------------------------------------------
  `RP_TB_CSR_PORTS(csr0),
  `RP_TB_CSR_PORTS(csr1),
  `RP_TB_CSR_PORTS(csr2),
  `RP_TB_CSR_PORTS(csr3),
  `RP_TB_AXI_PORTS(ct0),
  `RP_TB_AXI_PORTS(ct1),
  `RP_TB_AXI_PORTS(ct2),
  `RP_TB_AXI_PORTS(ct3),
  `RP_TB_AXI_PORTS(key0),
  `RP_TB_AXI_PORTS(key1),
  `RP_TB_AXI_PORTS(key2),
  `RP_TB_AXI_PORTS(key3)
);

  import rp_pkg::*;

  localparam int unsigned SLOTS = 4;

  localparam rp_cfg_t CFG = (CFG_SEL == 0) ? RP_CFG_W64_FULL   :
                            (CFG_SEL == 1) ? RP_CFG_W32_FULL   :
                            (CFG_SEL == 2) ? RP_CFG_W64_LAYOUT :
                                             RP_CFG_W32_LAYOUT;

  rp_axil_req_t   csr_req   [SLOTS];
  rp_axil_rsp_t   csr_rsp   [SLOTS];
  rp_axi_req_t    ct_req    [SLOTS];
  rp_axi_rsp_t    ct_rsp    [SLOTS];
  rp_axi_req_t    key_req   [SLOTS];
  rp_axi_rsp_t    key_rsp   [SLOTS];
  rp_link_flit_t  tx_flit   [SLOTS];
  rp_link_flit_t  rx_flit   [SLOTS];
  logic           tx_credit [SLOTS];
  logic           rx_credit [SLOTS];
  logic [SLOTS-1:0] irq;
  logic [SLOTS-1:0] rst_n;

  // ---------------------------------------------------------------------------
  // Clock and resets
  // ---------------------------------------------------------------------------

  // As in rp_tb_top, no clock edge reaches a tile before the testbench has held the resets low at a
  // falling edge, so that a random start state under Verilator is reset before its first edge.
  logic reset_seen;
  logic clk;

  initial reset_seen = 1'b0;

  always @(negedge clk_i) begin
    if (!rst0_ni) reset_seen <= 1'b1;
  end

  assign clk      = clk_i && reset_seen;
  assign rst_n[0] = rst0_ni || !reset_seen;
  assign rst_n[1] = rst1_ni || !reset_seen;
  assign rst_n[2] = rst2_ni || !reset_seen;
  assign rst_n[3] = rst3_ni || !reset_seen;

  assign irq0_o = irq[0];
  assign irq1_o = irq[1];
  assign irq2_o = irq[2];
  assign irq3_o = irq[3];

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------

  for (genvar t = 0; t < SLOTS; t++) begin : g_tile
    if (t < TILES) begin : g_on
      rp_top #(
        .CFG        (CFG),
        .axi_req_t  (rp_axi_req_t),
        .axi_rsp_t  (rp_axi_rsp_t),
        .axil_req_t (rp_axil_req_t),
        .axil_rsp_t (rp_axil_rsp_t)
      ) u_top (
        .clk_i            (clk),
        .rst_ni           (rst_n[t]),
        .csr_req_i        (csr_req[t]),
        .csr_rsp_o        (csr_rsp[t]),
        .ct_req_o         (ct_req[t]),
        .ct_rsp_i         (ct_rsp[t]),
        .key_req_o        (key_req[t]),
        .key_rsp_i        (key_rsp[t]),
        .irq_o            (irq[t]),
        .link_rx_i        (rx_flit[t]),
        .link_rx_credit_o (rx_credit[t]),
        .link_tx_o        (tx_flit[t]),
        .link_tx_credit_i (tx_credit[t])
      );
    end else begin : g_off
      assign csr_rsp[t]   = '0;
      assign ct_req[t]    = '0;
      assign key_req[t]   = '0;
      assign irq[t]       = 1'b0;
      assign tx_flit[t]   = '0;
      assign rx_flit[t]   = '0;
      assign rx_credit[t] = 1'b0;
      assign tx_credit[t] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Ring: tile t drives tile (t + 1) mod TILES, credits run back
  // ---------------------------------------------------------------------------

  // The delay line is a wire of the board, so a reset of either tile leaves it alone.
  for (genvar t = 0; t < TILES; t++) begin : g_link
    localparam int unsigned NEXT = (t + 1) % TILES;

    if (LINK_DELAY == 0) begin : g_direct
      assign rx_flit[NEXT] = tx_flit[t];
      assign tx_credit[t]  = rx_credit[NEXT];
    end else begin : g_delay
      rp_link_flit_t flit_q   [LINK_DELAY];
      logic          credit_q [LINK_DELAY];

      initial begin
        for (int stage = 0; stage < LINK_DELAY; stage++) begin
          flit_q[stage]   = '0;
          credit_q[stage] = 1'b0;
        end
      end

      always @(posedge clk) begin
        flit_q[0]   <= tx_flit[t];
        credit_q[0] <= rx_credit[NEXT];
        for (int stage = 1; stage < LINK_DELAY; stage++) begin
          flit_q[stage]   <= flit_q[stage-1];
          credit_q[stage] <= credit_q[stage-1];
        end
      end

      assign rx_flit[NEXT] = flit_q[LINK_DELAY-1];
      assign tx_credit[t]  = credit_q[LINK_DELAY-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Monitor outputs
  // ---------------------------------------------------------------------------

  for (genvar t = 0; t < SLOTS; t++) begin : g_mon
    assign mon_up_o[t]     = tx_flit[t].up;
    assign mon_valid_o[t]  = tx_flit[t].valid;
    assign mon_credit_o[t] = tx_credit[t];
  end

  assign mon_data0_o = tx_flit[0].data;
  assign mon_data1_o = tx_flit[1].data;
  assign mon_data2_o = tx_flit[2].data;
  assign mon_data3_o = tx_flit[3].data;

  // ---------------------------------------------------------------------------
  // Register and memory ports
  // ---------------------------------------------------------------------------

  `RP_TB_CSR_CONNECT(csr0, 0);
  `RP_TB_CSR_CONNECT(csr1, 1);
  `RP_TB_CSR_CONNECT(csr2, 2);
  `RP_TB_CSR_CONNECT(csr3, 3);

  `RP_TB_AXI_FLAT(ct0, ct_req[0], ct_rsp[0]);
  `RP_TB_AXI_FLAT(ct1, ct_req[1], ct_rsp[1]);
  `RP_TB_AXI_FLAT(ct2, ct_req[2], ct_rsp[2]);
  `RP_TB_AXI_FLAT(ct3, ct_req[3], ct_rsp[3]);
  `RP_TB_AXI_FLAT(key0, key_req[0], key_rsp[0]);
  `RP_TB_AXI_FLAT(key1, key_req[1], key_rsp[1]);
  `RP_TB_AXI_FLAT(key2, key_req[2], key_rsp[2]);
  `RP_TB_AXI_FLAT(key3, key_req[3], key_rsp[3]);

endmodule

`undef RP_TB_CSR_PORTS
`undef RP_TB_CSR_CONNECT
