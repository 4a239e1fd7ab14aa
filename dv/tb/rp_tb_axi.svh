// =============================================================================
// rp_tb_axi.svh : flattened AXI4 manager port macros
// =============================================================================
// Port and connection names follow cocotbext-axi, so a testbench prefix P gives
// P_awid ... P_rready, which AxiBus.from_prefix(dut, "P") finds.

`ifndef RP_TB_AXI_SVH
`define RP_TB_AXI_SVH

// -----------------------------------------------------------------------------
// Port list of one manager port
// -----------------------------------------------------------------------------

`define RP_TB_AXI_PORTS(P) \
  output logic [rp_pkg::RP_AXI_ID_W-1:0]   P``_awid, \
  output logic [rp_pkg::RP_ADDR_W-1:0]     P``_awaddr, \
  output logic [7:0]                       P``_awlen, \
  output logic [2:0]                       P``_awsize, \
  output logic [1:0]                       P``_awburst, \
  output logic [3:0]                       P``_awcache, \
  output logic [2:0]                       P``_awprot, \
  output logic                             P``_awvalid, \
  input  logic                             P``_awready, \
  output logic [rp_pkg::RP_AXI_DATA_W-1:0] P``_wdata, \
  output logic [rp_pkg::RP_AXI_STRB_W-1:0] P``_wstrb, \
  output logic                             P``_wlast, \
  output logic                             P``_wvalid, \
  input  logic                             P``_wready, \
  input  logic [rp_pkg::RP_AXI_ID_W-1:0]   P``_bid, \
  input  logic [1:0]                       P``_bresp, \
  input  logic                             P``_bvalid, \
  output logic                             P``_bready, \
  output logic [rp_pkg::RP_AXI_ID_W-1:0]   P``_arid, \
  output logic [rp_pkg::RP_ADDR_W-1:0]     P``_araddr, \
  output logic [7:0]                       P``_arlen, \
  output logic [2:0]                       P``_arsize, \
  output logic [1:0]                       P``_arburst, \
  output logic [3:0]                       P``_arcache, \
  output logic [2:0]                       P``_arprot, \
  output logic                             P``_arvalid, \
  input  logic                             P``_arready, \
  input  logic [rp_pkg::RP_AXI_ID_W-1:0]   P``_rid, \
  input  logic [rp_pkg::RP_AXI_DATA_W-1:0] P``_rdata, \
  input  logic [1:0]                       P``_rresp, \
  input  logic                             P``_rlast, \
  input  logic                             P``_rvalid, \
  output logic                             P``_rready

// -----------------------------------------------------------------------------
// rp_tb_axi_flat instance between a request/response pair and port P
// -----------------------------------------------------------------------------

`define RP_TB_AXI_FLAT(P, REQ, RSP) \
  rp_tb_axi_flat u_``P``_flat ( \
    .req_i       (REQ), \
    .rsp_o       (RSP), \
    .axi_awid    (P``_awid), \
    .axi_awaddr  (P``_awaddr), \
    .axi_awlen   (P``_awlen), \
    .axi_awsize  (P``_awsize), \
    .axi_awburst (P``_awburst), \
    .axi_awcache (P``_awcache), \
    .axi_awprot  (P``_awprot), \
    .axi_awvalid (P``_awvalid), \
    .axi_awready (P``_awready), \
    .axi_wdata   (P``_wdata), \
    .axi_wstrb   (P``_wstrb), \
    .axi_wlast   (P``_wlast), \
    .axi_wvalid  (P``_wvalid), \
    .axi_wready  (P``_wready), \
    .axi_bid     (P``_bid), \
    .axi_bresp   (P``_bresp), \
    .axi_bvalid  (P``_bvalid), \
    .axi_bready  (P``_bready), \
    .axi_arid    (P``_arid), \
    .axi_araddr  (P``_araddr), \
    .axi_arlen   (P``_arlen), \
    .axi_arsize  (P``_arsize), \
    .axi_arburst (P``_arburst), \
    .axi_arcache (P``_arcache), \
    .axi_arprot  (P``_arprot), \
    .axi_arvalid (P``_arvalid), \
    .axi_arready (P``_arready), \
    .axi_rid     (P``_rid), \
    .axi_rdata   (P``_rdata), \
    .axi_rresp   (P``_rresp), \
    .axi_rlast   (P``_rlast), \
    .axi_rvalid  (P``_rvalid), \
    .axi_rready  (P``_rready) \
  )

`endif
