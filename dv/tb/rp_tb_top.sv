// =============================================================================
// rp_tb_top.sv : top-level harness with flattened bus signals
// =============================================================================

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
  // Ciphertext port (AXI4 manager)
  // ---------------------------------------------------------------------------
  output logic [3:0]   ct_awid,
  output logic [63:0]  ct_awaddr,
  output logic [7:0]   ct_awlen,
  output logic [2:0]   ct_awsize,
  output logic [1:0]   ct_awburst,
  output logic [3:0]   ct_awcache,
  output logic [2:0]   ct_awprot,
  output logic         ct_awvalid,
  input  logic         ct_awready,
  output logic [511:0] ct_wdata,
  output logic [63:0]  ct_wstrb,
  output logic         ct_wlast,
  output logic         ct_wvalid,
  input  logic         ct_wready,
  input  logic [3:0]   ct_bid,
  input  logic [1:0]   ct_bresp,
  input  logic         ct_bvalid,
  output logic         ct_bready,
  output logic [3:0]   ct_arid,
  output logic [63:0]  ct_araddr,
  output logic [7:0]   ct_arlen,
  output logic [2:0]   ct_arsize,
  output logic [1:0]   ct_arburst,
  output logic [3:0]   ct_arcache,
  output logic [2:0]   ct_arprot,
  output logic         ct_arvalid,
  input  logic         ct_arready,
  input  logic [3:0]   ct_rid,
  input  logic [511:0] ct_rdata,
  input  logic [1:0]   ct_rresp,
  input  logic         ct_rlast,
  input  logic         ct_rvalid,
  output logic         ct_rready,

  // ---------------------------------------------------------------------------
  // Key port (AXI4 manager)
  // ---------------------------------------------------------------------------
  output logic [3:0]   key_awid,
  output logic [63:0]  key_awaddr,
  output logic [7:0]   key_awlen,
  output logic [2:0]   key_awsize,
  output logic [1:0]   key_awburst,
  output logic [3:0]   key_awcache,
  output logic [2:0]   key_awprot,
  output logic         key_awvalid,
  input  logic         key_awready,
  output logic [511:0] key_wdata,
  output logic [63:0]  key_wstrb,
  output logic         key_wlast,
  output logic         key_wvalid,
  input  logic         key_wready,
  input  logic [3:0]   key_bid,
  input  logic [1:0]   key_bresp,
  input  logic         key_bvalid,
  output logic         key_bready,
  output logic [3:0]   key_arid,
  output logic [63:0]  key_araddr,
  output logic [7:0]   key_arlen,
  output logic [2:0]   key_arsize,
  output logic [1:0]   key_arburst,
  output logic [3:0]   key_arcache,
  output logic [2:0]   key_arprot,
  output logic         key_arvalid,
  input  logic         key_arready,
  input  logic [3:0]   key_rid,
  input  logic [511:0] key_rdata,
  input  logic [1:0]   key_rresp,
  input  logic         key_rlast,
  input  logic         key_rvalid,
  output logic         key_rready
);

  import rp_pkg::*;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  localparam rp_cfg_t CFG = (CFG_SEL == 0) ? RP_CFG_W64_FULL   :
                            (CFG_SEL == 1) ? RP_CFG_W32_FULL   :
                            (CFG_SEL == 2) ? RP_CFG_W64_LAYOUT :
                                             RP_CFG_W32_LAYOUT;

  rp_axil_req_t csr_req;
  rp_axil_rsp_t csr_rsp;
  rp_axi_req_t  ct_req;
  rp_axi_rsp_t  ct_rsp;
  rp_axi_req_t  key_req;
  rp_axi_rsp_t  key_rsp;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  rp_top #(
    .CFG        (CFG),
    .axi_req_t  (rp_axi_req_t),
    .axi_rsp_t  (rp_axi_rsp_t),
    .axil_req_t (rp_axil_req_t),
    .axil_rsp_t (rp_axil_rsp_t)
  ) u_top (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .csr_req_i (csr_req),
    .csr_rsp_o (csr_rsp),
    .ct_req_o  (ct_req),
    .ct_rsp_i  (ct_rsp),
    .key_req_o (key_req),
    .key_rsp_i (key_rsp),
    .irq_o     (irq_o)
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
  // Ciphertext port
  // ---------------------------------------------------------------------------

  assign ct_awid    = ct_req.aw.id;
  assign ct_awaddr  = ct_req.aw.addr;
  assign ct_awlen   = ct_req.aw.len;
  assign ct_awsize  = ct_req.aw.size;
  assign ct_awburst = ct_req.aw.burst;
  assign ct_awcache = ct_req.aw.cache;
  assign ct_awprot  = ct_req.aw.prot;
  assign ct_awvalid = ct_req.aw_valid;
  assign ct_wdata   = ct_req.w.data;
  assign ct_wstrb   = ct_req.w.strb;
  assign ct_wlast   = ct_req.w.last;
  assign ct_wvalid  = ct_req.w_valid;
  assign ct_bready  = ct_req.b_ready;
  assign ct_arid    = ct_req.ar.id;
  assign ct_araddr  = ct_req.ar.addr;
  assign ct_arlen   = ct_req.ar.len;
  assign ct_arsize  = ct_req.ar.size;
  assign ct_arburst = ct_req.ar.burst;
  assign ct_arcache = ct_req.ar.cache;
  assign ct_arprot  = ct_req.ar.prot;
  assign ct_arvalid = ct_req.ar_valid;
  assign ct_rready  = ct_req.r_ready;

  assign ct_rsp.aw_ready = ct_awready;
  assign ct_rsp.w_ready  = ct_wready;
  assign ct_rsp.b.id     = ct_bid;
  assign ct_rsp.b.resp   = ct_bresp;
  assign ct_rsp.b_valid  = ct_bvalid;
  assign ct_rsp.ar_ready = ct_arready;
  assign ct_rsp.r.id     = ct_rid;
  assign ct_rsp.r.data   = ct_rdata;
  assign ct_rsp.r.resp   = ct_rresp;
  assign ct_rsp.r.last   = ct_rlast;
  assign ct_rsp.r_valid  = ct_rvalid;

  // ---------------------------------------------------------------------------
  // Key port
  // ---------------------------------------------------------------------------

  assign key_awid    = key_req.aw.id;
  assign key_awaddr  = key_req.aw.addr;
  assign key_awlen   = key_req.aw.len;
  assign key_awsize  = key_req.aw.size;
  assign key_awburst = key_req.aw.burst;
  assign key_awcache = key_req.aw.cache;
  assign key_awprot  = key_req.aw.prot;
  assign key_awvalid = key_req.aw_valid;
  assign key_wdata   = key_req.w.data;
  assign key_wstrb   = key_req.w.strb;
  assign key_wlast   = key_req.w.last;
  assign key_wvalid  = key_req.w_valid;
  assign key_bready  = key_req.b_ready;
  assign key_arid    = key_req.ar.id;
  assign key_araddr  = key_req.ar.addr;
  assign key_arlen   = key_req.ar.len;
  assign key_arsize  = key_req.ar.size;
  assign key_arburst = key_req.ar.burst;
  assign key_arcache = key_req.ar.cache;
  assign key_arprot  = key_req.ar.prot;
  assign key_arvalid = key_req.ar_valid;
  assign key_rready  = key_req.r_ready;

  assign key_rsp.aw_ready = key_awready;
  assign key_rsp.w_ready  = key_wready;
  assign key_rsp.b.id     = key_bid;
  assign key_rsp.b.resp   = key_bresp;
  assign key_rsp.b_valid  = key_bvalid;
  assign key_rsp.ar_ready = key_arready;
  assign key_rsp.r.id     = key_rid;
  assign key_rsp.r.data   = key_rdata;
  assign key_rsp.r.resp   = key_rresp;
  assign key_rsp.r.last   = key_rlast;
  assign key_rsp.r_valid  = key_rvalid;

endmodule
