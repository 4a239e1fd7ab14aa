// =============================================================================
// tb_ram_map.sv : RAM wrappers in several shapes, flops or macro tiles
// =============================================================================

module tb_ram_map ();

  logic         clk_i;

  // ---------------------------------------------------------------------------
  // Single port, 2048 x 144
  // ---------------------------------------------------------------------------

  logic         sp0_req;
  logic         sp0_we;
  logic [ 10:0] sp0_addr;
  logic [143:0] sp0_wdata;
  logic [143:0] sp0_rdata;

  rp_ram_sp #(
      .DEPTH(2048),
      .WIDTH(144)
  ) u_sp0 (
      .clk_i  (clk_i),
      .req_i  (sp0_req),
      .we_i   (sp0_we),
      .addr_i (sp0_addr),
      .wdata_i(sp0_wdata),
      .rdata_o(sp0_rdata)
  );

  // ---------------------------------------------------------------------------
  // Single port, 4096 x 144
  // ---------------------------------------------------------------------------

  logic         sp1_req;
  logic         sp1_we;
  logic [ 11:0] sp1_addr;
  logic [143:0] sp1_wdata;
  logic [143:0] sp1_rdata;

  rp_ram_sp #(
      .DEPTH(4096),
      .WIDTH(144)
  ) u_sp1 (
      .clk_i  (clk_i),
      .req_i  (sp1_req),
      .we_i   (sp1_we),
      .addr_i (sp1_addr),
      .wdata_i(sp1_wdata),
      .rdata_o(sp1_rdata)
  );

  // ---------------------------------------------------------------------------
  // Single port, 64 x 512
  // ---------------------------------------------------------------------------

  logic         sp2_req;
  logic         sp2_we;
  logic [  5:0] sp2_addr;
  logic [511:0] sp2_wdata;
  logic [511:0] sp2_rdata;

  rp_ram_sp #(
      .DEPTH(64),
      .WIDTH(512)
  ) u_sp2 (
      .clk_i  (clk_i),
      .req_i  (sp2_req),
      .we_i   (sp2_we),
      .addr_i (sp2_addr),
      .wdata_i(sp2_wdata),
      .rdata_o(sp2_rdata)
  );

  // ---------------------------------------------------------------------------
  // Single port, 300 x 100
  // ---------------------------------------------------------------------------

  logic        sp3_req;
  logic        sp3_we;
  logic [ 8:0] sp3_addr;
  logic [99:0] sp3_wdata;
  logic [99:0] sp3_rdata;

  rp_ram_sp #(
      .DEPTH(300),
      .WIDTH(100)
  ) u_sp3 (
      .clk_i  (clk_i),
      .req_i  (sp3_req),
      .we_i   (sp3_we),
      .addr_i (sp3_addr),
      .wdata_i(sp3_wdata),
      .rdata_o(sp3_rdata)
  );

  // ---------------------------------------------------------------------------
  // Single port, 1000 x 20
  // ---------------------------------------------------------------------------

  logic        sp4_req;
  logic        sp4_we;
  logic [ 9:0] sp4_addr;
  logic [19:0] sp4_wdata;
  logic [19:0] sp4_rdata;

  rp_ram_sp #(
      .DEPTH(1000),
      .WIDTH(20)
  ) u_sp4 (
      .clk_i  (clk_i),
      .req_i  (sp4_req),
      .we_i   (sp4_we),
      .addr_i (sp4_addr),
      .wdata_i(sp4_wdata),
      .rdata_o(sp4_rdata)
  );

  // ---------------------------------------------------------------------------
  // Single port, 32 x 64
  // ---------------------------------------------------------------------------

  logic        sp5_req;
  logic        sp5_we;
  logic [ 4:0] sp5_addr;
  logic [63:0] sp5_wdata;
  logic [63:0] sp5_rdata;

  rp_ram_sp #(
      .DEPTH(32),
      .WIDTH(64)
  ) u_sp5 (
      .clk_i  (clk_i),
      .req_i  (sp5_req),
      .we_i   (sp5_we),
      .addr_i (sp5_addr),
      .wdata_i(sp5_wdata),
      .rdata_o(sp5_rdata)
  );

  // ---------------------------------------------------------------------------
  // One read one write, 256 x 64
  // ---------------------------------------------------------------------------

  logic        rf0_we;
  logic [ 7:0] rf0_waddr;
  logic [63:0] rf0_wdata;
  logic        rf0_re;
  logic [ 7:0] rf0_raddr;
  logic [63:0] rf0_rdata;

  rp_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(64)
  ) u_rf0 (
      .clk_i  (clk_i),
      .we_i   (rf0_we),
      .waddr_i(rf0_waddr),
      .wdata_i(rf0_wdata),
      .re_i   (rf0_re),
      .raddr_i(rf0_raddr),
      .rdata_o(rf0_rdata)
  );

  // ---------------------------------------------------------------------------
  // One read one write, 64 x 100
  // ---------------------------------------------------------------------------

  logic        rf1_we;
  logic [ 5:0] rf1_waddr;
  logic [99:0] rf1_wdata;
  logic        rf1_re;
  logic [ 5:0] rf1_raddr;
  logic [99:0] rf1_rdata;

  rp_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(100)
  ) u_rf1 (
      .clk_i  (clk_i),
      .we_i   (rf1_we),
      .waddr_i(rf1_waddr),
      .wdata_i(rf1_wdata),
      .re_i   (rf1_re),
      .raddr_i(rf1_raddr),
      .rdata_o(rf1_rdata)
  );

  // ---------------------------------------------------------------------------
  // One read one write, 96 x 46
  // ---------------------------------------------------------------------------

  logic        rf2_we;
  logic [ 6:0] rf2_waddr;
  logic [45:0] rf2_wdata;
  logic        rf2_re;
  logic [ 6:0] rf2_raddr;
  logic [45:0] rf2_rdata;

  rp_ram_1r1w #(
      .DEPTH(96),
      .WIDTH(46)
  ) u_rf2 (
      .clk_i  (clk_i),
      .we_i   (rf2_we),
      .waddr_i(rf2_waddr),
      .wdata_i(rf2_wdata),
      .re_i   (rf2_re),
      .raddr_i(rf2_raddr),
      .rdata_o(rf2_rdata)
  );

  // ---------------------------------------------------------------------------
  // One read one write, 16 x 64
  // ---------------------------------------------------------------------------

  logic        rf3_we;
  logic [ 3:0] rf3_waddr;
  logic [63:0] rf3_wdata;
  logic        rf3_re;
  logic [ 3:0] rf3_raddr;
  logic [63:0] rf3_rdata;

  rp_ram_1r1w #(
      .DEPTH(16),
      .WIDTH(64)
  ) u_rf3 (
      .clk_i  (clk_i),
      .we_i   (rf3_we),
      .waddr_i(rf3_waddr),
      .wdata_i(rf3_wdata),
      .re_i   (rf3_re),
      .raddr_i(rf3_raddr),
      .rdata_o(rf3_rdata)
  );

endmodule
