// =============================================================================
// rp_tb_axi_flat.sv : AXI4 manager structs to cocotbext-axi signals
// =============================================================================

`include "rp_tb_axi.svh"

module rp_tb_axi_flat (
  input  rp_pkg::rp_axi_req_t req_i,
  output rp_pkg::rp_axi_rsp_t rsp_o,
  `RP_TB_AXI_PORTS(axi)
);

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  assign axi_awid    = req_i.aw.id;
  assign axi_awaddr  = req_i.aw.addr;
  assign axi_awlen   = req_i.aw.len;
  assign axi_awsize  = req_i.aw.size;
  assign axi_awburst = req_i.aw.burst;
  assign axi_awcache = req_i.aw.cache;
  assign axi_awprot  = req_i.aw.prot;
  assign axi_awvalid = req_i.aw_valid;
  assign axi_wdata   = req_i.w.data;
  assign axi_wstrb   = req_i.w.strb;
  assign axi_wlast   = req_i.w.last;
  assign axi_wvalid  = req_i.w_valid;
  assign axi_bready  = req_i.b_ready;
  assign axi_arid    = req_i.ar.id;
  assign axi_araddr  = req_i.ar.addr;
  assign axi_arlen   = req_i.ar.len;
  assign axi_arsize  = req_i.ar.size;
  assign axi_arburst = req_i.ar.burst;
  assign axi_arcache = req_i.ar.cache;
  assign axi_arprot  = req_i.ar.prot;
  assign axi_arvalid = req_i.ar_valid;
  assign axi_rready  = req_i.r_ready;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  assign rsp_o.aw_ready = axi_awready;
  assign rsp_o.w_ready  = axi_wready;
  assign rsp_o.b.id     = axi_bid;
  assign rsp_o.b.resp   = axi_bresp;
  assign rsp_o.b_valid  = axi_bvalid;
  assign rsp_o.ar_ready = axi_arready;
  assign rsp_o.r.id     = axi_rid;
  assign rsp_o.r.data   = axi_rdata;
  assign rsp_o.r.resp   = axi_rresp;
  assign rsp_o.r.last   = axi_rlast;
  assign rsp_o.r_valid  = axi_rvalid;

endmodule
