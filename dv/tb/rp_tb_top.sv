// =============================================================================
// rp_tb_top.sv : top-level harness with flattened bus signals
// =============================================================================

`include "rp_tb_axi.svh"

module rp_tb_top #(
  parameter int unsigned CFG_SEL = 2
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  output logic         irq_o,

  // ---------------------------------------------------------------------------
  // Registers (AXI4-Lite)
  // ---------------------------------------------------------------------------
  input  logic [11:0]  csr_awaddr,
  input  logic [2:0]   csr_awprot,
  input  logic         csr_awvalid,
  output logic         csr_awready,
  input  logic [31:0]  csr_wdata,
  input  logic [3:0]   csr_wstrb,
  input  logic         csr_wvalid,
  output logic         csr_wready,
  output logic [1:0]   csr_bresp,
  output logic         csr_bvalid,
  input  logic         csr_bready,
  input  logic [11:0]  csr_araddr,
  input  logic [2:0]   csr_arprot,
  input  logic         csr_arvalid,
  output logic         csr_arready,
  output logic [31:0]  csr_rdata,
  output logic [1:0]   csr_rresp,
  output logic         csr_rvalid,
  input  logic         csr_rready,

  // ---------------------------------------------------------------------------
  // Ciphertext and key ports (AXI4 managers)
  // ---------------------------------------------------------------------------
  `RP_TB_AXI_PORTS(ct),
  `RP_TB_AXI_PORTS(key)
);

  import rp_pkg::*;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  // The exactness configurations 4 and 5 keep the few lanes of the layout builds and hold full prime
  // lists at N = 2^10, so a conversion over 64 primes simulates in seconds rather than hours.
  localparam rp_cfg_t CFG_W64_EXACT = '{
    word_bits:   64,
    lanes:       8,
    banks:       8,
    rows:        32768,
    log_n_max:   12,
    limbs_max:   64,
    sets:        8,
    has_rescale: 1'b1,
    prng_cores:  6
  };

  localparam rp_cfg_t CFG_W32_EXACT = '{
    word_bits:   32,
    lanes:       8,
    banks:       4,
    rows:        32768,
    log_n_max:   12,
    limbs_max:   64,
    sets:        8,
    has_rescale: 1'b0,
    prng_cores:  6
  };

  localparam rp_cfg_t CFG = (CFG_SEL == 0) ? RP_CFG_W64_FULL   :
                            (CFG_SEL == 1) ? RP_CFG_W32_FULL   :
                            (CFG_SEL == 2) ? RP_CFG_W64_LAYOUT :
                            (CFG_SEL == 3) ? RP_CFG_W32_LAYOUT :
                            (CFG_SEL == 4) ? CFG_W64_EXACT     :
                                             CFG_W32_EXACT;

  rp_axil_req_t csr_req;
  rp_axil_rsp_t csr_rsp;
  rp_axi_req_t  ct_req;
  rp_axi_rsp_t  ct_rsp;
  rp_axi_req_t  key_req;
  rp_axi_rsp_t  key_rsp;

  // one tile: no flit and no credit comes in, and what leaves is watched
  rp_link_flit_t link_tx;
  logic          link_rx_credit;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // The design sees no clock edge until the testbench has held rst_ni low at a falling clock edge.
  // Its reset then falls while the clock is low, so every flop is reset before its first clock edge.
  // Under Verilator the port and the flops start from random values, and the first clock edge of the
  // testbench would otherwise reach the design, and its assertions, before the reset.
  logic reset_seen;
  logic clk;
  logic rst_n;

  initial reset_seen = 1'b0;

  always @(negedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  assign clk   = clk_i && reset_seen;
  assign rst_n = rst_ni || !reset_seen;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  rp_top #(
    .CFG        (CFG),
    .axi_req_t  (rp_axi_req_t),
    .axi_rsp_t  (rp_axi_rsp_t),
    .axil_req_t (rp_axil_req_t),
    .axil_rsp_t (rp_axil_rsp_t),
    .link_flit_t(rp_link_flit_t)
  ) u_top (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .csr_req_i        (csr_req),
    .csr_rsp_o        (csr_rsp),
    .ct_req_o         (ct_req),
    .ct_rsp_i         (ct_rsp),
    .key_req_o        (key_req),
    .key_rsp_i        (key_rsp),
    .irq_o            (irq_o),
    .link_rx_i        (rp_link_flit_t'(0)),
    .link_rx_credit_o (link_rx_credit),
    .link_tx_o        (link_tx),
    .link_tx_credit_i (1'b0)
  );

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------

  assign csr_req.aw_addr  = csr_awaddr;
  assign csr_req.aw_prot  = csr_awprot;
  assign csr_req.aw_valid = csr_awvalid;
  assign csr_req.w_data   = csr_wdata;
  assign csr_req.w_strb   = csr_wstrb;
  assign csr_req.w_valid  = csr_wvalid;
  assign csr_req.b_ready  = csr_bready;
  assign csr_req.ar_addr  = csr_araddr;
  assign csr_req.ar_prot  = csr_arprot;
  assign csr_req.ar_valid = csr_arvalid;
  assign csr_req.r_ready  = csr_rready;

  assign csr_awready = csr_rsp.aw_ready;
  assign csr_wready  = csr_rsp.w_ready;
  assign csr_bresp   = csr_rsp.b_resp;
  assign csr_bvalid  = csr_rsp.b_valid;
  assign csr_arready = csr_rsp.ar_ready;
  assign csr_rdata   = csr_rsp.r_data;
  assign csr_rresp   = csr_rsp.r_resp;
  assign csr_rvalid  = csr_rsp.r_valid;

  // ---------------------------------------------------------------------------
  // Memory ports
  // ---------------------------------------------------------------------------

  `RP_TB_AXI_FLAT(ct, ct_req, ct_rsp);
  `RP_TB_AXI_FLAT(key, key_req, key_rsp);

  // ---------------------------------------------------------------------------
  // Tile link
  // ---------------------------------------------------------------------------

  // A tile on a ring of fewer than two, or one not enabled for two cycles,
  // sends no flit and returns no credit.
  logic [1:0] link_off_q;
  logic       link_off;

  assign link_off = !u_top.link_cfg.enable || (u_top.link_cfg.tiles <= 7'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_off_q <= '0;
    end else begin
      link_off_q <= {link_off_q[0], link_off};
    end
  end

  link_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((u_top.link_cfg.tiles <= 7'd1) || (link_off && (&link_off_q))) |-> (link_tx == '0) && !link_rx_credit)
  else $error("link active on a tile that leaves it unused");

endmodule
