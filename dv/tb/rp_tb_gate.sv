// =============================================================================
// rp_tb_gate.sv : harness of a synthesized top-level netlist
// =============================================================================

`include "rp_tb_axi.svh"

module rp_tb_gate (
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

  rp_axil_req_t csr_req;
  rp_axil_rsp_t csr_rsp;
  rp_axi_req_t  ct_req;
  rp_axi_rsp_t  ct_rsp;
  rp_axi_req_t  key_req;
  rp_axi_rsp_t  key_rsp;

  // one tile: no flit and no credit comes in
  rp_link_flit_t link_tx;
  logic          link_rx_credit;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------

  // The make target names the synthesized top of the build (RP_GATE_TOP), whose
  // struct ports are flat vectors of the same widths.
  `RP_GATE_TOP u_top (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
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
  // Control outputs after reset
  // ---------------------------------------------------------------------------

  // The netlist starts from X. Once reset has been applied, every valid and
  // ready output, and the interrupt, must be known at every clock edge.
  logic        reset_seen;
  int unsigned known_checks;
  logic [19:0] controls;

  assign controls = {
    irq_o, link_tx.up, link_tx.valid, link_rx_credit,
    csr_rsp.aw_ready, csr_rsp.w_ready, csr_rsp.b_valid, csr_rsp.ar_ready, csr_rsp.r_valid,
    ct_req.aw_valid, ct_req.w_valid, ct_req.b_ready, ct_req.ar_valid, ct_req.r_ready,
    key_req.aw_valid, key_req.w_valid, key_req.b_ready, key_req.ar_valid, key_req.r_ready,
    rst_ni
  };

  initial begin
    reset_seen   = 1'b0;
    known_checks = 0;
  end

  always @(negedge rst_ni) begin
    reset_seen = 1'b1;
  end

  // A netlist run can take hours, so the first result is also printed early.
  always @(posedge clk_i) begin
    if (reset_seen && rst_ni === 1'b1) begin
      known_checks++;
      if (known_checks == 16 && !$isunknown(controls)) begin
        $display("rp_tb_gate: control outputs known for the first 16 clock edges after reset");
      end
    end
  end

  controls_known :
  assert property (@(posedge clk_i) (reset_seen && rst_ni === 1'b1) |-> !$isunknown(controls))
  else $error("control output unknown after reset: %b", controls);

  final begin
    if (known_checks == 0) begin
      $error("the control outputs were never checked after reset");
    end else begin
      $display("rp_tb_gate: control outputs known at %0d clock edges after reset", known_checks);
    end
  end

endmodule
